module bz_trk_rr #(
    parameter N = 64,
    parameter W = 6
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output reg  [N-1:0] grant,
    output reg  [W-1:0] grant_idx,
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

  // requesters above the last grant first, then from the bottom
  always @* begin
    masked    = req & above_reg;
    grant     = {N{1'b0}};
    grant_idx = {W{1'b0}};
    found     = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      if (masked[i] && !found) begin
        grant[i] = 1'b1;
        grant_idx = i[W-1:0];
        found = 1'b1;
      end
    end
    for (i = 0; i < N; i = i + 1) begin
      if (req[i] && !found) begin
        grant[i] = 1'b1;
        grant_idx = i[W-1:0];
        found = 1'b1;
      end
    end
  end

  always @* begin
    run = 1'b0;
    for (j = 0; j < N; j = j + 1) begin
      above_next[j] = run;
      run           = run | grant[j];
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
