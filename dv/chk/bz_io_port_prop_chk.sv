`include "bz_defs.vh"

module bz_io_port_prop_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic [`BZ_IO_SLOTS-1:0]  busy,
    input logic                     aw_take,
    input logic [`BZ_IOID_W-1:0]    aw_id,
    input logic [`BZ_IO_SLOT_W-1:0] aw_slot,
    input logic                     b_load,
    input logic [`BZ_IO_SLOT_W-1:0] b_slot,
    input logic [`BZ_IOID_W-1:0]    slot_id  [`BZ_IO_SLOTS]
);

  localparam int IDS = 1 << `BZ_IOID_W;

  // arrival number of every write per AXI id
  logic [3:0] aw_count[IDS];
  logic [3:0] b_count[IDS];
  logic [3:0] seq[`BZ_IO_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        aw_count[i] <= '0;
        b_count[i]  <= '0;
      end
    end else begin
      if (aw_take) begin
        seq[aw_slot] <= aw_count[aw_id];
        aw_count[aw_id] <= aw_count[aw_id] + 4'd1;
      end
      if (b_load) b_count[slot_id[b_slot]] <= b_count[slot_id[b_slot]] + 4'd1;
    end
  end

  // properties of the I/O write-order proof
  a_slot_free_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> !busy[aw_slot]);
  a_response_for_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) b_load |-> busy[b_slot]);
  a_response_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_load |-> seq[b_slot] == b_count[slot_id[b_slot]]);

endmodule

bind bz_io_port_wr bz_io_port_prop_chk u_io_port_prop_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .busy   (busy_reg),
    .aw_take(aw_take),
    .aw_id  (s_axi_awid),
    .aw_slot(aw_slot),
    .b_load (b_load),
    .b_slot (b_slot),
    .slot_id(id_reg)
);
