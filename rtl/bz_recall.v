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
    output wire                                     recall_job_ptr0_v,
    output wire [                  `BZ_AGENT_W-1:0] recall_job_ptr1,
    output wire                                     recall_job_ptr1_v,
    output wire [                   `BZ_GROUPS-1:0] recall_job_vec,
    output wire [                  `BZ_AGENT_W-1:0] recall_job_excl,
    output wire                                     recall_job_excl_v,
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
    input  wire                                     wr_acc_valid,
    input  wire [                    `BZ_HID_W-1:0] wr_acc_hid,
    // the entry finishes once its write is accepted, so the write response is not awaited
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                     wr_done_valid,
    input  wire [                    `BZ_HID_W-1:0] wr_done_hid,
    input  wire                                     wr_done_err
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam RN = `BZ_RECALL_N;
  localparam RW = `BZ_RECALL_BITS;
  localparam SW = `BZ_SLICE_ADDR_W;
  localparam CW = `BZ_SNPCNT_W;
  localparam DW = `BZ_DB_W;
  localparam STW = 4;
  localparam BUFFER_WRITE = 2;
  localparam [BUFFER_WRITE-1:0] LINE_BEATS = 2'd2;
  localparam GROUP_BITS = $clog2(`BZ_GROUPS + 1);

  // entry states
  localparam [STW-1:0] S_IDLE = 4'd0;
  localparam [STW-1:0] S_LINE = 4'd1;
  localparam [STW-1:0] S_LINE_REQ = 4'd2;
  localparam [STW-1:0] S_JOB = 4'd3;
  localparam [STW-1:0] S_ACK = 4'd4;
  localparam [STW-1:0] S_WRITE = 4'd5;
  localparam [STW-1:0] S_ACCEPT = 4'd6;
  localparam [STW-1:0] S_RELEASE = 4'd7;
  localparam [STW-1:0] S_DONE = 4'd8;

  reg  [          RN*STW-1:0] state_reg;
  reg  [          RN*STW-1:0] state_next;
  reg  [           RN*SW-1:0] slice_addr_reg;
  reg  [     RN*`BZ_ST_W-1:0] vstate_reg;
  reg  [RN*`BZ_SHARERS_W-1:0] sharers_reg;
  reg  [           RN*CW-1:0] acks_reg;
  reg  [           RN*DW-1:0] line_reg;
  reg  [              RN-1:0] has_line_reg;
  reg  [              RN-1:0] data_exp_reg;
  reg  [ RN*BUFFER_WRITE-1:0] beats_reg;

  reg  [              RW-1:0] recall_db_line_ptr_reg;
  reg  [              RW-1:0] job_ptr_reg;
  reg  [              RW-1:0] wr_ptr_reg;
  reg  [              RW-1:0] rel_ptr_reg;
  reg  [              RW-1:0] done_ptr_reg;

  reg                         recall_db_line_valid_reg;
  reg  [              RW-1:0] recall_db_line_idx_reg;
  reg                         recall_job_valid_reg;
  reg  [              RW-1:0] recall_job_idx_reg;
  reg  [        `BZ_LA_W-1:0] recall_job_la_reg;
  reg                         recall_job_coarse_reg;
  reg                         recall_job_ptr0_v_reg;
  reg                         recall_job_ptr1_v_reg;
  reg  [              SW-1:0] recall_write_slice_addr_reg;
  reg  [              DW-1:0] recall_write_line_reg;
  // the top sharer bit is not used by any form
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [   `BZ_SHARERS_W-1:0] recall_job_sharers_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                         recall_write_valid_reg;
  reg  [              RW-1:0] recall_write_idx_reg;
  reg                         recall_release_valid_reg;
  reg  [              DW-1:0] recall_release_line_reg;
  reg                         done_valid_reg;
  reg  [              RW-1:0] done_idx_reg;

  wire [              RN-1:0] want_line;
  wire [              RN-1:0] want_job;
  wire [              RN-1:0] want_write;
  wire [              RN-1:0] want_release;
  wire [              RN-1:0] want_done;
  wire [              RN-1:0] victim_hot;
  wire [              RN-1:0] rsp_hot;
  wire [              RN-1:0] dat_hot;
  wire [              RN-1:0] acc_hot;
  wire [              RN-1:0] data_in;

  wire                        recall_db_line_load;
  wire                        job_load;
  wire                        wr_load;
  wire                        rel_load;
  wire                        done_load;
  wire                        recall_db_line_take;
  wire [              RW-1:0] recall_db_line_pick;
  wire [              RW-1:0] job_pick;
  wire [              RW-1:0] wr_pick;
  wire [              RW-1:0] rel_pick;
  wire [              RW-1:0] done_pick;
  wire [              SW-1:0] job_slice_addr;
  wire [     `BZ_SLICE_W-1:0] job_low;

  wire [      GROUP_BITS-1:0] victim_groups;
  wire [              CW-1:0] victim_snoops;

  function automatic [RW-1:0] rr_pick;
    input [RN-1:0] req;
    input [RW-1:0] ptr;
    integer k;
    reg found;
    reg [RW-1:0] cand;
    begin
      rr_pick = {RW{1'b0}};
      found   = 1'b0;
      for (k = 0; k < RN; k = k + 1) begin
        cand = ptr + k[RW-1:0];
        if (!found && req[cand]) begin
          rr_pick = cand;
          found   = 1'b1;
        end
      end
    end
  endfunction

  function automatic [`BZ_HID_W-1:0] entry_hid;
    input [RW-1:0] idx;
    begin
      entry_hid = {1'b1, {(`BZ_HID_W - 1 - RW) {1'b0}}, idx};
    end
  endfunction

  function automatic [`BZ_SLICE_W-1:0] fold_line;
    input [SW-1:0] slice_addr;
    input [`BZ_SLICE_W-1:0] slice;
    integer k;
    begin
      fold_line = slice;
      for (k = 0; k < SW / `BZ_SLICE_W; k = k + 1) begin
        fold_line = fold_line ^ slice_addr[k*`BZ_SLICE_W+:`BZ_SLICE_W];
      end
    end
  endfunction

  function automatic [GROUP_BITS-1:0] count_groups;
    input [`BZ_GROUPS-1:0] vec;
    integer k;
    begin
      count_groups = {GROUP_BITS{1'b0}};
      for (k = 0; k < `BZ_GROUPS; k = k + 1) begin
        count_groups = count_groups + {{(GROUP_BITS - 1) {1'b0}}, vec[k]};
      end
    end
  endfunction

  // snoops owed by a new victim, one per pointer or four per marked group
  assign victim_groups = count_groups(victim_sharers[`BZ_SHARERS_VEC]);
  assign victim_snoops = (victim_state == `BZ_ST_UNIQUE) ? {{(CW - 1) {1'b0}}, 1'b1} :
      (victim_state == `BZ_ST_PTR) ? ({{(CW - 1) {1'b0}}, 1'b1} + {{(CW - 1) {1'b0}}, victim_sharers[`BZ_SHARERS_PTR1_V]}) :
      (victim_state == `BZ_ST_COARSE) ? ({{(CW - GROUP_BITS) {1'b0}}, victim_groups} << 2) : {CW{1'b0}};

  // per-entry requests and events
  genvar e;
  generate
    for (e = 0; e < RN; e = e + 1) begin : g_entry
      localparam [RW-1:0] IDX = e;
      wire [STW-1:0] st = state_reg[e*STW+:STW];
      wire [`BZ_HID_W-1:0] hid = entry_hid(IDX);
      assign want_line[e]    = (st == S_LINE);
      assign want_job[e]     = (st == S_JOB);
      assign want_write[e]   = (st == S_WRITE);
      assign want_release[e] = (st == S_RELEASE);
      assign want_done[e]    = (st == S_DONE);
      assign victim_hot[e]   = victim_valid && (victim_idx == IDX);
      assign rsp_hot[e]      = recall_rsp_valid && (recall_rsp_idx == IDX);
      assign dat_hot[e]      = dat_evt_valid && (dat_evt_hid == hid);
      assign acc_hot[e]      = wr_acc_valid && (wr_acc_hid == hid);
      assign data_in[e]      = (beats_reg[e*BUFFER_WRITE+:BUFFER_WRITE] == LINE_BEATS);
    end
  endgenerate

  // one grant per cycle for each shared port, round robin
  assign recall_db_line_pick = rr_pick(want_line, recall_db_line_ptr_reg);
  assign job_pick = rr_pick(want_job, job_ptr_reg);
  assign wr_pick = rr_pick(want_write, wr_ptr_reg);
  assign rel_pick = rr_pick(want_release, rel_ptr_reg);
  assign done_pick = rr_pick(want_done, done_ptr_reg);

  assign recall_db_line_take = recall_db_line_valid_reg && recall_db_line_ready;
  assign recall_db_line_load = (!recall_db_line_valid_reg || recall_db_line_ready) && (|want_line);
  assign job_load = (!recall_job_valid_reg || recall_job_ready) && (|want_job);
  assign wr_load = (!recall_write_valid_reg || recall_write_ready) && (|want_write);
  assign rel_load = |want_release;
  assign done_load = |want_done;

  // snoop job line address, LA[3:0] rebuilt from the slice number
  assign job_slice_addr = slice_addr_reg[job_pick*SW+:SW];
  assign job_low = fold_line(job_slice_addr, slice_id);
  wire [`BZ_ST_W-1:0] job_state = vstate_reg[job_pick*`BZ_ST_W+:`BZ_ST_W];
  wire [`BZ_SHARERS_W-1:0] job_sharers = sharers_reg[job_pick*`BZ_SHARERS_W+:`BZ_SHARERS_W];

  // entry state machines
  integer k;
  always @* begin
    state_next = state_reg;
    begin
      for (k = 0; k < RN; k = k + 1) begin
        case (state_reg[k*STW+:STW])
          // only a unique owner can hold dirty data, so only its victim reserves a data-buffer line
          S_IDLE: begin
            if (victim_hot[k]) begin
              if (victim_snoops == {CW{1'b0}}) state_next[k*STW+:STW] = S_DONE;
              else if (victim_state == `BZ_ST_UNIQUE) state_next[k*STW+:STW] = S_LINE;
              else state_next[k*STW+:STW] = S_JOB;
            end
          end
          S_LINE: begin
            if (recall_db_line_load && recall_db_line_pick == k[RW-1:0])
              state_next[k*STW+:STW] = S_LINE_REQ;
          end
          S_LINE_REQ: begin
            if (recall_db_line_take && recall_db_line_idx_reg == k[RW-1:0])
              state_next[k*STW+:STW] = S_JOB;
          end
          S_JOB: begin
            if (job_load && job_pick == k[RW-1:0]) state_next[k*STW+:STW] = S_ACK;
          end
          S_ACK: begin
            if (acks_reg[k*CW+:CW] == {CW{1'b0}} && (!data_exp_reg[k] || data_in[k])) begin
              if (data_in[k]) state_next[k*STW+:STW] = S_WRITE;
              else if (has_line_reg[k]) state_next[k*STW+:STW] = S_RELEASE;
              else state_next[k*STW+:STW] = S_DONE;
            end
          end
          S_WRITE: begin
            if (wr_load && wr_pick == k[RW-1:0]) state_next[k*STW+:STW] = S_ACCEPT;
          end
          S_ACCEPT: begin
            if (acc_hot[k]) state_next[k*STW+:STW] = S_DONE;
          end
          S_RELEASE: begin
            if (rel_pick == k[RW-1:0]) state_next[k*STW+:STW] = S_DONE;
          end
          S_DONE: begin
            if (done_pick == k[RW-1:0]) state_next[k*STW+:STW] = S_IDLE;
          end
          default: state_next[k*STW+:STW] = S_IDLE;
        endcase
      end
    end
  end

  // flags for other units are registered from the next state
  reg [RN-1:0] recall_free_reg;
  reg [RN-1:0] recall_valid_reg;
  reg [RN-1:0] recall_expect_reg;
  reg [RN*CW-1:0] acks_next;
  integer n;
  integer q;

  always @* begin
    for (n = 0; n < RN; n = n + 1) begin
      if (victim_hot[n] && state_reg[n*STW+:STW] == S_IDLE) begin
        acks_next[n*CW+:CW] = victim_snoops;
      end else if (rsp_hot[n]) begin
        acks_next[n*CW+:CW] = acks_reg[n*CW+:CW] - {{(CW - 1) {1'b0}}, 1'b1};
      end else begin
        acks_next[n*CW+:CW] = acks_reg[n*CW+:CW];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= {(RN * STW) {1'b0}};
      recall_free_reg   <= {RN{1'b1}};
      recall_valid_reg  <= {RN{1'b0}};
      recall_expect_reg <= {RN{1'b0}};
    end else begin
      state_reg <= state_next;
      for (q = 0; q < RN; q = q + 1) begin
        recall_free_reg[q] <= (state_next[q*STW+:STW] == S_IDLE);
        recall_valid_reg[q] <= (state_next[q*STW+:STW] != S_IDLE);
        recall_expect_reg[q] <= (state_next[q*STW+:STW] == S_ACK) &&
            (acks_next[q*CW+:CW] != {CW{1'b0}});
      end
    end
  end

  // victim capture, ack count and data beats
  integer m;
  always @(posedge clk) begin
    for (m = 0; m < RN; m = m + 1) begin
      if (victim_hot[m] && state_reg[m*STW+:STW] == S_IDLE) begin
        slice_addr_reg[m*SW+:SW]                    <= victim_slice_addr;
        vstate_reg[m*`BZ_ST_W+:`BZ_ST_W]            <= victim_state;
        sharers_reg[m*`BZ_SHARERS_W+:`BZ_SHARERS_W] <= victim_sharers;
        acks_reg[m*CW+:CW]                          <= victim_snoops;
        has_line_reg[m]                             <= 1'b0;
        data_exp_reg[m]                             <= 1'b0;
        beats_reg[m*BUFFER_WRITE+:BUFFER_WRITE]     <= {BUFFER_WRITE{1'b0}};
      end else begin
        if (rsp_hot[m]) begin
          acks_reg[m*CW+:CW] <= acks_reg[m*CW+:CW] - {{(CW - 1) {1'b0}}, 1'b1};
          if (recall_rsp_flit[`BZ_RSP_DATA_HOME]) data_exp_reg[m] <= 1'b1;
        end
        // the two beats of a line arrive in either order, so the write waits for both
        if (dat_hot[m] && !data_in[m])
          beats_reg[m*BUFFER_WRITE+:BUFFER_WRITE] <= beats_reg[m*BUFFER_WRITE+:BUFFER_WRITE] + 1'b1;
        if (recall_db_line_take && recall_db_line_idx_reg == m[RW-1:0]) begin
          has_line_reg[m]    <= 1'b1;
          line_reg[m*DW+:DW] <= recall_db_line_line;
        end
      end
    end
  end

  // port registers
  always @(posedge clk) begin
    if (!rst_n) begin
      recall_db_line_valid_reg <= 1'b0;
      recall_job_valid_reg     <= 1'b0;
      recall_write_valid_reg   <= 1'b0;
      recall_release_valid_reg <= 1'b0;
      done_valid_reg           <= 1'b0;
      recall_db_line_ptr_reg   <= {RW{1'b0}};
      job_ptr_reg              <= {RW{1'b0}};
      wr_ptr_reg               <= {RW{1'b0}};
      rel_ptr_reg              <= {RW{1'b0}};
      done_ptr_reg             <= {RW{1'b0}};
    end else begin
      if (recall_db_line_load) begin
        recall_db_line_valid_reg <= 1'b1;
        recall_db_line_ptr_reg   <= recall_db_line_pick + 1'b1;
      end else if (recall_db_line_ready) begin
        recall_db_line_valid_reg <= 1'b0;
      end
      if (job_load) begin
        recall_job_valid_reg <= 1'b1;
        job_ptr_reg <= job_pick + 1'b1;
      end else if (recall_job_ready) begin
        recall_job_valid_reg <= 1'b0;
      end
      if (wr_load) begin
        recall_write_valid_reg <= 1'b1;
        wr_ptr_reg    <= wr_pick + 1'b1;
      end else if (recall_write_ready) begin
        recall_write_valid_reg <= 1'b0;
      end
      recall_release_valid_reg <= rel_load;
      if (rel_load) rel_ptr_reg <= rel_pick + 1'b1;
      done_valid_reg <= done_load;
      if (done_load) done_ptr_reg <= done_pick + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (recall_db_line_load) recall_db_line_idx_reg <= recall_db_line_pick;
    if (job_load) begin
      recall_job_idx_reg   <= job_pick;
      recall_job_la_reg    <= {job_slice_addr, job_low};
      recall_job_coarse_reg <= (job_state == `BZ_ST_COARSE);
      recall_job_ptr0_v_reg <= (job_state == `BZ_ST_UNIQUE) || (job_state == `BZ_ST_PTR);
      recall_job_ptr1_v_reg <= (job_state == `BZ_ST_PTR) && job_sharers[`BZ_SHARERS_PTR1_V];
      recall_job_sharers_reg    <= job_sharers;
    end
    if (wr_load) begin
      recall_write_idx_reg <= wr_pick;
      recall_write_slice_addr_reg <= slice_addr_reg[wr_pick*SW+:SW];
      recall_write_line_reg <= line_reg[wr_pick*DW+:DW];
    end
    if (rel_load) recall_release_line_reg <= line_reg[rel_pick*DW+:DW];
    if (done_load) done_idx_reg <= done_pick;
  end

  // outputs
  assign recall_free             = recall_free_reg;
  assign recall_valid            = recall_valid_reg;
  assign recall_expect           = recall_expect_reg;
  assign recall_slice_addr       = slice_addr_reg;
  assign recall_done_valid       = done_valid_reg;
  assign recall_done_idx         = done_idx_reg;

  assign recall_db_line_valid    = recall_db_line_valid_reg;
  assign recall_db_line_hid      = entry_hid(recall_db_line_idx_reg);

  assign recall_job_valid        = recall_job_valid_reg;
  assign recall_job_hid          = entry_hid(recall_job_idx_reg);
  assign recall_job_la           = recall_job_la_reg;
  assign recall_job_op           = `BZ_SNP_RECALL;
  assign recall_job_coarse       = recall_job_coarse_reg;
  assign recall_job_ptr0         = recall_job_sharers_reg[`BZ_SHARERS_PTR0];
  assign recall_job_ptr0_v       = recall_job_ptr0_v_reg;
  assign recall_job_ptr1         = recall_job_sharers_reg[`BZ_SHARERS_PTR1];
  assign recall_job_ptr1_v       = recall_job_ptr1_v_reg;
  assign recall_job_vec          = recall_job_sharers_reg[`BZ_SHARERS_VEC];
  assign recall_job_excl         = {`BZ_AGENT_W{1'b0}};
  assign recall_job_excl_v       = 1'b0;

  assign recall_write_valid      = recall_write_valid_reg;
  assign recall_write_hid        = entry_hid(recall_write_idx_reg);
  assign recall_write_slice_addr = recall_write_slice_addr_reg;
  assign recall_write_line       = recall_write_line_reg;
  assign recall_write_release    = 1'b1;

  assign recall_release_valid    = recall_release_valid_reg;
  assign recall_release_line     = recall_release_line_reg;

endmodule
