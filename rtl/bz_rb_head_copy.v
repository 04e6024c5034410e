`include "bz_defs.vh"

// kept as a module of its own so that synthesis cannot merge the copies of the head register
(* keep_hierarchy *)
module bz_rb_head_copy #(
    parameter IDX_W = `BZ_RB_W,
    parameter SET_W = `BZ_SET_BITS,
    parameter PAYLOAD_W = `BZ_PL_W
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 load,
    input  wire [    IDX_W-1:0] idx_next,
    input  wire [    SET_W-1:0] set_next,
    input  wire [PAYLOAD_W-1:0] payload_next,
    output wire [    IDX_W-1:0] idx,
    output wire [    SET_W-1:0] set,
    output wire [PAYLOAD_W-1:0] payload
);

  reg [IDX_W-1:0] idx_reg;
  reg [SET_W-1:0] set_reg;
  reg [PAYLOAD_W-1:0] payload_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      idx_reg     <= {IDX_W{1'b0}};
      set_reg     <= {SET_W{1'b0}};
      payload_reg <= {PAYLOAD_W{1'b0}};
    end else if (load) begin
      idx_reg     <= idx_next;
      set_reg     <= set_next;
      payload_reg <= payload_next;
    end
  end

  assign idx     = idx_reg;
  assign set     = set_reg;
  assign payload = payload_reg;

endmodule
