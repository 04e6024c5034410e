`include "bz_defs.vh"

module bz_rb_dispatch #(
    parameter N      = `BZ_RB_N,
    parameter IDX_W  = `BZ_RB_W,
    parameter LINE_W = `BZ_SLICE_ADDR_W,
    parameter PL_W   = `BZ_PL_W
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              suc_valid,
    input  wire [ IDX_W-1:0] suc_idx,
    input  wire              rel_valid,
    input  wire [ IDX_W-1:0] rel_idx,
    input  wire              acc_elig,
    input  wire [ IDX_W-1:0] acc_idx,
    input  wire [LINE_W-1:0] acc_slice_addr,
    input  wire [  PL_W-1:0] acc_payload,
    output wire              rd_en,
    output wire [ IDX_W-1:0] rd_addr,
    input  wire [  PL_W-1:0] rd_data,
    input  wire [LINE_W-1:0] rd_line,
    output wire              dispatch_valid,
    input  wire              dispatch_ready,
    output wire [ IDX_W-1:0] dispatch_idx,
    output wire [LINE_W-1:0] dispatch_slice_addr,
    output wire [  PL_W-1:0] dispatch_payload,
    output wire              head_load,
    output wire [ IDX_W-1:0] head_idx_next,
    output wire [LINE_W-1:0] head_slice_addr_next,
    output wire [  PL_W-1:0] head_payload_next,
    output wire              queue_full
);

  localparam PTR_W = (N > 1) ? $clog2(N) : 1;
  localparam CNT_W = $clog2(N + 1);
  localparam [PTR_W:0] LAST = N - 1;
  localparam [CNT_W-1:0] DEPTH = N;

  reg  [N*IDX_W-1:0] slot_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  CNT_W-1:0] count_reg;

  reg                head_valid_reg;
  reg  [  IDX_W-1:0] head_idx_reg;
  reg  [ LINE_W-1:0] head_slice_addr_reg;
  reg  [   PL_W-1:0] head_pl_reg;

  reg                front_fwd_reg;
  reg  [ LINE_W-1:0] fwd_slice_addr_reg;
  reg  [   PL_W-1:0] fwd_pl_reg;

  wire               head_free;
  wire               queue_empty;
  wire               pop;
  wire               bypass;
  wire               acc_push;
  wire [  IDX_W-1:0] front_idx;
  wire [  IDX_W-1:0] second_idx;
  wire               next_in_queue;
  wire               next_from_acc;
  wire [ LINE_W-1:0] front_slice_addr;
  wire [   PL_W-1:0] front_pl;
  wire [  PTR_W-1:0] pos_rel;
  wire [  PTR_W-1:0] pos_acc;
  wire [  PTR_W-1:0] wr_ptr_next;
  wire [        1:0] push_count;

  function automatic [PTR_W-1:0] ptr_add;
    input [PTR_W-1:0] ptr;
    input [1:0] step;
    reg [PTR_W:0] sum;
    begin
      sum = {1'b0, ptr} + {{(PTR_W - 1) {1'b0}}, step};
      if (sum > LAST) sum = sum - (LAST + 1'b1);
      ptr_add = sum[PTR_W-1:0];
    end
  endfunction

  assign queue_empty = (count_reg == {CNT_W{1'b0}});
  assign queue_full  = (count_reg == DEPTH);
  assign head_free   = !head_valid_reg || dispatch_ready;
  assign pop         = !queue_empty && head_free;

  // a newly eligible request goes straight to the head register when nothing is ahead of it
  assign bypass      = acc_elig && queue_empty && !suc_valid && !rel_valid && head_free;
  assign acc_push    = acc_elig && !bypass;
  assign push_count  = {1'b0, suc_valid} + {1'b0, rel_valid} + {1'b0, acc_push};

  // queue slots for up to three pushes per cycle, in the order successor, released head, new request
  assign pos_rel     = ptr_add(wr_ptr_reg, {1'b0, suc_valid});
  assign pos_acc     = ptr_add(wr_ptr_reg, {1'b0, suc_valid} + {1'b0, rel_valid});
  assign wr_ptr_next = ptr_add(wr_ptr_reg, push_count);

  assign front_idx   = slot_reg[rd_ptr_reg*IDX_W+:IDX_W];
  assign second_idx  = slot_reg[ptr_add(rd_ptr_reg, 2'd1)*IDX_W+:IDX_W];

  integer k;
  always @(posedge clk) begin
    for (k = 0; k < N; k = k + 1) begin
      if (suc_valid && (wr_ptr_reg == k[PTR_W-1:0])) slot_reg[k*IDX_W+:IDX_W] <= suc_idx;
      if (rel_valid && (pos_rel == k[PTR_W-1:0])) slot_reg[k*IDX_W+:IDX_W] <= rel_idx;
      if (acc_push && (pos_acc == k[PTR_W-1:0])) slot_reg[k*IDX_W+:IDX_W] <= acc_idx;
    end
  end

  // queue pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (pop) rd_ptr_reg <= ptr_add(rd_ptr_reg, 2'd1);
      wr_ptr_reg <= wr_ptr_next;
      count_reg  <= count_reg + {{(CNT_W - 2) {1'b0}}, push_count} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  // read ahead for the entry at the front in the next cycle
  // A successor or released head that becomes the front is read in its push cycle, with the index
  // from the link registers. A new request cannot be read in the cycle it is written, so it is
  // taken from the forward register instead.
  assign next_in_queue = (count_reg > {{(CNT_W - 1) {1'b0}}, pop});
  assign next_from_acc = !next_in_queue && !suc_valid && !rel_valid && acc_push;
  assign rd_en = next_in_queue || suc_valid || rel_valid;
  assign rd_addr = next_in_queue ? (pop ? second_idx : front_idx) : suc_valid ? suc_idx : rel_idx;

  // forward register for a new request that becomes the front as it is written
  always @(posedge clk) begin
    if (!rst_n) begin
      front_fwd_reg <= 1'b0;
    end else begin
      front_fwd_reg <= next_from_acc;
    end
  end

  always @(posedge clk) begin
    if (next_from_acc) begin
      fwd_slice_addr_reg <= acc_slice_addr;
      fwd_pl_reg <= acc_payload;
    end
  end

  assign front_slice_addr     = front_fwd_reg ? fwd_slice_addr_reg : rd_line;
  assign front_pl             = front_fwd_reg ? fwd_pl_reg : rd_data;

  // head register, loaded from the queue front or from the request accepted in this cycle
  // The fields load in every cycle in which the head is free, whether or not a request comes, so
  // that the line compare behind the bypass reaches only the valid bit and not the enables of the
  // head register and its copies.
  assign head_load            = head_free;
  assign head_idx_next        = pop ? front_idx : acc_idx;
  assign head_slice_addr_next = pop ? front_slice_addr : acc_slice_addr;
  assign head_payload_next    = pop ? front_pl : acc_payload;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
    end else if (pop || bypass) begin
      head_valid_reg <= 1'b1;
    end else if (dispatch_ready) begin
      head_valid_reg <= 1'b0;
    end
  end

  // the group copies in bz_req_buffer reset and load with these fields
  always @(posedge clk) begin
    if (!rst_n) begin
      head_idx_reg        <= {IDX_W{1'b0}};
      head_slice_addr_reg <= {LINE_W{1'b0}};
      head_pl_reg         <= {PL_W{1'b0}};
    end else if (head_load) begin
      head_idx_reg        <= head_idx_next;
      head_slice_addr_reg <= head_slice_addr_next;
      head_pl_reg         <= head_payload_next;
    end
  end

  assign dispatch_valid      = head_valid_reg;
  assign dispatch_idx        = head_idx_reg;
  assign dispatch_slice_addr = head_slice_addr_reg;
  assign dispatch_payload    = head_pl_reg;

endmodule
