`include "bz_defs.vh"

module bz_recall_progress_fv (
    input wire                        clk,
    input wire [     `BZ_SLICE_W-1:0] slice_id,
    input wire                        victim_valid,
    input wire [ `BZ_RECALL_BITS-1:0] victim_idx,
    input wire [`BZ_SLICE_ADDR_W-1:0] victim_slice_addr,
    input wire [        `BZ_ST_W-1:0] victim_state,
    input wire [   `BZ_SHARERS_W-1:0] victim_sharers,
    input wire [    `BZ_RECALL_N-1:0] recall_fence_clear,
    input wire                        recall_job_ready,
    input wire                        recall_rsp_valid,
    input wire [ `BZ_RECALL_BITS-1:0] recall_rsp_idx,
    input wire [       `BZ_RSP_W-1:0] recall_rsp_flit,
    input wire                        recall_db_line_ready,
    input wire [        `BZ_DB_W-1:0] recall_db_line_line,
    input wire                        dat_evt_valid,
    input wire [       `BZ_HID_W-1:0] dat_evt_hid,
    input wire [     `BZ_DATOP_W-1:0] dat_evt_op,
    input wire [     `BZ_AGENT_W-1:0] dat_evt_node,
    input wire                        dat_evt_last,
    input wire [    `BZ_DATA_W/2-1:0] dat_evt_data0,
    input wire                        recall_write_ready,
    input wire                        wr_accept_valid,
    input wire [       `BZ_HID_W-1:0] wr_accept_hid,
    input wire                        wr_done_valid,
    input wire [       `BZ_HID_W-1:0] wr_done_hid,
    input wire                        wr_done_err
);

  localparam RN = `BZ_RECALL_N;
  localparam RW = `BZ_RECALL_BITS;
  localparam CW = `BZ_SNPCNT_W;
  localparam TW = 10;

  // environment bounds, in cycles
  localparam FENCE_WAIT = 2;
  localparam LINE_WAIT = 2;
  localparam JOB_WAIT = 2;
  localparam RSP_WAIT = 2;
  localparam WRITE_WAIT = 2;
  localparam ACCEPT_WAIT = 2;

  // wait limits at the start of each step
  localparam FENCE_BASE = FENCE_WAIT + 2;
  localparam LINE_REQ_BASE = FENCE_BASE + RN * (LINE_WAIT + 1);
  localparam JOB_BASE = LINE_REQ_BASE + LINE_WAIT + 1;
  localparam ACK_BASE = JOB_BASE + RN * (JOB_WAIT + 1);
  localparam GRANTED_BASE = ACK_BASE + JOB_WAIT + 1;
  localparam WRITE_OFFSET = RN * (WRITE_WAIT + 1);
  localparam ACCEPT_OFFSET = WRITE_OFFSET + WRITE_WAIT + 1;
  localparam DONE_OFFSET = ACCEPT_OFFSET + ACCEPT_WAIT + 1;

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_LINE = 4'd1;
  localparam [3:0] S_LINE_REQ = 4'd2;
  localparam [3:0] S_JOB = 4'd3;
  localparam [3:0] S_ACK = 4'd4;
  localparam [3:0] S_WRITE = 4'd5;
  localparam [3:0] S_ACCEPT = 4'd6;
  localparam [3:0] S_RELEASE = 4'd7;
  localparam [3:0] S_DONE = 4'd8;
  localparam [3:0] S_FENCE = 4'd9;

  // the entries proof's environment, ghost and strengthening
  bz_recall_entries_fv u_entries (
      .clk                 (clk),
      .slice_id            (slice_id),
      .victim_valid        (victim_valid),
      .victim_idx          (victim_idx),
      .victim_slice_addr   (victim_slice_addr),
      .victim_state        (victim_state),
      .victim_sharers      (victim_sharers),
      .recall_fence_clear  (recall_fence_clear),
      .recall_job_ready    (recall_job_ready),
      .recall_rsp_valid    (recall_rsp_valid),
      .recall_rsp_idx      (recall_rsp_idx),
      .recall_rsp_flit     (recall_rsp_flit),
      .recall_db_line_ready(recall_db_line_ready),
      .recall_db_line_line (recall_db_line_line),
      .dat_evt_valid       (dat_evt_valid),
      .dat_evt_hid         (dat_evt_hid),
      .dat_evt_op          (dat_evt_op),
      .dat_evt_node        (dat_evt_node),
      .dat_evt_last        (dat_evt_last),
      .dat_evt_data0       (dat_evt_data0),
      .recall_write_ready  (recall_write_ready),
      .wr_accept_valid     (wr_accept_valid),
      .wr_accept_hid       (wr_accept_hid),
      .wr_done_valid       (wr_done_valid),
      .wr_done_hid         (wr_done_hid),
      .wr_done_err         (wr_done_err)

  );

  wire rst_n = u_entries.rst_n;
  wire [RN*4-1:0] st_flat = u_entries.u_recall.state_reg;
  wire [RN-1:0] g_busy = u_entries.g_busy;
  wire [RN-1:0] g_unique = u_entries.g_unique;
  wire [RN-1:0] granted_job = u_entries.granted_job;
  wire [RN-1:0] g_beat0 = u_entries.g_beat0;
  wire [RN-1:0] g_beat1 = u_entries.g_beat1;
  wire [RN-1:0] g_data_home = u_entries.g_data_home;
  wire [RN-1:0] g_written = u_entries.g_written;
  wire [RN-1:0] g_accepted = u_entries.g_accepted;
  wire [RN-1:0] g_started = u_entries.g_started;
  wire [RN-1:0] g_fenced = u_entries.g_fenced;
  wire done_v = u_entries.done_v;
  wire [RW-1:0] done_i = u_entries.done_i;
  wire recall_db_line_v = u_entries.recall_db_line_v;
  wire [RW-1:0] recall_db_line_i = u_entries.recall_db_line_i;
  wire recall_job_v = u_entries.recall_job_v;
  wire [RW-1:0] recall_job_i = u_entries.recall_job_i;
  wire recall_write_v = u_entries.recall_write_v;
  wire [RW-1:0] recall_write_i = u_entries.recall_write_i;
  wire [RW-1:0] line_ptr = u_entries.u_recall.recall_db_line_pointer_reg;
  wire [RW-1:0] job_ptr = u_entries.u_recall.job_pointer_reg;
  wire [RW-1:0] wr_ptr = u_entries.u_recall.wr_pointer_reg;
  wire [RW-1:0] rel_ptr = u_entries.u_recall.release_pointer_reg;
  wire [RW-1:0] done_ptr = u_entries.u_recall.done_pointer_reg;

  // stalls of the three handshake ports
  wire line_stall = recall_db_line_v && !recall_db_line_ready;
  wire job_stall = recall_job_v && !recall_job_ready;
  wire write_stall = recall_write_v && !recall_write_ready;
  reg [TW-1:0] line_run;
  reg [TW-1:0] job_run;
  reg [TW-1:0] write_run;

  // per entry: age, quiet cycles while a response or beat is owed, cycles waiting for wr_acc
  reg [3:0] st[0:RN-1];
  reg [CW-1:0] owed_n[0:RN-1];
  reg [CW-1:0] acks_n[0:RN-1];
  reg [TW-1:0] age[0:RN-1];
  reg [TW-1:0] quiet[0:RN-1];
  reg [TW-1:0] accept_run[0:RN-1];
  reg [TW-1:0] fence_run[0:RN-1];
  reg [RN-1:0] fence_owed;
  reg [RN-1:0] rsp_owed;
  reg [RN-1:0] arrival;
  reg [RN-1:0] accept_owed;
  reg [RN-1:0] accepted_now;
  reg [TW-1:0] items[0:RN-1];
  reg [TW-1:0] limit[0:RN-1];
  reg [TW-1:0] drain_base[0:RN-1];
  reg ages_bounded;
  integer a;

  always @* begin
    ages_bounded = 1'b1;
    for (a = 0; a < RN; a = a + 1) begin
      st[a] = st_flat[a*4+:4];
      owed_n[a] = u_entries.g_owed[a];
      acks_n[a] = u_entries.g_acks[a];
      arrival[a] = (recall_rsp_valid && recall_rsp_idx == a) || (u_entries.dat_recall && u_entries.dat_idx == a);
      rsp_owed[a] = g_busy[a] && granted_job[a] && st[a] == S_ACK &&
          (acks_n[a] != owed_n[a] || (g_data_home[a] && !(g_beat0[a] && g_beat1[a])));
      accepted_now[a] = u_entries.acc_recall && u_entries.acc_idx == a;
      accept_owed[a] = g_busy[a] && g_written[a] && !g_accepted[a];
      fence_owed[a] = g_busy[a] && g_started[a] && !g_fenced[a];
      items[a] = acks_n[a] + g_beat0[a] + g_beat1[a];
      drain_base[a] = GRANTED_BASE + (RSP_WAIT + 1) * items[a] + 1;
      limit[a] = GRANTED_BASE + 1 + DONE_OFFSET + RN + (RSP_WAIT + 1) * (owed_n[a] + 2 * g_unique[a]);
      if (g_busy[a] && age[a] > limit[a]) ages_bounded = 1'b0;
    end
  end

  // environment: each port takes its request within its bound, and every snoop answer, data
  // beat and write acceptance an entry waits for arrives within its bound
  always @* begin
    if (rst_n) begin
      if (line_stall) assume (line_run < LINE_WAIT);
      if (job_stall) assume (job_run < JOB_WAIT);
      if (write_stall) assume (write_run < WRITE_WAIT);
      for (a = 0; a < RN; a = a + 1) begin
        if (rsp_owed[a] && !arrival[a]) assume (quiet[a] < RSP_WAIT);
        if (accept_owed[a] && !accepted_now[a]) assume (accept_run[a] < ACCEPT_WAIT);
        if (fence_owed[a] && !recall_fence_clear[a]) assume (fence_run[a] < FENCE_WAIT);
      end
    end
  end

  integer q;
  always @(posedge clk) begin
    if (!rst_n) begin
      line_run  <= {TW{1'b0}};
      job_run   <= {TW{1'b0}};
      write_run <= {TW{1'b0}};
      for (q = 0; q < RN; q = q + 1) begin
        age[q] <= {TW{1'b0}};
        quiet[q] <= {TW{1'b0}};
        accept_run[q] <= {TW{1'b0}};
        fence_run[q] <= {TW{1'b0}};
      end
    end else begin
      line_run  <= line_stall ? line_run + 1'b1 : {TW{1'b0}};
      job_run   <= job_stall ? job_run + 1'b1 : {TW{1'b0}};
      write_run <= write_stall ? write_run + 1'b1 : {TW{1'b0}};
      for (q = 0; q < RN; q = q + 1) begin
        if (victim_valid && victim_idx == q) age[q] <= {TW{1'b0}};
        else if (g_busy[q] && age[q] != {TW{1'b1}}) age[q] <= age[q] + 1'b1;
        quiet[q] <= (rsp_owed[q] && !arrival[q]) ? quiet[q] + 1'b1 : {TW{1'b0}};
        accept_run[q] <= (accept_owed[q] && !accepted_now[q]) ? accept_run[q] + 1'b1 : {TW{1'b0}};
        fence_run[q] <= (fence_owed[q] && !recall_fence_clear[q]) ? fence_run[q] + 1'b1 : {TW{1'b0}};
      end
    end
  end

  // property
  // An allocated entry reports done within a bound set by the environment bounds above and
  // the snoops it owes.
  always @* begin
    if (rst_n) begin
      entry_done_in_bound : assert (ages_bounded);
    end
  end

  // inductive strengthening: the age of each entry stays within the limit of its step, where a
  // round-robin wait counts the entries ahead of it from the port's pointer
  reg [RW-1:0] line_ahead[0:RN-1];
  reg [RW-1:0] job_ahead[0:RN-1];
  reg [RW-1:0] write_ahead[0:RN-1];
  reg [RW-1:0] rel_ahead[0:RN-1];
  reg [RW-1:0] done_ahead[0:RN-1];
  integer b;
  always @* begin
    for (b = 0; b < RN; b = b + 1) begin
      line_ahead[b] = b[RW-1:0] - line_ptr;
      job_ahead[b] = b[RW-1:0] - job_ptr;
      write_ahead[b] = b[RW-1:0] - wr_ptr;
      rel_ahead[b] = b[RW-1:0] - rel_ptr;
      done_ahead[b] = b[RW-1:0] - done_ptr;
    end
  end

  always @* begin
    if (rst_n) begin
      assert (line_run <= LINE_WAIT && job_run <= JOB_WAIT && write_run <= WRITE_WAIT);
      assert (!line_stall || line_run < LINE_WAIT);
      assert (!job_stall || job_run < JOB_WAIT);
      assert (!write_stall || write_run < WRITE_WAIT);
      for (b = 0; b < RN; b = b + 1) begin
        assert (quiet[b] <= RSP_WAIT && accept_run[b] <= ACCEPT_WAIT);
        assert (rsp_owed[b] || quiet[b] == 0);
        assert (accept_owed[b] || accept_run[b] == 0);
        assert (fence_run[b] <= FENCE_WAIT && (fence_owed[b] || fence_run[b] == 0));
        if (g_busy[b]) begin
          assert (items[b] <= owed_n[b] + 2 * g_unique[b]);
          assert (g_unique[b] || !(g_beat0[b] || g_beat1[b]));
          if (st[b] == S_FENCE) assert (g_started[b] ? age[b] <= 1 + fence_run[b] : age[b] == 0);
          if (st[b] == S_LINE)
            assert (age[b] <= FENCE_BASE + (RN - 1 - line_ahead[b]) * (LINE_WAIT + 1) + line_run);
          if (st[b] == S_LINE_REQ) assert (age[b] <= LINE_REQ_BASE + line_run);
          if (st[b] == S_JOB)
            assert (age[b] <= JOB_BASE + (RN - 1 - job_ahead[b]) * (JOB_WAIT + 1) + job_run);
          if (st[b] == S_ACK && !granted_job[b]) assert (age[b] <= ACK_BASE + job_run);
          if (st[b] == S_ACK && granted_job[b])
            assert (age[b] <= GRANTED_BASE + (RSP_WAIT + 1) * items[b] + quiet[b]);
          if (st[b] == S_WRITE)
            assert (age[b] <= drain_base[b] + (RN - 1 - write_ahead[b]) * (WRITE_WAIT + 1) + write_run);
          if (st[b] == S_ACCEPT && !g_written[b])
            assert (age[b] <= drain_base[b] + WRITE_OFFSET + write_run);
          if (st[b] == S_ACCEPT && g_written[b])
            assert (age[b] <= drain_base[b] + ACCEPT_OFFSET + accept_run[b]);
          if (st[b] == S_RELEASE) assert (age[b] <= drain_base[b] + RN - 1 - rel_ahead[b]);
          if (st[b] == S_DONE)
            assert (age[b] <= drain_base[b] + DONE_OFFSET + RN - 1 - done_ahead[b]);
          if (st[b] == S_IDLE) assert (age[b] <= drain_base[b] + DONE_OFFSET + RN);
        end
      end
    end
  end

endmodule
