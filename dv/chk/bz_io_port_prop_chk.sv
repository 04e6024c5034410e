`include "bz_defs.vh"

module bz_io_port_prop_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic [ `BZ_IO_SLOTS-1:0] busy,
    input logic                     accept,
    input logic [   `BZ_IOID_W-1:0] accept_id,
    input logic [`BZ_IO_SLOT_W-1:0] accept_slot,
    input logic                     retire,
    input logic [`BZ_IO_SLOT_W-1:0] retire_slot,
    input logic [   `BZ_IOID_W-1:0] slot_id    [`BZ_IO_SLOTS]
);

  localparam int IDS = 1 << `BZ_IOID_W;

  // arrival number of every request per AXI id
  logic [3:0] accept_count[IDS];
  logic [3:0] retire_count[IDS];
  logic [3:0] seq[`BZ_IO_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        accept_count[i] <= '0;
        retire_count[i] <= '0;
      end
    end else begin
      if (accept) begin
        seq[accept_slot] <= accept_count[accept_id];
        accept_count[accept_id] <= accept_count[accept_id] + 4'd1;
      end
      if (retire) retire_count[slot_id[retire_slot]] <= retire_count[slot_id[retire_slot]] + 4'd1;
    end
  end

  // properties of the I/O order proofs
  a_slot_free_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !busy[accept_slot]);
  a_retire_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> busy[retire_slot]);
  a_retire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire |-> seq[retire_slot] == retire_count[slot_id[retire_slot]]);

endmodule

// a B frees a write slot, a burst start frees a read slot
bind bz_io_port_wr bz_io_port_prop_chk u_io_port_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .busy       (busy_reg),
    .accept     (aw_take),
    .accept_id  (s_axi_awid),
    .accept_slot(aw_slot),
    .retire     (b_load),
    .retire_slot(b_slot),
    .slot_id    (id_reg)
);

bind bz_io_port_rd bz_io_port_prop_chk u_io_port_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .busy       (busy_reg),
    .accept     (ar_take),
    .accept_id  (s_axi_arid),
    .accept_slot(ar_slot),
    .retire     (start),
    .retire_slot(start_slot),
    .slot_id    (id_reg)
);
