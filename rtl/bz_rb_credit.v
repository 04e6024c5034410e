`include "bz_defs.vh"

module bz_rb_credit #(
    parameter AGENTS  = `BZ_AGENTS,
    parameter AGENT_W = `BZ_AGENT_W,
    parameter IDX_W   = `BZ_RB_W,
    parameter SHARED_BASE = `BZ_RB_SH_BASE,
    parameter SHARED_N    = `BZ_RB_SH_N,
    parameter SHARED_W    = $clog2(`BZ_RB_SH_N),
    parameter MAX_HELD = `BZ_SH_MAX_PER_AGENT,
    parameter COUNT_W = 3
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 req_take,
    input  wire [  AGENT_W-1:0] req_agent,
    input  wire                 req_shared,
    input  wire                 req_more,
    input  wire [ SHARED_W-1:0] req_slot,
    input  wire                 drain_valid,
    input  wire                 drain_take,
    input  wire [ SHARED_W-1:0] drain_slot,
    input  wire                 free_valid,
    input  wire [    IDX_W-1:0] free_idx,
    input  wire                 free_credit,
    input  wire                 credit_return_valid,
    input  wire [  AGENT_W-1:0] credit_return_agent,
    input  wire [  COUNT_W-1:0] credit_return_count,
    output wire                 pool_open,
    output wire                 pool_open_next,
    output wire                 credit_valid,
    input  wire                 credit_ready,
    output wire [`BZ_RSP_W-1:0] credit_flit
);

  localparam HELD_W = 3;
  localparam POOL_W = $clog2(SHARED_N + 1);
  localparam [POOL_W-1:0] POOL_FULL = SHARED_N;
  localparam [HELD_W-1:0] HELD_LIMIT = MAX_HELD;
  localparam [IDX_W-1:0] SHARED_FIRST = SHARED_BASE;
  localparam [IDX_W:0] SHARED_END = SHARED_BASE + SHARED_N;

  reg  [          AGENTS-1:0] more_reg;
  reg  [          AGENTS-1:0] rcred_reg;
  reg  [   AGENTS*HELD_W-1:0] held_reg;
  reg  [   AGENTS*HELD_W-1:0] held_next;
  reg  [          POOL_W-1:0] pool_reg;
  wire [          POOL_W-1:0] pool_next;
  wire [          POOL_W-1:0] pool_base;
  wire [          POOL_W-1:0] pool_less;
  reg  [SHARED_N*AGENT_W-1:0] owner_reg;
  reg  [        SHARED_N-1:0] owner_drain_reg;
  reg  [         AGENT_W-1:0] round_robin_pointer_reg;
  reg                         out_valid_reg;
  reg  [       `BZ_RSP_W-1:0] out_flit_reg;

  wire [          AGENTS-1:0] eligible;
  wire [          AGENTS-1:0] want;
  wire [          AGENTS-1:0] high_mask;
  wire [          AGENTS-1:0] want_high;
  wire [          AGENTS-1:0] pick_high;
  wire [          AGENTS-1:0] pick_low;
  wire [          AGENTS-1:0] pick;
  reg  [         AGENT_W-1:0] winner;
  wire                        grant_ok;
  wire                        load;
  wire                        win_grant;
  wire                        win_rcred;
  wire                        pool_free;
  wire [        SHARED_W-1:0] free_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the low bits of an in-range offset are used
  wire [           IDX_W-1:0] free_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        free_by_agent;
  wire [         AGENT_W-1:0] free_owner;
  wire                        free_reserved;
  wire [          AGENTS-1:0] grant_hot;
  wire [          AGENTS-1:0] done_hot;
  wire [          AGENTS-1:0] return_hot;
  wire [          AGENTS-1:0] rcred_set;
  wire [          AGENTS-1:0] rcred_clear;
  wire [          AGENTS-1:0] more_hot;
  wire [        SHARED_N-1:0] slot_req_hot;
  wire [        SHARED_N-1:0] slot_drain_hot;
  reg  [       `BZ_RSP_W-1:0] flit_next;

  // bit k is set when any bit below k is set, in log2(AGENTS) OR stages
  function automatic [AGENTS-1:0] below_any;
    input [AGENTS-1:0] vector;
    integer step;
    begin
      below_any = vector << 1;
      for (step = 1; step < AGENTS; step = step * 2) below_any = below_any | (below_any << step);
    end
  endfunction

  // agents that may take a shared grant
  genvar a;
  generate
    for (a = 0; a < AGENTS; a = a + 1) begin : g_elig
      assign eligible[a] = more_reg[a] && (held_reg[a*HELD_W+:HELD_W] < HELD_LIMIT);
    end
  endgenerate

  // a waiting drain request keeps the last pool entry from being granted, whether or not it is
  // taken in this cycle, so the grant does not wait for the source select
  assign grant_ok  = (pool_reg > {{(POOL_W - 1) {1'b0}}, drain_valid});
  assign pool_open = (pool_reg != {POOL_W{1'b0}});

  // reserved returns and grants merged per agent, one-hot pick from the grant pointer
  generate
    for (a = 0; a < AGENTS; a = a + 1) begin : g_mask
      assign high_mask[a] = (a >= round_robin_pointer_reg);
    end
  endgenerate

  assign want      = rcred_reg | (grant_ok ? eligible : {AGENTS{1'b0}});
  assign want_high = want & high_mask;
  assign pick_high = want_high & ~below_any(want_high);
  assign pick_low  = want & ~below_any(want);
  assign pick      = (|want_high) ? pick_high : pick_low;
  assign load      = (!out_valid_reg || credit_ready) && (|want);
  assign win_grant = grant_ok && (|(pick & eligible));
  assign win_rcred = |(pick & rcred_reg);

  integer w;
  always @* begin
    winner = {AGENT_W{1'b0}};
    for (w = 0; w < AGENTS; w = w + 1) begin
      if (pick[w]) winner = winner | w[AGENT_W-1:0];
    end
  end

  always @* begin
    flit_next = {`BZ_RSP_W{1'b0}};
    flit_next[`BZ_RSP_OP] = `BZ_RSP_CREDIT;
    flit_next[`BZ_RSP_NODE] = winner;
    flit_next[`BZ_RSP_RCRED] = win_rcred;
    flit_next[`BZ_RSP_GRANT] = win_grant;
  end

  // completion of a pool entry
  assign pool_free = free_valid && ({1'b0, free_idx} < SHARED_END) && (free_idx >= SHARED_FIRST);
  assign free_offset = free_idx - SHARED_FIRST;
  assign free_slot = free_offset[SHARED_W-1:0];
  assign free_owner = owner_reg[free_slot*AGENT_W+:AGENT_W];
  assign free_by_agent = pool_free && !owner_drain_reg[free_slot];
  assign free_reserved = free_valid && free_credit && ({1'b0, free_idx} < AGENTS);

  assign grant_hot = (load && grant_ok) ? (pick & eligible) : {AGENTS{1'b0}};
  assign done_hot = free_by_agent ? ({{(AGENTS - 1) {1'b0}}, 1'b1} << free_owner) : {AGENTS{1'b0}};
  assign return_hot = credit_return_valid ? ({{(AGENTS - 1) {1'b0}}, 1'b1} << credit_return_agent) :
      {AGENTS{1'b0}};
  assign more_hot = req_take ? ({{(AGENTS - 1) {1'b0}}, 1'b1} << req_agent) : {AGENTS{1'b0}};
  assign rcred_set = free_reserved ? ({{(AGENTS - 1) {1'b0}}, 1'b1} << free_idx[AGENT_W-1:0]) :
      {AGENTS{1'b0}};
  assign rcred_clear = load ? (pick & rcred_reg) : {AGENTS{1'b0}};
  assign slot_req_hot = (req_take && req_shared) ? ({{(SHARED_N - 1) {1'b0}}, 1'b1} << req_slot) :
      {SHARED_N{1'b0}};
  assign slot_drain_hot = drain_take ? ({{(SHARED_N - 1) {1'b0}}, 1'b1} << drain_slot) : {SHARED_N{1'b0}};

  // pool and held counts are summed without the grant, which is decided late in the cycle
  assign pool_base = pool_reg - {{(POOL_W - 1) {1'b0}}, drain_take} +
      {{(POOL_W - 1) {1'b0}}, pool_free} +
      (credit_return_valid ? {{(POOL_W - COUNT_W) {1'b0}}, credit_return_count} : {POOL_W{1'b0}});
  assign pool_less = pool_base - 1'b1;
  assign pool_next = (load && win_grant) ? pool_less : pool_base;

  // Room in the next cycle is taken before the grant, which is exact for a drain request that waits
  // because such a request keeps the last pool entry from being granted.
  assign pool_open_next = (pool_base != {POOL_W{1'b0}});

  // shared credits held per agent, granted and unused or in use
  // a request that uses a granted credit leaves the count unchanged
  integer k;
  always @* begin
    held_next = held_reg;
    for (k = 0; k < AGENTS; k = k + 1) begin
      held_next[k*HELD_W+:HELD_W] = held_reg[k*HELD_W+:HELD_W] - {{(HELD_W - 1) {1'b0}}, done_hot[k]} -
          (return_hot[k] ? credit_return_count : {HELD_W{1'b0}});
      if (grant_hot[k]) held_next[k*HELD_W+:HELD_W] = held_next[k*HELD_W+:HELD_W] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      more_reg                <= {AGENTS{1'b0}};
      rcred_reg               <= {AGENTS{1'b0}};
      held_reg                <= {(AGENTS * HELD_W) {1'b0}};
      pool_reg                <= POOL_FULL;
      round_robin_pointer_reg <= {AGENT_W{1'b0}};
      out_valid_reg           <= 1'b0;
    end else begin
      // a returning agent has nothing waiting and gets no grant until a request sets more again,
      // and a request in the same cycle wins because it may have been sent after the return
      more_reg  <= (more_reg & ~more_hot & ~return_hot) | (req_more ? more_hot : {AGENTS{1'b0}});
      rcred_reg <= (rcred_reg & ~rcred_clear) | rcred_set;
      held_reg  <= held_next;
      pool_reg  <= pool_next;
      if (load) begin
        out_valid_reg <= 1'b1;
      end else if (credit_ready) begin
        out_valid_reg <= 1'b0;
      end
      // Only a grant moves the pointer. Reserved returns go on while the pool is full, and moving
      // on them would restart the grant rotation at an agent that was just granted.
      if (load && win_grant) begin
        round_robin_pointer_reg <= winner + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load) out_flit_reg <= flit_next;
  end

  // owner of each pool entry
  integer s;
  always @(posedge clk) begin
    for (s = 0; s < SHARED_N; s = s + 1) begin
      if (slot_req_hot[s]) begin
        owner_reg[s*AGENT_W+:AGENT_W] <= req_agent;
        owner_drain_reg[s] <= 1'b0;
      end else if (slot_drain_hot[s]) begin
        owner_drain_reg[s] <= 1'b1;
      end
    end
  end

  assign credit_valid = out_valid_reg;
  assign credit_flit  = out_flit_reg;

endmodule
