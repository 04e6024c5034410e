`include "bz_defs.vh"

module bz_trk_rr #(
    parameter N = 64,
    parameter W = 6
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         lock_valid,
    input  wire [W-1:0] lock_idx,
    input  wire         advance,
    output reg  [N-1:0] gnt,
    output reg  [W-1:0] gnt_idx,
    output wire         any
);

  reg     [N-1:0] above_reg;
  reg     [N-1:0] above_next;
  reg     [N-1:0] masked;
  reg             found;
  reg             run;
  integer         i;
  integer         j;

  assign any = |req;

  // a shown request that was not taken keeps the port
  always @* begin
    masked  = req & above_reg;
    gnt     = {N{1'b0}};
    gnt_idx = {W{1'b0}};
    found   = 1'b0;
    if (lock_valid && req[lock_idx]) begin
      gnt[lock_idx] = 1'b1;
      gnt_idx       = lock_idx;
      found         = 1'b1;
    end
    for (i = 0; i < N; i = i + 1) begin
      if (masked[i] && !found) begin
        gnt[i]  = 1'b1;
        gnt_idx = i[W-1:0];
        found   = 1'b1;
      end
    end
    for (i = 0; i < N; i = i + 1) begin
      if (req[i] && !found) begin
        gnt[i]  = 1'b1;
        gnt_idx = i[W-1:0];
        found   = 1'b1;
      end
    end
  end

  // requesters above the last grant go first next time
  always @* begin
    run = 1'b0;
    for (j = 0; j < N; j = j + 1) begin
      above_next[j] = run;
      run           = run | gnt[j];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      above_reg <= {N{1'b0}};
    end else if (advance && any) begin
      above_reg <= above_next;
    end
  end

endmodule
