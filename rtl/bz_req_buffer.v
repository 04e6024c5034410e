`include "bz_defs.vh"

module bz_req_buffer #(
    parameter COUNT_W = 3
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     init_done,
    input  wire                                     in_valid,
    output wire                                     in_ready,
    input  wire [                    `BZ_REQ_W-1:0] in_flit,
    input  wire [                    `BZ_ERR_W-1:0] in_err,
    input  wire                                     io_valid,
    output wire                                     io_ready,
    input  wire [             `BZ_SLICE_ADDR_W-1:0] io_slice_addr,
    input  wire [                     `BZ_PL_W-1:0] io_payload,
    input  wire                                     drain_valid,
    output wire                                     drain_ready,
    input  wire [             `BZ_SLICE_ADDR_W-1:0] drain_slice_addr,
    input  wire [                     `BZ_PL_W-1:0] drain_payload,
    input  wire [                 `BZ_RECALL_N-1:0] recall_valid,
    input  wire [`BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr,
    input  wire                                     recall_done_valid,
    input  wire [              `BZ_RECALL_BITS-1:0] recall_done_idx,
    output wire                                     dispatch_valid,
    input  wire                                     dispatch_ready,
    output wire [                     `BZ_RB_W-1:0] dispatch_idx,
    output wire [             `BZ_SLICE_ADDR_W-1:0] dispatch_slice_addr,
    output wire [                     `BZ_PL_W-1:0] dispatch_payload,
    output wire [      `BZ_TRK_GROUPS*`BZ_RB_W-1:0] dispatch_idx_group,
    output wire [  `BZ_TRK_GROUPS*`BZ_SET_BITS-1:0] dispatch_set_group,
    output wire [      `BZ_TRK_GROUPS*`BZ_PL_W-1:0] dispatch_payload_group,
    input  wire                                     free_valid,
    input  wire [                     `BZ_RB_W-1:0] free_idx,
    input  wire                                     free_credit,
    input  wire                                     credit_return_valid,
    input  wire [                  `BZ_AGENT_W-1:0] credit_return_agent,
    input  wire [                      COUNT_W-1:0] credit_return_count,
    output wire                                     credit_valid,
    input  wire                                     credit_ready,
    output wire [                    `BZ_RSP_W-1:0] credit_flit,
    output wire [                     `BZ_RB_N-1:0] rb_live,
    output wire                                     chain_append
);

  localparam SHARED_W = $clog2(`BZ_RB_SH_N);
  localparam IO_W = $clog2(`BZ_RB_IO_N);
  localparam [`BZ_RB_W-1:0] IO_BASE = `BZ_RB_IO_BASE;
  localparam [`BZ_RB_W-1:0] SHARED_BASE = `BZ_RB_SH_BASE;

  wire [                 `BZ_RB_N-1:0] live;
  // line addresses, chain outcome, queue level and pool state are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BZ_RB_N*`BZ_SLICE_ADDR_W-1:0] line_flat;
  wire                                 accept_chained;
  wire                                 accept_blocked;
  wire                                 queue_full;
  wire                                 pool_open;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [              `BZ_RB_SH_N-1:0] pool_idle;
  wire [              `BZ_RB_IO_N-1:0] io_idle;
  wire [                 SHARED_W-1:0] pool_slot;
  wire [                     IO_W-1:0] io_slot;
  wire                                 pool_open_next;
  wire [              `BZ_RB_IO_N-1:0] io_take_hot;
  // only the low bits of an offset in range are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 `BZ_RB_W-1:0] free_io_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                 free_io;
  wire [              `BZ_RB_IO_N-1:0] free_io_hot;
  wire [              `BZ_RB_IO_N-1:0] io_idle_next;
  wire                                 mesh_wait;
  wire                                 io_wait;
  wire                                 drain_wait;
  wire                                 none_wait;
  reg                                  mesh_turn;
  reg                                  io_turn;
  reg                                  drain_turn;
  reg                                  in_ready_reg;
  reg                                  io_ready_reg;
  reg                                  drain_ready_reg;
  reg                                  chain_append_reg;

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

  wire [                 `BZ_RB_W-1:0] req_idx;
  wire [                 `BZ_RB_W-1:0] io_idx;
  wire [                 `BZ_RB_W-1:0] drain_idx;
  wire                                 accept_valid;
  wire [                 `BZ_RB_W-1:0] accept_idx;
  wire [         `BZ_SLICE_ADDR_W-1:0] accept_slice_addr;
  wire [                 `BZ_PL_W-1:0] accept_payload;
  wire                                 accept_eligible;

  wire                                 successor_valid;
  wire [                 `BZ_RB_W-1:0] successor_idx;
  wire                                 release_valid;
  wire [                 `BZ_RB_W-1:0] release_idx;

  wire                                 rd_en;
  wire [                 `BZ_RB_W-1:0] rd_addr;
  wire [                 `BZ_PL_W-1:0] rd_data;
  wire [         `BZ_SLICE_ADDR_W-1:0] rd_line;

  wire                                 head_load;
  wire [                 `BZ_RB_W-1:0] head_idx_next;
  // the copies take the set bits only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         `BZ_SLICE_ADDR_W-1:0] head_slice_addr_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                 `BZ_PL_W-1:0] head_payload_next;

  function automatic [SHARED_W-1:0] first_pool;
    input [`BZ_RB_SH_N-1:0] vector;
    integer k;
    reg found;
    begin
      first_pool = {SHARED_W{1'b0}};
      found = 1'b0;
      for (k = 0; k < `BZ_RB_SH_N; k = k + 1) begin
        if (vector[k] && !found) begin
          first_pool = k[SHARED_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  function automatic [IO_W-1:0] first_io;
    input [`BZ_RB_IO_N-1:0] vector;
    integer k;
    reg found;
    begin
      first_io = {IO_W{1'b0}};
      found = 1'b0;
      for (k = 0; k < `BZ_RB_IO_N; k = k + 1) begin
        if (vector[k] && !found) begin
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

  // source turn, decided a cycle ahead so that the readies leave flip-flops
  // A source that is valid and not taken in this cycle waits, and the waiting sources take turns
  // round robin after the source that holds the turn in this cycle. The mesh has the turn in every
  // cycle in which no source waits. Every mesh request arrives with a credit and the dispatch queue
  // holds every entry, so the mesh needs no room check.
  assign req_take = in_valid && in_ready_reg;
  assign io_take = io_valid && io_ready_reg;
  assign drain_take = drain_valid && drain_ready_reg;

  assign io_take_hot = io_take ? ({{(`BZ_RB_IO_N - 1) {1'b0}}, 1'b1} << io_slot) : {`BZ_RB_IO_N{1'b0}};
  assign free_io_offset = free_idx - IO_BASE;
  assign free_io = free_valid && (free_idx >= IO_BASE) && (free_idx < SHARED_BASE);
  assign free_io_hot = free_io ? ({{(`BZ_RB_IO_N - 1) {1'b0}}, 1'b1} << free_io_offset[IO_W-1:0]) :
      {`BZ_RB_IO_N{1'b0}};
  assign io_idle_next = (io_idle & ~io_take_hot) | free_io_hot;

  assign mesh_wait = in_valid && !req_take;
  assign io_wait = io_valid && !io_take && (|io_idle_next);
  assign drain_wait = drain_valid && !drain_take && pool_open_next;
  assign none_wait = !mesh_wait && !io_wait && !drain_wait;

  // The holder goes to the back even when it had no request, so a mesh that holds the turn idle
  // cannot push a waiting source to a third cycle. No ready is high before the first turn, and the
  // order then starts at the mesh.
  always @* begin
    mesh_turn  = 1'b0;
    io_turn    = 1'b0;
    drain_turn = 1'b0;
    if (in_ready_reg) begin
      io_turn = io_wait;
      drain_turn = drain_wait && !io_wait;
      mesh_turn = mesh_wait && !io_wait && !drain_wait;
    end else if (io_ready_reg) begin
      drain_turn = drain_wait;
      mesh_turn = mesh_wait && !drain_wait;
      io_turn = io_wait && !drain_wait && !mesh_wait;
    end else begin
      mesh_turn = mesh_wait;
      io_turn = io_wait && !mesh_wait;
      drain_turn = drain_wait && !mesh_wait && !io_wait;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_ready_reg    <= 1'b0;
      io_ready_reg    <= 1'b0;
      drain_ready_reg <= 1'b0;
    end else begin
      in_ready_reg    <= init_done && (mesh_turn || none_wait);
      io_ready_reg    <= init_done && io_turn;
      drain_ready_reg <= init_done && drain_turn;
    end
  end

  assign in_ready    = in_ready_reg;
  assign io_ready    = io_ready_reg;
  assign drain_ready = drain_ready_reg;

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

  // accepted request
  // The one-hot ready registers select the index, line and payload, and the source valids, which
  // arrive late from the neighbouring units, enter only after the line compare as accept_valid.
  assign accept_valid = req_take || io_take || drain_take;
  assign req_idx = req_shared ? (SHARED_BASE + {{(`BZ_RB_W - SHARED_W) {1'b0}}, pool_slot}) :
      {{(`BZ_RB_W - `BZ_AGENT_W) {1'b0}}, req_agent};
  assign io_idx = IO_BASE + {{(`BZ_RB_W - IO_W) {1'b0}}, io_slot};
  assign drain_idx = SHARED_BASE + {{(`BZ_RB_W - SHARED_W) {1'b0}}, pool_slot};
  assign accept_idx = ({`BZ_RB_W{in_ready_reg}} & req_idx) | ({`BZ_RB_W{io_ready_reg}} & io_idx) |
      ({`BZ_RB_W{drain_ready_reg}} & drain_idx);
  assign accept_slice_addr = ({`BZ_SLICE_ADDR_W{in_ready_reg}} & req_la[`BZ_LA_W-1:`BZ_LA_W-`BZ_SLICE_ADDR_W]) |
      ({`BZ_SLICE_ADDR_W{io_ready_reg}} & io_slice_addr) | ({`BZ_SLICE_ADDR_W{drain_ready_reg}} & drain_slice_addr);
  assign accept_payload = ({`BZ_PL_W{in_ready_reg}} & req_payload) | ({`BZ_PL_W{io_ready_reg}} & io_payload) |
      ({`BZ_PL_W{drain_ready_reg}} & drain_payload);

  // line compare and wait chains
  bz_rb_chain u_chain (
      .clk              (clk),
      .rst_n            (rst_n),
      .accept_valid     (accept_valid),
      .accept_idx       (accept_idx),
      .accept_slice_addr(accept_slice_addr),
      .recall_valid     (recall_valid),
      .recall_slice_addr(recall_slice_addr),
      .recall_done_valid(recall_done_valid),
      .recall_done_idx  (recall_done_idx),
      .free_valid       (free_valid),
      .free_idx         (free_idx),
      .live             (live),
      .line_flat        (line_flat),
      .accept_eligible  (accept_eligible),
      .accept_chained   (accept_chained),
      .accept_blocked   (accept_blocked),
      .successor_valid  (successor_valid),
      .successor_idx    (successor_idx),
      .release_valid    (release_valid),
      .release_idx      (release_idx)
  );

  // payload store
  bz_ram_1r1w #(
      .WIDTH (`BZ_PL_W),
      .DEPTH (`BZ_RB_N),
      .ADDR_W(`BZ_RB_W)
  ) u_payload (
      .clk    (clk),
      .wr_en  (accept_valid),
      .wr_addr(accept_idx),
      .wr_data(accept_payload),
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
      .wr_en  (accept_valid),
      .wr_addr(accept_idx),
      .wr_data(accept_slice_addr),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_line)
  );

  assign rb_live = live;
  assign chain_append = chain_append_reg;

  // event: a request appended behind a live request of its line
  always @(posedge clk) begin
    if (!rst_n) begin
      chain_append_reg <= 1'b0;
    end else begin
      chain_append_reg <= accept_chained;
    end
  end

  // dispatch queue
  bz_rb_dispatch u_dispatch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .successor_valid     (successor_valid),
      .successor_idx       (successor_idx),
      .release_valid       (release_valid),
      .release_idx         (release_idx),
      .accept_valid        (accept_valid),
      .accept_eligible     (accept_eligible),
      .accept_idx          (accept_idx),
      .accept_slice_addr   (accept_slice_addr),
      .accept_payload      (accept_payload),
      .rd_en               (rd_en),
      .rd_addr             (rd_addr),
      .rd_data             (rd_data),
      .rd_line             (rd_line),
      .dispatch_valid      (dispatch_valid),
      .dispatch_ready      (dispatch_ready),
      .dispatch_idx        (dispatch_idx),
      .dispatch_slice_addr (dispatch_slice_addr),
      .dispatch_payload    (dispatch_payload),
      .head_load           (head_load),
      .head_idx_next       (head_idx_next),
      .head_slice_addr_next(head_slice_addr_next),
      .head_payload_next   (head_payload_next),
      .queue_full          (queue_full)
  );

  // copies of the head register, one per tracker group
  genvar g;
  generate
    for (g = 0; g < `BZ_TRK_GROUPS; g = g + 1) begin : g_head
      bz_rb_head_copy u_copy (
          .clk         (clk),
          .rst_n       (rst_n),
          .load        (head_load),
          .idx_next    (head_idx_next),
          .set_next    (head_slice_addr_next[`BZ_SET_BITS-1:0]),
          .payload_next(head_payload_next),
          .idx         (dispatch_idx_group[g*`BZ_RB_W+:`BZ_RB_W]),
          .set         (dispatch_set_group[g*`BZ_SET_BITS+:`BZ_SET_BITS]),
          .payload     (dispatch_payload_group[g*`BZ_PL_W+:`BZ_PL_W])
      );
    end
  endgenerate

  // request credits and shared grants
  bz_rb_credit #(
      .COUNT_W(COUNT_W)
  ) u_credit (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_take           (req_take),
      .req_agent          (req_agent),
      .req_shared         (req_shared),
      .req_more           (in_flit[`BZ_REQ_MORE]),
      .req_slot           (pool_slot),
      .drain_valid        (drain_valid),
      .drain_take         (drain_take),
      .drain_slot         (pool_slot),
      .free_valid         (free_valid),
      .free_idx           (free_idx),
      .free_credit        (free_credit),
      .credit_return_valid(credit_return_valid),
      .credit_return_agent(credit_return_agent),
      .credit_return_count(credit_return_count),
      .pool_open          (pool_open),
      .pool_open_next     (pool_open_next),
      .credit_valid       (credit_valid),
      .credit_ready       (credit_ready),
      .credit_flit        (credit_flit)
  );

endmodule
