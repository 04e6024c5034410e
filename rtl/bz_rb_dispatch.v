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
  reg                head_ram_reg;

  wire               head_free;
  wire               queue_empty;
  wire               pop;
  wire               bypass;
  wire               acc_push;
  wire [  IDX_W-1:0] front_idx;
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

  // read ahead of the payload and line for the queue front
  assign rd_en       = !queue_empty;
  assign rd_addr     = front_idx;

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

  // head register
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      head_ram_reg   <= 1'b0;
    end else if (pop) begin
      head_valid_reg <= 1'b1;
      head_ram_reg   <= 1'b1;
    end else if (bypass) begin
      head_valid_reg <= 1'b1;
      head_ram_reg   <= 1'b0;
    end else if (dispatch_ready) begin
      head_valid_reg <= 1'b0;
      head_ram_reg   <= 1'b0;
    end else begin
      head_ram_reg <= 1'b0;
    end
  end

  // the ram output is only valid in the cycle after the read, so a stalled head keeps its own copy
  always @(posedge clk) begin
    if (pop) begin
      head_idx_reg <= front_idx;
    end else if (bypass) begin
      head_idx_reg <= acc_idx;
      head_slice_addr_reg <= acc_slice_addr;
      head_pl_reg <= acc_payload;
    end else if (head_ram_reg) begin
      head_slice_addr_reg <= rd_line;
      head_pl_reg <= rd_data;
    end
  end

  assign dispatch_valid      = head_valid_reg;
  assign dispatch_idx        = head_idx_reg;
  assign dispatch_slice_addr = head_ram_reg ? rd_line : head_slice_addr_reg;
  assign dispatch_payload    = head_ram_reg ? rd_data : head_pl_reg;

endmodule
