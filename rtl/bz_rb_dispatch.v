`include "bz_defs.vh"

module bz_rb_dispatch #(
    parameter N         = `BZ_RB_N,
    parameter IDX_W     = `BZ_RB_W,
    parameter LINE_W    = `BZ_SLICE_ADDR_W,
    parameter PAYLOAD_W = `BZ_PL_W
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 successor_valid,
    input  wire [    IDX_W-1:0] successor_idx,
    input  wire                 release_valid,
    input  wire [    IDX_W-1:0] release_idx,
    input  wire                 accept_valid,
    input  wire                 accept_eligible,
    input  wire [    IDX_W-1:0] accept_idx,
    input  wire [   LINE_W-1:0] accept_slice_addr,
    input  wire [PAYLOAD_W-1:0] accept_payload,
    output wire                 rd_en,
    output wire [    IDX_W-1:0] rd_addr,
    input  wire [PAYLOAD_W-1:0] rd_data,
    input  wire [   LINE_W-1:0] rd_line,
    output wire                 dispatch_valid,
    input  wire                 dispatch_ready,
    output wire [    IDX_W-1:0] dispatch_idx,
    output wire [   LINE_W-1:0] dispatch_slice_addr,
    output wire [PAYLOAD_W-1:0] dispatch_payload,
    output wire                 head_load,
    output wire [    IDX_W-1:0] head_idx_next,
    output wire [   LINE_W-1:0] head_slice_addr_next,
    output wire [PAYLOAD_W-1:0] head_payload_next,
    output wire                 queue_full
);

  localparam POINTER_W = (N > 1) ? $clog2(N) : 1;
  localparam COUNT_W = $clog2(N + 1);
  localparam [POINTER_W:0] LAST = N - 1;
  localparam [COUNT_W-1:0] DEPTH = N;

  reg  [  N*IDX_W-1:0] slot_reg;
  reg  [POINTER_W-1:0] rd_pointer_reg;
  reg  [POINTER_W-1:0] wr_pointer_reg;
  reg  [  COUNT_W-1:0] count_reg;

  reg                  head_valid_reg;
  reg  [    IDX_W-1:0] head_idx_reg;
  reg  [   LINE_W-1:0] head_slice_addr_reg;
  reg  [PAYLOAD_W-1:0] head_payload_reg;

  reg                  front_forward_reg;
  reg  [   LINE_W-1:0] forward_slice_addr_reg;
  reg  [PAYLOAD_W-1:0] forward_payload_reg;

  wire                 head_free;
  wire                 queue_empty;
  wire                 pop;
  wire                 bypass;
  wire                 accept_push;
  wire [    IDX_W-1:0] front_idx;
  wire [    IDX_W-1:0] second_idx;
  wire                 next_in_queue;
  wire                 next_from_accept;
  wire [   LINE_W-1:0] front_slice_addr;
  wire [PAYLOAD_W-1:0] front_payload;
  wire [        N-1:0] slot_first_hot;
  wire [        N-1:0] slot_second_hot;
  wire [        N-1:0] slot_third_hot;
  wire [        N-1:0] release_slot_hot;
  wire [        N-1:0] accept_slot_hot;
  wire [POINTER_W-1:0] wr_pointer_plus_one;
  wire [POINTER_W-1:0] wr_pointer_plus_two;
  wire [POINTER_W-1:0] wr_pointer_plus_three;
  wire [POINTER_W-1:0] accept_position;
  wire [POINTER_W-1:0] accept_position_after;
  wire [POINTER_W-1:0] wr_pointer_next;
  wire [          1:0] resume_count;
  wire [  COUNT_W-1:0] count_kept;
  wire                 forward_load;

  function automatic [POINTER_W-1:0] pointer_add;
    input [POINTER_W-1:0] pointer;
    input [1:0] step;
    reg [POINTER_W:0] sum;
    begin
      sum = {1'b0, pointer} + {{(POINTER_W - 1) {1'b0}}, step};
      if (sum > LAST) sum = sum - (LAST + 1'b1);
      pointer_add = sum[POINTER_W-1:0];
    end
  endfunction

  assign queue_empty = (count_reg == {COUNT_W{1'b0}});
  assign queue_full = (count_reg == DEPTH);
  assign head_free = !head_valid_reg || dispatch_ready;
  assign pop = !queue_empty && head_free;

  // a newly eligible request goes straight to the head register when nothing is ahead of it
  assign bypass = accept_eligible && queue_empty && !successor_valid && !release_valid && head_free;
  assign accept_push = accept_eligible && !bypass;
  assign resume_count = {1'b0, successor_valid} + {1'b0, release_valid};

  // queue slots for up to three pushes per cycle, in the order successor, released head, new request
  // The successor and release valids arrive late from the tracker's free, so they only select among
  // slots and pointers worked out ahead from the write pointer. An accepted request is written at its
  // slot whether or not it is pushed. That slot lies past the count and is free, because the accepted
  // entry is not live, and the line compare then reaches only the final selects of count and pointer.
  assign slot_first_hot = {{(N - 1) {1'b0}}, 1'b1} << wr_pointer_reg;
  assign slot_second_hot = {slot_first_hot[N-2:0], slot_first_hot[N-1]};
  assign slot_third_hot = {slot_second_hot[N-2:0], slot_second_hot[N-1]};
  assign release_slot_hot = successor_valid ? slot_second_hot : slot_first_hot;
  assign accept_slot_hot = (successor_valid && release_valid) ? slot_third_hot :
      (successor_valid || release_valid) ? slot_second_hot : slot_first_hot;

  assign wr_pointer_plus_one = pointer_add(wr_pointer_reg, 2'd1);
  assign wr_pointer_plus_two = pointer_add(wr_pointer_reg, 2'd2);
  assign wr_pointer_plus_three = pointer_add(wr_pointer_reg, 2'd3);
  assign accept_position = (successor_valid && release_valid) ? wr_pointer_plus_two :
      (successor_valid || release_valid) ? wr_pointer_plus_one : wr_pointer_reg;
  assign accept_position_after = (successor_valid && release_valid) ? wr_pointer_plus_three :
      (successor_valid || release_valid) ? wr_pointer_plus_two : wr_pointer_plus_one;

  assign front_idx = slot_reg[rd_pointer_reg*IDX_W+:IDX_W];
  assign second_idx = slot_reg[pointer_add(rd_pointer_reg, 2'd1)*IDX_W+:IDX_W];

  integer k;
  always @(posedge clk) begin
    for (k = 0; k < N; k = k + 1) begin
      if (successor_valid && slot_first_hot[k]) slot_reg[k*IDX_W+:IDX_W] <= successor_idx;
      if (release_valid && release_slot_hot[k]) slot_reg[k*IDX_W+:IDX_W] <= release_idx;
      if (accept_valid && accept_slot_hot[k]) slot_reg[k*IDX_W+:IDX_W] <= accept_idx;
    end
  end

  // queue pointers
  assign count_kept = count_reg + {{(COUNT_W - 2) {1'b0}}, resume_count} - {{(COUNT_W - 1) {1'b0}}, pop};
  assign wr_pointer_next = accept_push ? accept_position_after : accept_position;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pointer_reg <= {POINTER_W{1'b0}};
      wr_pointer_reg <= {POINTER_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (pop) rd_pointer_reg <= pointer_add(rd_pointer_reg, 2'd1);
      wr_pointer_reg <= wr_pointer_next;
      count_reg <= accept_push ? count_kept + {{(COUNT_W - 1) {1'b0}}, 1'b1} : count_kept;
    end
  end

  // read ahead for the entry at the front in the next cycle
  // A successor or released head that becomes the front is read in its push cycle, with the index
  // from the link registers. A new request cannot be read in the cycle it is written, so it is
  // taken from the forward register instead, which loads with every request accepted while nothing
  // else can become the front.
  assign next_in_queue = (count_reg > {{(COUNT_W - 1) {1'b0}}, pop});
  assign forward_load = accept_valid && !next_in_queue && !successor_valid && !release_valid;
  assign next_from_accept = forward_load && accept_push;
  assign rd_en = next_in_queue || successor_valid || release_valid;
  assign rd_addr = next_in_queue ? (pop ? second_idx : front_idx) : successor_valid ? successor_idx : release_idx;

  // forward register for a new request that becomes the front as it is written
  always @(posedge clk) begin
    if (!rst_n) begin
      front_forward_reg <= 1'b0;
    end else begin
      front_forward_reg <= next_from_accept;
    end
  end

  always @(posedge clk) begin
    if (forward_load) begin
      forward_slice_addr_reg <= accept_slice_addr;
      forward_payload_reg <= accept_payload;
    end
  end

  assign front_slice_addr     = front_forward_reg ? forward_slice_addr_reg : rd_line;
  assign front_payload        = front_forward_reg ? forward_payload_reg : rd_data;

  // head register, loaded from the queue front or from the request accepted in this cycle
  // The fields load in every cycle in which the head is free, whether or not a request comes, so
  // that the line compare behind the bypass reaches only the valid bit and not the enables of the
  // head register and its copies.
  assign head_load            = head_free;
  assign head_idx_next        = pop ? front_idx : accept_idx;
  assign head_slice_addr_next = pop ? front_slice_addr : accept_slice_addr;
  assign head_payload_next    = pop ? front_payload : accept_payload;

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
      head_payload_reg    <= {PAYLOAD_W{1'b0}};
    end else if (head_load) begin
      head_idx_reg        <= head_idx_next;
      head_slice_addr_reg <= head_slice_addr_next;
      head_payload_reg    <= head_payload_next;
    end
  end

  assign dispatch_valid      = head_valid_reg;
  assign dispatch_idx        = head_idx_reg;
  assign dispatch_slice_addr = head_slice_addr_reg;
  assign dispatch_payload    = head_payload_reg;

endmodule
