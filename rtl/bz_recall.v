`include "bz_defs.vh"

module bz_recall (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [                  `BZ_SLICE_W-1:0] slice_id,
    input  wire                                     victim_valid,
    input  wire [              `BZ_RECALL_BITS-1:0] victim_idx,
    input  wire [             `BZ_SLICE_ADDR_W-1:0] victim_slice_addr,
    input  wire [                     `BZ_ST_W-1:0] victim_state,
    input  wire [                `BZ_SHARERS_W-1:0] victim_sharers,
    output wire                                     recall_fence_valid,
    output wire [              `BZ_RECALL_BITS-1:0] recall_fence_idx,
    input  wire [                 `BZ_RECALL_N-1:0] recall_fence_clear,
    output wire [                 `BZ_RECALL_N-1:0] recall_free,
    output wire [                 `BZ_RECALL_N-1:0] recall_valid,
    output wire [`BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr,
    output wire                                     recall_done_valid,
    output wire [              `BZ_RECALL_BITS-1:0] recall_done_idx,
    output wire                                     recall_job_valid,
    input  wire                                     recall_job_ready,
    output wire [                    `BZ_HID_W-1:0] recall_job_hid,
    output wire [                     `BZ_LA_W-1:0] recall_job_la,
    output wire [                  `BZ_SNPOP_W-1:0] recall_job_op,
    output wire                                     recall_job_coarse,
    output wire [                  `BZ_AGENT_W-1:0] recall_job_ptr0,
    output wire                                     recall_job_ptr0_valid,
    output wire [                  `BZ_AGENT_W-1:0] recall_job_ptr1,
    output wire                                     recall_job_ptr1_valid,
    output wire [                   `BZ_GROUPS-1:0] recall_job_vector,
    output wire [                  `BZ_AGENT_W-1:0] recall_job_exclude,
    output wire                                     recall_job_exclude_valid,
    input  wire                                     recall_rsp_valid,
    // only data_home of a snoop response matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              `BZ_RECALL_BITS-1:0] recall_rsp_idx,
    input  wire [                    `BZ_RSP_W-1:0] recall_rsp_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                 `BZ_RECALL_N-1:0] recall_expect,
    output wire                                     recall_db_line_valid,
    input  wire                                     recall_db_line_ready,
    output wire [                    `BZ_HID_W-1:0] recall_db_line_hid,
    input  wire [                     `BZ_DB_W-1:0] recall_db_line_line,
    input  wire                                     dat_evt_valid,
    input  wire [                    `BZ_HID_W-1:0] dat_evt_hid,
    // a recall entry only counts the data events of its own HID
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                  `BZ_DATOP_W-1:0] dat_evt_op,
    input  wire [                  `BZ_AGENT_W-1:0] dat_evt_node,
    input  wire                                     dat_evt_last,
    input  wire [                 `BZ_DATA_W/2-1:0] dat_evt_data0,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                     recall_release_valid,
    output wire [                     `BZ_DB_W-1:0] recall_release_line,
    output wire                                     recall_write_valid,
    input  wire                                     recall_write_ready,
    output wire [                    `BZ_HID_W-1:0] recall_write_hid,
    output wire [             `BZ_SLICE_ADDR_W-1:0] recall_write_slice_addr,
    output wire [                     `BZ_DB_W-1:0] recall_write_line,
    output wire                                     recall_write_release,
    input  wire                                     wr_accept_valid,
    input  wire [                    `BZ_HID_W-1:0] wr_accept_hid,
    // the entry finishes once its write is accepted, so the write response is not awaited
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                     wr_done_valid,
    input  wire [                    `BZ_HID_W-1:0] wr_done_hid,
    input  wire                                     wr_done_err
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam ENTRIES = `BZ_RECALL_N;
  localparam INDEX_W = `BZ_RECALL_BITS;
  localparam SLICE_ADDR_W = `BZ_SLICE_ADDR_W;
  localparam ACKS_W = `BZ_SNPCNT_W;
  localparam LINE_W = `BZ_DB_W;
  localparam STATE_W = 4;
  localparam BEATS_W = 2;
  localparam [BEATS_W-1:0] LINE_BEATS = 2'd2;
  localparam GROUP_BITS = $clog2(`BZ_GROUPS + 1);

  // entry states
  localparam [STATE_W-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_W-1:0] STATE_LINE = 4'd1;
  localparam [STATE_W-1:0] STATE_LINE_REQ = 4'd2;
  localparam [STATE_W-1:0] STATE_JOB = 4'd3;
  localparam [STATE_W-1:0] STATE_ACK = 4'd4;
  localparam [STATE_W-1:0] STATE_WRITE = 4'd5;
  localparam [STATE_W-1:0] STATE_ACCEPT = 4'd6;
  localparam [STATE_W-1:0] STATE_RELEASE = 4'd7;
  localparam [STATE_W-1:0] STATE_DONE = 4'd8;
  localparam [STATE_W-1:0] STATE_FENCE = 4'd9;

  reg  [      ENTRIES*STATE_W-1:0] state_reg;
  reg  [      ENTRIES*STATE_W-1:0] state_next;
  reg  [ ENTRIES*SLICE_ADDR_W-1:0] slice_addr_reg;
  reg  [     ENTRIES*`BZ_ST_W-1:0] victim_state_reg;
  reg  [ENTRIES*`BZ_SHARERS_W-1:0] sharers_reg;
  reg  [       ENTRIES*ACKS_W-1:0] acks_reg;
  reg  [       ENTRIES*LINE_W-1:0] line_reg;
  reg  [              ENTRIES-1:0] has_line_reg;
  reg  [              ENTRIES-1:0] data_expect_reg;
  reg  [      ENTRIES*BEATS_W-1:0] beats_reg;

  reg  [              INDEX_W-1:0] recall_db_line_pointer_reg;
  reg  [              INDEX_W-1:0] job_pointer_reg;
  reg  [              INDEX_W-1:0] wr_pointer_reg;
  reg  [              INDEX_W-1:0] release_pointer_reg;
  reg  [              INDEX_W-1:0] done_pointer_reg;

  reg                              recall_db_line_valid_reg;
  reg  [              INDEX_W-1:0] recall_db_line_idx_reg;
  reg                              recall_job_valid_reg;
  reg  [              INDEX_W-1:0] recall_job_idx_reg;
  reg  [             `BZ_LA_W-1:0] recall_job_la_reg;
  reg                              recall_job_coarse_reg;
  reg                              recall_job_ptr0_valid_reg;
  reg                              recall_job_ptr1_valid_reg;
  reg  [         SLICE_ADDR_W-1:0] recall_write_slice_addr_reg;
  reg  [               LINE_W-1:0] recall_write_line_reg;
  // the top sharer bit is not used by any form
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [        `BZ_SHARERS_W-1:0] recall_job_sharers_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                              recall_write_valid_reg;
  reg  [              INDEX_W-1:0] recall_write_idx_reg;
  reg                              recall_release_valid_reg;
  reg  [               LINE_W-1:0] recall_release_line_reg;
  reg                              done_valid_reg;
  reg  [              INDEX_W-1:0] done_idx_reg;
  reg                              fence_valid_reg;
  reg  [              INDEX_W-1:0] fence_idx_reg;

  wire [              ENTRIES-1:0] want_line;
  wire [              ENTRIES-1:0] want_job;
  wire [              ENTRIES-1:0] want_write;
  wire [              ENTRIES-1:0] want_release;
  wire [              ENTRIES-1:0] want_done;
  wire [              ENTRIES-1:0] victim_hot;
  wire [              ENTRIES-1:0] rsp_hot;
  wire [              ENTRIES-1:0] dat_hot;
  wire [              ENTRIES-1:0] accept_hot;
  wire [              ENTRIES-1:0] data_in;

  wire                             recall_db_line_load;
  wire                             job_load;
  wire                             wr_load;
  wire                             release_load;
  wire                             done_load;
  wire                             recall_db_line_take;
  wire [              INDEX_W-1:0] recall_db_line_pick;
  wire [              INDEX_W-1:0] job_pick;
  wire [              INDEX_W-1:0] wr_pick;
  wire [              INDEX_W-1:0] release_pick;
  wire [              INDEX_W-1:0] done_pick;
  wire [         SLICE_ADDR_W-1:0] job_slice_addr;
  wire [          `BZ_SLICE_W-1:0] job_low;

  wire [           GROUP_BITS-1:0] victim_groups;
  wire                             victim_second;
  wire [               ACKS_W-1:0] victim_snoops;

  function automatic [INDEX_W-1:0] round_robin_pick;
    input [ENTRIES-1:0] req;
    input [INDEX_W-1:0] pointer;
    integer k;
    reg found;
    reg [INDEX_W-1:0] candidate;
    begin
      round_robin_pick = {INDEX_W{1'b0}};
      found = 1'b0;
      for (k = 0; k < ENTRIES; k = k + 1) begin
        candidate = pointer + k[INDEX_W-1:0];
        if (!found && req[candidate]) begin
          round_robin_pick = candidate;
          found = 1'b1;
        end
      end
    end
  endfunction

  function automatic [`BZ_HID_W-1:0] entry_hid;
    input [INDEX_W-1:0] idx;
    begin
      entry_hid = {1'b1, {(`BZ_HID_W - 1 - INDEX_W) {1'b0}}, idx};
    end
  endfunction

  function automatic [`BZ_SLICE_W-1:0] fold_line;
    input [SLICE_ADDR_W-1:0] slice_addr;
    input [`BZ_SLICE_W-1:0] slice;
    integer k;
    begin
      fold_line = slice;
      for (k = 0; k < SLICE_ADDR_W / `BZ_SLICE_W; k = k + 1) begin
        fold_line = fold_line ^ slice_addr[k*`BZ_SLICE_W+:`BZ_SLICE_W];
      end
    end
  endfunction

  function automatic [GROUP_BITS-1:0] count_groups;
    input [`BZ_GROUPS-1:0] vector;
    integer k;
    begin
      count_groups = {GROUP_BITS{1'b0}};
      for (k = 0; k < `BZ_GROUPS; k = k + 1) begin
        count_groups = count_groups + {{(GROUP_BITS - 1) {1'b0}}, vector[k]};
      end
    end
  endfunction

  // snoops owed by a new victim, one per agent that the snoop generator targets
  // A miscorrected entry can name one agent in both pointers, and the generator sends that agent a
  // single snoop, so the second pointer counts only when it differs from the first.
  assign victim_groups = count_groups(victim_sharers[`BZ_SHARERS_VEC]);
  assign victim_second = victim_sharers[`BZ_SHARERS_PTR1_V] &&
      (victim_sharers[`BZ_SHARERS_PTR1] != victim_sharers[`BZ_SHARERS_PTR0]);
  assign victim_snoops = (victim_state == `BZ_ST_UNIQUE) ? {{(ACKS_W - 1) {1'b0}}, 1'b1} :
      (victim_state == `BZ_ST_PTR) ? ({{(ACKS_W - 1) {1'b0}}, 1'b1} + {{(ACKS_W - 1) {1'b0}}, victim_second}) :
      (victim_state == `BZ_ST_COARSE) ? ({{(ACKS_W - GROUP_BITS) {1'b0}}, victim_groups} << 2) : {ACKS_W{1'b0}};

  // per-entry requests and events
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      localparam [INDEX_W-1:0] IDX = e;
      wire [  STATE_W-1:0] state = state_reg[e*STATE_W+:STATE_W];
      wire [`BZ_HID_W-1:0] hid = entry_hid(IDX);
      assign want_line[e]    = (state == STATE_LINE);
      assign want_job[e]     = (state == STATE_JOB);
      assign want_write[e]   = (state == STATE_WRITE);
      assign want_release[e] = (state == STATE_RELEASE);
      assign want_done[e]    = (state == STATE_DONE);
      assign victim_hot[e]   = victim_valid && (victim_idx == IDX);
      assign rsp_hot[e]      = recall_rsp_valid && (recall_rsp_idx == IDX);
      assign dat_hot[e]      = dat_evt_valid && (dat_evt_hid == hid);
      assign accept_hot[e]   = wr_accept_valid && (wr_accept_hid == hid);
      assign data_in[e]      = (beats_reg[e*BEATS_W+:BEATS_W] == LINE_BEATS);
    end
  endgenerate

  // one grant per cycle for each shared port, round robin
  assign recall_db_line_pick = round_robin_pick(want_line, recall_db_line_pointer_reg);
  assign job_pick = round_robin_pick(want_job, job_pointer_reg);
  assign wr_pick = round_robin_pick(want_write, wr_pointer_reg);
  assign release_pick = round_robin_pick(want_release, release_pointer_reg);
  assign done_pick = round_robin_pick(want_done, done_pointer_reg);

  assign recall_db_line_take = recall_db_line_valid_reg && recall_db_line_ready;
  assign recall_db_line_load = (!recall_db_line_valid_reg || recall_db_line_ready) && (|want_line);
  assign job_load = (!recall_job_valid_reg || recall_job_ready) && (|want_job);
  assign wr_load = (!recall_write_valid_reg || recall_write_ready) && (|want_write);
  assign release_load = |want_release;
  assign done_load = |want_done;

  // snoop job line address, LA[3:0] rebuilt from the slice number
  assign job_slice_addr = slice_addr_reg[job_pick*SLICE_ADDR_W+:SLICE_ADDR_W];
  assign job_low = fold_line(job_slice_addr, slice_id);
  wire [`BZ_ST_W-1:0] job_state = victim_state_reg[job_pick*`BZ_ST_W+:`BZ_ST_W];
  wire [`BZ_SHARERS_W-1:0] job_sharers = sharers_reg[job_pick*`BZ_SHARERS_W+:`BZ_SHARERS_W];

  // entry state machines
  integer k;
  always @* begin
    state_next = state_reg;
    begin
      for (k = 0; k < ENTRIES; k = k + 1) begin
        case (state_reg[k*STATE_W+:STATE_W])
          STATE_IDLE: begin
            if (victim_hot[k]) begin
              if (victim_snoops == {ACKS_W{1'b0}}) state_next[k*STATE_W+:STATE_W] = STATE_DONE;
              else state_next[k*STATE_W+:STATE_W] = STATE_FENCE;
            end
          end
          // only a unique owner can hold dirty data, so only its victim reserves a data-buffer line
          STATE_FENCE: begin
            if (recall_fence_clear[k]) begin
              if (victim_state_reg[k*`BZ_ST_W+:`BZ_ST_W] == `BZ_ST_UNIQUE)
                state_next[k*STATE_W+:STATE_W] = STATE_LINE;
              else state_next[k*STATE_W+:STATE_W] = STATE_JOB;
            end
          end
          STATE_LINE: begin
            if (recall_db_line_load && recall_db_line_pick == k[INDEX_W-1:0])
              state_next[k*STATE_W+:STATE_W] = STATE_LINE_REQ;
          end
          STATE_LINE_REQ: begin
            if (recall_db_line_take && recall_db_line_idx_reg == k[INDEX_W-1:0])
              state_next[k*STATE_W+:STATE_W] = STATE_JOB;
          end
          STATE_JOB: begin
            if (job_load && job_pick == k[INDEX_W-1:0]) state_next[k*STATE_W+:STATE_W] = STATE_ACK;
          end
          STATE_ACK: begin
            if (acks_reg[k*ACKS_W+:ACKS_W] == {ACKS_W{1'b0}} && (!data_expect_reg[k] || data_in[k])) begin
              if (data_in[k]) state_next[k*STATE_W+:STATE_W] = STATE_WRITE;
              else if (has_line_reg[k]) state_next[k*STATE_W+:STATE_W] = STATE_RELEASE;
              else state_next[k*STATE_W+:STATE_W] = STATE_DONE;
            end
          end
          STATE_WRITE: begin
            if (wr_load && wr_pick == k[INDEX_W-1:0]) state_next[k*STATE_W+:STATE_W] = STATE_ACCEPT;
          end
          STATE_ACCEPT: begin
            if (accept_hot[k]) state_next[k*STATE_W+:STATE_W] = STATE_DONE;
          end
          STATE_RELEASE: begin
            if (release_pick == k[INDEX_W-1:0]) state_next[k*STATE_W+:STATE_W] = STATE_DONE;
          end
          STATE_DONE: begin
            if (done_pick == k[INDEX_W-1:0]) state_next[k*STATE_W+:STATE_W] = STATE_IDLE;
          end
          default: state_next[k*STATE_W+:STATE_W] = STATE_IDLE;
        endcase
      end
    end
  end

  // flags for other units are registered from the next state
  reg [ENTRIES-1:0] recall_free_reg;
  reg [ENTRIES-1:0] recall_valid_reg;
  reg [ENTRIES-1:0] recall_expect_reg;
  reg [ENTRIES*ACKS_W-1:0] acks_next;
  integer n;
  integer q;

  always @* begin
    for (n = 0; n < ENTRIES; n = n + 1) begin
      if (victim_hot[n] && state_reg[n*STATE_W+:STATE_W] == STATE_IDLE) begin
        acks_next[n*ACKS_W+:ACKS_W] = victim_snoops;
      end else if (rsp_hot[n]) begin
        acks_next[n*ACKS_W+:ACKS_W] = acks_reg[n*ACKS_W+:ACKS_W] - {{(ACKS_W - 1) {1'b0}}, 1'b1};
      end else begin
        acks_next[n*ACKS_W+:ACKS_W] = acks_reg[n*ACKS_W+:ACKS_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= {(ENTRIES * STATE_W) {1'b0}};
      recall_free_reg   <= {ENTRIES{1'b1}};
      recall_valid_reg  <= {ENTRIES{1'b0}};
      recall_expect_reg <= {ENTRIES{1'b0}};
    end else begin
      state_reg <= state_next;
      for (q = 0; q < ENTRIES; q = q + 1) begin
        recall_free_reg[q] <= (state_next[q*STATE_W+:STATE_W] == STATE_IDLE);
        recall_valid_reg[q] <= (state_next[q*STATE_W+:STATE_W] != STATE_IDLE);
        recall_expect_reg[q] <= (state_next[q*STATE_W+:STATE_W] == STATE_ACK) &&
            (acks_next[q*ACKS_W+:ACKS_W] != {ACKS_W{1'b0}});
      end
    end
  end

  // victim capture, ack count and data beats
  integer m;
  always @(posedge clk) begin
    for (m = 0; m < ENTRIES; m = m + 1) begin
      if (victim_hot[m] && state_reg[m*STATE_W+:STATE_W] == STATE_IDLE) begin
        slice_addr_reg[m*SLICE_ADDR_W+:SLICE_ADDR_W] <= victim_slice_addr;
        victim_state_reg[m*`BZ_ST_W+:`BZ_ST_W]       <= victim_state;
        sharers_reg[m*`BZ_SHARERS_W+:`BZ_SHARERS_W]  <= victim_sharers;
        acks_reg[m*ACKS_W+:ACKS_W]                   <= victim_snoops;
        has_line_reg[m]                              <= 1'b0;
        data_expect_reg[m]                           <= 1'b0;
        beats_reg[m*BEATS_W+:BEATS_W]                <= {BEATS_W{1'b0}};
      end else begin
        if (rsp_hot[m]) begin
          acks_reg[m*ACKS_W+:ACKS_W] <= acks_reg[m*ACKS_W+:ACKS_W] - {{(ACKS_W - 1) {1'b0}}, 1'b1};
          if (recall_rsp_flit[`BZ_RSP_DATA_HOME]) data_expect_reg[m] <= 1'b1;
        end
        // the two beats of a line arrive in either order, so the write waits for both
        if (dat_hot[m] && !data_in[m])
          beats_reg[m*BEATS_W+:BEATS_W] <= beats_reg[m*BEATS_W+:BEATS_W] + 1'b1;
        if (recall_db_line_take && recall_db_line_idx_reg == m[INDEX_W-1:0]) begin
          has_line_reg[m]    <= 1'b1;
          line_reg[m*LINE_W+:LINE_W] <= recall_db_line_line;
        end
      end
    end
  end

  // port registers
  always @(posedge clk) begin
    if (!rst_n) begin
      recall_db_line_valid_reg   <= 1'b0;
      recall_job_valid_reg       <= 1'b0;
      recall_write_valid_reg     <= 1'b0;
      recall_release_valid_reg   <= 1'b0;
      done_valid_reg             <= 1'b0;
      fence_valid_reg            <= 1'b0;
      recall_db_line_pointer_reg <= {INDEX_W{1'b0}};
      job_pointer_reg            <= {INDEX_W{1'b0}};
      wr_pointer_reg             <= {INDEX_W{1'b0}};
      release_pointer_reg        <= {INDEX_W{1'b0}};
      done_pointer_reg           <= {INDEX_W{1'b0}};
    end else begin
      if (recall_db_line_load) begin
        recall_db_line_valid_reg   <= 1'b1;
        recall_db_line_pointer_reg <= recall_db_line_pick + 1'b1;
      end else if (recall_db_line_ready) begin
        recall_db_line_valid_reg <= 1'b0;
      end
      if (job_load) begin
        recall_job_valid_reg <= 1'b1;
        job_pointer_reg <= job_pick + 1'b1;
      end else if (recall_job_ready) begin
        recall_job_valid_reg <= 1'b0;
      end
      if (wr_load) begin
        recall_write_valid_reg <= 1'b1;
        wr_pointer_reg    <= wr_pick + 1'b1;
      end else if (recall_write_ready) begin
        recall_write_valid_reg <= 1'b0;
      end
      recall_release_valid_reg <= release_load;
      if (release_load) release_pointer_reg <= release_pick + 1'b1;
      done_valid_reg <= done_load;
      if (done_load) done_pointer_reg <= done_pick + 1'b1;
      fence_valid_reg <= victim_valid && (state_reg[victim_idx*STATE_W+:STATE_W] == STATE_IDLE) &&
          (victim_snoops != {ACKS_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (recall_db_line_load) recall_db_line_idx_reg <= recall_db_line_pick;
    if (job_load) begin
      recall_job_idx_reg   <= job_pick;
      recall_job_la_reg    <= {job_slice_addr, job_low};
      recall_job_coarse_reg <= (job_state == `BZ_ST_COARSE);
      recall_job_ptr0_valid_reg <= (job_state == `BZ_ST_UNIQUE) || (job_state == `BZ_ST_PTR);
      recall_job_ptr1_valid_reg <= (job_state == `BZ_ST_PTR) && job_sharers[`BZ_SHARERS_PTR1_V];
      recall_job_sharers_reg    <= job_sharers;
    end
    if (wr_load) begin
      recall_write_idx_reg <= wr_pick;
      recall_write_slice_addr_reg <= slice_addr_reg[wr_pick*SLICE_ADDR_W+:SLICE_ADDR_W];
      recall_write_line_reg <= line_reg[wr_pick*LINE_W+:LINE_W];
    end
    if (release_load) recall_release_line_reg <= line_reg[release_pick*LINE_W+:LINE_W];
    if (done_load) done_idx_reg <= done_pick;
    fence_idx_reg <= victim_idx;
  end

  // outputs
  assign recall_free              = recall_free_reg;
  assign recall_valid             = recall_valid_reg;
  assign recall_expect            = recall_expect_reg;
  assign recall_slice_addr        = slice_addr_reg;
  assign recall_done_valid        = done_valid_reg;
  assign recall_done_idx          = done_idx_reg;
  assign recall_fence_valid       = fence_valid_reg;
  assign recall_fence_idx         = fence_idx_reg;

  assign recall_db_line_valid     = recall_db_line_valid_reg;
  assign recall_db_line_hid       = entry_hid(recall_db_line_idx_reg);

  assign recall_job_valid         = recall_job_valid_reg;
  assign recall_job_hid           = entry_hid(recall_job_idx_reg);
  assign recall_job_la            = recall_job_la_reg;
  assign recall_job_op            = `BZ_SNP_RECALL;
  assign recall_job_coarse        = recall_job_coarse_reg;
  assign recall_job_ptr0          = recall_job_sharers_reg[`BZ_SHARERS_PTR0];
  assign recall_job_ptr0_valid    = recall_job_ptr0_valid_reg;
  assign recall_job_ptr1          = recall_job_sharers_reg[`BZ_SHARERS_PTR1];
  assign recall_job_ptr1_valid    = recall_job_ptr1_valid_reg;
  assign recall_job_vector        = recall_job_sharers_reg[`BZ_SHARERS_VEC];
  assign recall_job_exclude       = {`BZ_AGENT_W{1'b0}};
  assign recall_job_exclude_valid = 1'b0;

  assign recall_write_valid       = recall_write_valid_reg;
  assign recall_write_hid         = entry_hid(recall_write_idx_reg);
  assign recall_write_slice_addr  = recall_write_slice_addr_reg;
  assign recall_write_line        = recall_write_line_reg;
  assign recall_write_release     = 1'b1;

  assign recall_release_valid     = recall_release_valid_reg;
  assign recall_release_line      = recall_release_line_reg;

endmodule
