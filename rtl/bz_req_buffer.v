`include "bz_defs.vh"

module bz_req_buffer #(
    parameter COUNT_W = 3
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  init_done,
    input  wire                                  in_valid,
    output wire                                  in_ready,
    input  wire [                 `BZ_REQ_W-1:0] in_flit,
    input  wire [                 `BZ_ERR_W-1:0] in_err,
    input  wire                                  io_valid,
    output wire                                  io_ready,
    input  wire [          `BZ_SLICE_ADDR_W-1:0] io_slice_addr,
    input  wire [                  `BZ_PL_W-1:0] io_payload,
    input  wire                                  drain_valid,
    output wire                                  drain_ready,
    input  wire [          `BZ_SLICE_ADDR_W-1:0] drain_slice_addr,
    input  wire [                  `BZ_PL_W-1:0] drain_payload,
    input  wire [                 `BZ_RCL_N-1:0] rcl_valid,
    input  wire [`BZ_RCL_N*`BZ_SLICE_ADDR_W-1:0] rcl_slice_addr,
    input  wire                                  rcl_done_valid,
    input  wire [              `BZ_RCL_BITS-1:0] rcl_done_idx,
    output wire                                  dispatch_valid,
    input  wire                                  dispatch_ready,
    output wire [                  `BZ_RB_W-1:0] dispatch_idx,
    output wire [          `BZ_SLICE_ADDR_W-1:0] dispatch_slice_addr,
    output wire [                  `BZ_PL_W-1:0] dispatch_payload,
    input  wire                                  free_valid,
    input  wire [                  `BZ_RB_W-1:0] free_idx,
    input  wire                                  free_credit,
    input  wire                                  credit_ret_valid,
    input  wire [               `BZ_AGENT_W-1:0] credit_ret_agent,
    input  wire [                   COUNT_W-1:0] credit_ret_count,
    output wire                                  credit_valid,
    input  wire                                  credit_ready,
    output wire [                 `BZ_RSP_W-1:0] credit_flit,
    output wire [                  `BZ_RB_N-1:0] rb_live,
    output reg                                   chain_append
);

  localparam SH_W = $clog2(`BZ_RB_SH_N);
  localparam IO_W = $clog2(`BZ_RB_IO_N);
  localparam [`BZ_RB_W-1:0] IO_BASE = `BZ_RB_IO_BASE;
  localparam [`BZ_RB_W-1:0] SH_BASE = `BZ_RB_SH_BASE;
  localparam [1:0] SRC_MESH = 2'd0;
  localparam [1:0] SRC_IO = 2'd1;
  localparam [1:0] SRC_DRAIN = 2'd2;

  wire [                 `BZ_RB_N-1:0] live;
  // line addresses, chain outcome and queue level are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BZ_RB_N*`BZ_SLICE_ADDR_W-1:0] line_flat;
  wire                                 acc_chained;
  wire                                 acc_blocked;
  wire                                 queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [              `BZ_RB_SH_N-1:0] pool_idle;
  wire [              `BZ_RB_IO_N-1:0] io_idle;
  wire [                     SH_W-1:0] pool_slot;
  wire [                     IO_W-1:0] io_slot;
  wire                                 pool_open;

  wire                                 mesh_want;
  wire                                 io_want;
  wire                                 drain_want;
  reg                                  mesh_win;
  reg                                  io_win;
  reg                                  drain_win;
  reg  [                          1:0] last_src_reg;

  wire                                 req_take;
  wire                                 io_take;
  wire                                 drain_take;
  wire                                 req_shared;
  wire [              `BZ_AGENT_W-1:0] req_agent;
  // LA[3:0] follows from the slice number
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 `BZ_LA_W-1:0] req_la;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [                 `BZ_PL_W-1:0] req_payload;

  wire                                 acc_valid;
  wire [                 `BZ_RB_W-1:0] acc_idx;
  wire [         `BZ_SLICE_ADDR_W-1:0] acc_slice_addr;
  wire [                 `BZ_PL_W-1:0] acc_payload;
  wire                                 acc_elig;

  wire                                 suc_valid;
  wire [                 `BZ_RB_W-1:0] suc_idx;
  wire                                 rel_valid;
  wire [                 `BZ_RB_W-1:0] rel_idx;

  wire                                 rd_en;
  wire [                 `BZ_RB_W-1:0] rd_addr;
  wire [                 `BZ_PL_W-1:0] rd_data;
  wire [         `BZ_SLICE_ADDR_W-1:0] rd_line;

  function automatic [SH_W-1:0] first_pool;
    input [`BZ_RB_SH_N-1:0] vec;
    integer k;
    reg found;
    begin
      first_pool = {SH_W{1'b0}};
      found = 1'b0;
      for (k = 0; k < `BZ_RB_SH_N; k = k + 1) begin
        if (vec[k] && !found) begin
          first_pool = k[SH_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  function automatic [IO_W-1:0] first_io;
    input [`BZ_RB_IO_N-1:0] vec;
    integer k;
    reg found;
    begin
      first_io = {IO_W{1'b0}};
      found = 1'b0;
      for (k = 0; k < `BZ_RB_IO_N; k = k + 1) begin
        if (vec[k] && !found) begin
          first_io = k[IO_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // free entries
  assign pool_idle = ~live[`BZ_RB_SH_BASE+:`BZ_RB_SH_N];
  assign io_idle = ~live[`BZ_RB_IO_BASE+:`BZ_RB_IO_N];
  assign pool_slot = first_pool(pool_idle);
  assign io_slot = first_io(io_idle);

  // source select, round robin over mesh, i/o and drain
  // The source taken last goes to the back, and a source that stays valid with room waits at most
  // two cycles. Every mesh request arrives with a credit and the dispatch queue holds every entry,
  // so the mesh input is held back only in a cycle where another source is taken.
  assign mesh_want = init_done && in_valid;
  assign io_want = init_done && io_valid && (|io_idle);
  assign drain_want = init_done && drain_valid && pool_open;

  always @* begin
    mesh_win = 1'b0;
    io_win = 1'b0;
    drain_win = 1'b0;
    case (last_src_reg)
      SRC_MESH: begin
        io_win = io_want;
        drain_win = drain_want && !io_want;
        mesh_win = mesh_want && !io_want && !drain_want;
      end
      SRC_IO: begin
        drain_win = drain_want;
        mesh_win = mesh_want && !drain_want;
        io_win = io_want && !drain_want && !mesh_want;
      end
      default: begin
        mesh_win = mesh_want;
        io_win = io_want && !mesh_want;
        drain_win = drain_want && !mesh_want && !io_want;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_src_reg <= SRC_DRAIN;
    end else if (mesh_win) begin
      last_src_reg <= SRC_MESH;
    end else if (io_win) begin
      last_src_reg <= SRC_IO;
    end else if (drain_win) begin
      last_src_reg <= SRC_DRAIN;
    end
  end

  assign in_ready    = init_done && !io_win && !drain_win;
  assign io_ready    = init_done && (|io_idle) && !mesh_win && !drain_win;
  assign drain_ready = init_done && pool_open && !mesh_win && !io_win;
  assign req_take    = mesh_win;
  assign io_take     = io_win;
  assign drain_take  = drain_win;

  assign req_shared  = in_flit[`BZ_REQ_SHARED];
  assign req_agent   = in_flit[`BZ_REQ_SRC];
  assign req_la      = in_flit[`BZ_REQ_LA];

  always @* begin
    req_payload                = {`BZ_PL_W{1'b0}};
    req_payload[`BZ_PL_OP]     = in_flit[`BZ_REQ_OP];
    req_payload[`BZ_PL_SRC]    = req_agent;
    req_payload[`BZ_PL_TXN]    = in_flit[`BZ_REQ_TXN];
    req_payload[`BZ_PL_OFF]    = in_flit[`BZ_REQ_OFF];
    req_payload[`BZ_PL_SHARED] = req_shared;
    req_payload[`BZ_PL_AOP]    = in_flit[`BZ_REQ_AOP];
    req_payload[`BZ_PL_ASIZE]  = in_flit[`BZ_REQ_ASIZE];
    req_payload[`BZ_PL_ERR]    = in_err;
    req_payload[`BZ_PL_KIND]   = `BZ_KIND_AGENT;
  end

  assign acc_valid = req_take || io_take || drain_take;
  assign acc_idx = req_take ? (req_shared ? (SH_BASE + {{(`BZ_RB_W - SH_W) {1'b0}}, pool_slot}) :
                                            {{(`BZ_RB_W - `BZ_AGENT_W) {1'b0}}, req_agent}) :
      io_take ? (IO_BASE + {{(`BZ_RB_W - IO_W) {1'b0}}, io_slot}) :
      (SH_BASE + {{(`BZ_RB_W - SH_W) {1'b0}}, pool_slot});
  assign acc_slice_addr = req_take ? req_la[`BZ_LA_W-1:`BZ_LA_W-`BZ_SLICE_ADDR_W] : io_take ? io_slice_addr : drain_slice_addr;
  assign acc_payload = req_take ? req_payload : io_take ? io_payload : drain_payload;

  // line compare and wait chains
  bz_rb_chain u_chain (
      .clk           (clk),
      .rst_n         (rst_n),
      .acc_valid     (acc_valid),
      .acc_idx       (acc_idx),
      .acc_slice_addr(acc_slice_addr),
      .rcl_valid     (rcl_valid),
      .rcl_slice_addr(rcl_slice_addr),
      .rcl_done_valid(rcl_done_valid),
      .rcl_done_idx  (rcl_done_idx),
      .free_valid    (free_valid),
      .free_idx      (free_idx),
      .live          (live),
      .line_flat     (line_flat),
      .acc_elig      (acc_elig),
      .acc_chained   (acc_chained),
      .acc_blocked   (acc_blocked),
      .suc_valid     (suc_valid),
      .suc_idx       (suc_idx),
      .rel_valid     (rel_valid),
      .rel_idx       (rel_idx)
  );

  // payload store
  bz_ram_1r1w #(
      .WIDTH (`BZ_PL_W),
      .DEPTH (`BZ_RB_N),
      .ADDR_W(`BZ_RB_W)
  ) u_payload (
      .clk    (clk),
      .wr_en  (acc_valid),
      .wr_addr(acc_idx),
      .wr_data(acc_payload),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  bz_ram_1r1w #(
      .WIDTH (`BZ_SLICE_ADDR_W),
      .DEPTH (`BZ_RB_N),
      .ADDR_W(`BZ_RB_W)
  ) u_line (
      .clk    (clk),
      .wr_en  (acc_valid),
      .wr_addr(acc_idx),
      .wr_data(acc_slice_addr),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_line)
  );

  assign rb_live = live;

  // event: a request appended behind a live request of its line
  always @(posedge clk) begin
    if (!rst_n) begin
      chain_append <= 1'b0;
    end else begin
      chain_append <= acc_chained;
    end
  end

  // dispatch queue
  bz_rb_dispatch u_dispatch (
      .clk                (clk),
      .rst_n              (rst_n),
      .suc_valid          (suc_valid),
      .suc_idx            (suc_idx),
      .rel_valid          (rel_valid),
      .rel_idx            (rel_idx),
      .acc_elig           (acc_elig),
      .acc_idx            (acc_idx),
      .acc_slice_addr     (acc_slice_addr),
      .acc_payload        (acc_payload),
      .rd_en              (rd_en),
      .rd_addr            (rd_addr),
      .rd_data            (rd_data),
      .rd_line            (rd_line),
      .dispatch_valid     (dispatch_valid),
      .dispatch_ready     (dispatch_ready),
      .dispatch_idx       (dispatch_idx),
      .dispatch_slice_addr(dispatch_slice_addr),
      .dispatch_payload   (dispatch_payload),
      .queue_full         (queue_full)
  );

  // request credits and shared grants
  bz_rb_credit #(
      .COUNT_W(COUNT_W)
  ) u_credit (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_take        (req_take),
      .req_agent       (req_agent),
      .req_shared      (req_shared),
      .req_more        (in_flit[`BZ_REQ_MORE]),
      .req_slot        (pool_slot),
      .drain_valid     (drain_valid),
      .drain_take      (drain_take),
      .drain_slot      (pool_slot),
      .free_valid      (free_valid),
      .free_idx        (free_idx),
      .free_credit     (free_credit),
      .credit_ret_valid(credit_ret_valid),
      .credit_ret_agent(credit_ret_agent),
      .credit_ret_count(credit_ret_count),
      .pool_open       (pool_open),
      .credit_valid    (credit_valid),
      .credit_ready    (credit_ready),
      .credit_flit     (credit_flit)
  );

endmodule
