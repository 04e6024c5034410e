`include "bz_defs.vh"

module bz_recall_tb;

  localparam int RN = `BZ_RECALL_N;
  localparam int RW = `BZ_RECALL_BITS;
  localparam int DBN = `BZ_DB_N;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [`BZ_SLICE_W-1:0] slice_id = 4'h5;
  logic victim_valid = 1'b0;
  logic [RW-1:0] victim_idx = '0;
  logic [`BZ_SLICE_ADDR_W-1:0] victim_slice_addr = '0;
  logic [`BZ_ST_W-1:0] victim_state = '0;
  logic [`BZ_SHARERS_W-1:0] victim_sharers = '0;
  logic recall_fence_valid;
  logic [RW-1:0] recall_fence_idx;
  logic [RN-1:0] recall_fence_clear = '0;
  logic [RN-1:0] recall_free;
  logic [RN-1:0] recall_valid;
  logic [RN*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr;
  logic recall_done_valid;
  logic [RW-1:0] recall_done_idx;
  logic recall_job_valid;
  logic recall_job_ready = 1'b0;
  logic [`BZ_HID_W-1:0] recall_job_hid;
  logic [`BZ_LA_W-1:0] recall_job_la;
  logic [`BZ_SNPOP_W-1:0] recall_job_op;
  logic recall_job_coarse;
  logic [`BZ_AGENT_W-1:0] recall_job_ptr0;
  logic recall_job_ptr0_valid;
  logic [`BZ_AGENT_W-1:0] recall_job_ptr1;
  logic recall_job_ptr1_valid;
  logic [`BZ_GROUPS-1:0] recall_job_vector;
  logic [`BZ_AGENT_W-1:0] recall_job_exclude;
  logic recall_job_exclude_valid;
  logic recall_rsp_valid = 1'b0;
  logic [RW-1:0] recall_rsp_idx = '0;
  logic [`BZ_RSP_W-1:0] recall_rsp_flit = '0;
  logic [RN-1:0] recall_expect;
  logic recall_db_line_valid;
  logic recall_db_line_ready = 1'b0;
  logic [`BZ_HID_W-1:0] recall_db_line_hid;
  logic [`BZ_DB_W-1:0] recall_db_line_line = '0;
  logic dat_evt_valid = 1'b0;
  logic [`BZ_HID_W-1:0] dat_evt_hid = '0;
  logic dat_evt_last = 1'b0;
  logic recall_release_valid;
  logic [`BZ_DB_W-1:0] recall_release_line;
  logic recall_write_valid;
  logic recall_write_ready = 1'b0;
  logic [`BZ_HID_W-1:0] recall_write_hid;
  logic [`BZ_SLICE_ADDR_W-1:0] recall_write_slice_addr;
  logic [`BZ_DB_W-1:0] recall_write_line;
  logic recall_write_release;
  logic wr_accept_valid = 1'b0;
  logic [`BZ_HID_W-1:0] wr_accept_hid = '0;

  // the snoop generator takes the jobs in the tests that count its snoops
  bit through_generator = 1'b0;
  logic job_ready_to_recall;
  logic generator_job_ready;
  logic snp_valid;
  logic [`BZ_SNP_W-1:0] snp_flit;
  logic snp_credit = 1'b0;
  int credits_owed;

  assign job_ready_to_recall = through_generator ? generator_job_ready : recall_job_ready;

  always #5 clk = ~clk;

  bz_recall u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slice_id                (slice_id),
      .victim_valid            (victim_valid),
      .victim_idx              (victim_idx),
      .victim_slice_addr       (victim_slice_addr),
      .victim_state            (victim_state),
      .victim_sharers          (victim_sharers),
      .recall_fence_valid      (recall_fence_valid),
      .recall_fence_idx        (recall_fence_idx),
      .recall_fence_clear      (recall_fence_clear),
      .recall_free             (recall_free),
      .recall_valid            (recall_valid),
      .recall_slice_addr       (recall_slice_addr),
      .recall_done_valid       (recall_done_valid),
      .recall_done_idx         (recall_done_idx),
      .recall_job_valid        (recall_job_valid),
      .recall_job_ready        (job_ready_to_recall),
      .recall_job_hid          (recall_job_hid),
      .recall_job_la           (recall_job_la),
      .recall_job_op           (recall_job_op),
      .recall_job_coarse       (recall_job_coarse),
      .recall_job_ptr0         (recall_job_ptr0),
      .recall_job_ptr0_valid   (recall_job_ptr0_valid),
      .recall_job_ptr1         (recall_job_ptr1),
      .recall_job_ptr1_valid   (recall_job_ptr1_valid),
      .recall_job_vector       (recall_job_vector),
      .recall_job_exclude      (recall_job_exclude),
      .recall_job_exclude_valid(recall_job_exclude_valid),
      .recall_rsp_valid        (recall_rsp_valid),
      .recall_rsp_idx          (recall_rsp_idx),
      .recall_rsp_flit         (recall_rsp_flit),
      .recall_expect           (recall_expect),
      .recall_db_line_valid    (recall_db_line_valid),
      .recall_db_line_ready    (recall_db_line_ready),
      .recall_db_line_hid      (recall_db_line_hid),
      .recall_db_line_line     (recall_db_line_line),
      .dat_evt_valid           (dat_evt_valid),
      .dat_evt_hid             (dat_evt_hid),
      .dat_evt_op              (`BZ_DAT_SNP_DATA),
      .dat_evt_node            ('0),
      .dat_evt_last            (dat_evt_last),
      .dat_evt_data0           ('0),
      .recall_release_valid    (recall_release_valid),
      .recall_release_line     (recall_release_line),
      .recall_write_valid      (recall_write_valid),
      .recall_write_ready      (recall_write_ready),
      .recall_write_hid        (recall_write_hid),
      .recall_write_slice_addr (recall_write_slice_addr),
      .recall_write_line       (recall_write_line),
      .recall_write_release    (recall_write_release),
      .wr_accept_valid         (wr_accept_valid),
      .wr_accept_hid           (wr_accept_hid),
      .wr_done_valid           (1'b0),
      .wr_done_hid             ('0),
      .wr_done_err             (1'b0)
  );

  bz_snoop_gen u_snoop_gen (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_valid               (1'b0),
      .job_ready               (),
      .job_hid                 ('0),
      .job_la                  ('0),
      .job_op                  ('0),
      .job_coarse              (1'b0),
      .job_ptr0                ('0),
      .job_ptr0_valid          (1'b0),
      .job_ptr1                ('0),
      .job_ptr1_valid          (1'b0),
      .job_vector              ('0),
      .job_exclude             ('0),
      .job_exclude_valid       (1'b0),
      .job_fwd_tgt             ('0),
      .job_fwd_txn             ('0),
      .recall_job_valid        (recall_job_valid && through_generator),
      .recall_job_ready        (generator_job_ready),
      .recall_job_hid          (recall_job_hid),
      .recall_job_la           (recall_job_la),
      .recall_job_op           (recall_job_op),
      .recall_job_coarse       (recall_job_coarse),
      .recall_job_ptr0         (recall_job_ptr0),
      .recall_job_ptr0_valid   (recall_job_ptr0_valid),
      .recall_job_ptr1         (recall_job_ptr1),
      .recall_job_ptr1_valid   (recall_job_ptr1_valid),
      .recall_job_vector       (recall_job_vector),
      .recall_job_exclude      (recall_job_exclude),
      .recall_job_exclude_valid(recall_job_exclude_valid),
      .snp_valid               (snp_valid),
      .snp_flit                (snp_flit),
      .snp_credit              (snp_credit),
      .snp_stall               ()
  );

  // model of one victim
  typedef struct {
    bit                          busy;
    logic [`BZ_SLICE_ADDR_W-1:0] slice_addr;
    logic [`BZ_ST_W-1:0]         st;
    logic [`BZ_SHARERS_W-1:0]    sharers;
    bit                          dirty;
    int                          owed;
    int                          snooped;
    bit                          job;
    int                          rsp_sent;
    int                          line;
    bit                          writes;
    bit                          released;
    bit                          fence_asked;
    bit                          fenced;
    longint                      fence_at;
    longint                      t_start;
    longint                      rsp_at;
    longint                      beat_at[2];
  } victim_t;

  // pending events of the agents, data buffer and memory port
  typedef struct {
    longint t;
    int     kind;
    int     idx;
    bit     data_home;
    bit     last;
  } evt_t;

  localparam int EV_RSP = 0;
  localparam int EV_DAT = 1;
  localparam int EV_ACC = 2;

  // order of the answer to a dirty recall
  localparam int ORD_FREE = 0;
  localparam int ORD_BEAT1_FIRST = 1;
  localparam int ORD_DATA_FIRST = 2;
  localparam int ORD_DATA_AFTER = 3;

  victim_t v[RN];
  evt_t evq[$];
  bit line_used[DBN];
  longint cyc;
  int errors;
  int n_victim;
  int n_done;
  int n_dirty;
  int n_writes;
  int n_rel;
  int n_snoops;
  int rdy_pct;
  int victim_pct;
  int max_lat;
  int n_beat1_first;
  int n_data_first;
  int n_data_after;
  int order;
  int dirty_pct;
  bit unique_only;
  bit stim_on;
  bit odd_sharers;
  int n_equal_pointers;
  int n_spare_bits;
  int fence_min;
  int fence_max;
  int n_fenced;

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("  error at cycle %0d: %s", cyc, msg);
  endfunction

  function automatic logic [`BZ_HID_W-1:0] hid_of(int idx);
    return {1'b1, {(`BZ_HID_W - 1 - RW) {1'b0}}, RW'(idx)};
  endfunction

  // every agent that an entry names is snooped once
  function automatic int holders(logic coarse, logic ptr0_valid, logic [`BZ_AGENT_W-1:0] ptr0,
                                 logic ptr1_valid, logic [`BZ_AGENT_W-1:0] ptr1,
                                 logic [`BZ_GROUPS-1:0] vector);
    bit named [`BZ_AGENTS];
    int n = 0;
    for (int a = 0; a < `BZ_AGENTS; a++) named[a] = coarse && vector[a/`BZ_GROUP_W];
    if (!coarse && ptr0_valid) named[ptr0] = 1'b1;
    if (!coarse && ptr1_valid) named[ptr1] = 1'b1;
    foreach (named[a]) n += int'(named[a]);
    return n;
  endfunction

  function automatic int owed_of(logic [`BZ_ST_W-1:0] st, logic [`BZ_SHARERS_W-1:0] sharers);
    if (st == `BZ_ST_INV) return 0;
    return holders(
        st == `BZ_ST_COARSE,
        1'b1,
        sharers[`BZ_SHARERS_PTR0],
        st == `BZ_ST_PTR && sharers[`BZ_SHARERS_PTR1_V],
        sharers[`BZ_SHARERS_PTR1],
        sharers[`BZ_SHARERS_VEC]
    );
  endfunction

  // the agent answers one snoop, and the owner of a dirty line also sends both data beats
  function automatic void answer(int i);
    evt_t e;
    e.t = cyc + longint'($urandom_range(2, 30));
    e.kind = EV_RSP;
    e.idx = i;
    e.data_home = v[i].dirty;
    e.last = 1'b0;
    evq.push_back(e);
    if (v[i].dirty) begin
      e.kind = EV_DAT;
      e.t = cyc + longint'($urandom_range(2, 30));
      e.last = 1'($urandom_range(0, 1));
      evq.push_back(e);
      e.t = e.t + longint'($urandom_range(0, 12));
      e.last = !e.last;
      evq.push_back(e);
    end
  endfunction

  function automatic int free_line();
    int c[$];
    for (int l = 0; l < DBN; l++) if (!line_used[l]) c.push_back(l);
    if (c.size() == 0) return -1;
    return c[$urandom_range(0, c.size()-1)];
  endfunction

  always @(posedge clk) begin
    cyc++;
    if (!rst_n) begin
      victim_valid <= 1'b0;
      recall_job_ready <= 1'b0;
      recall_db_line_ready <= 1'b0;
      recall_write_ready <= 1'b0;
      recall_rsp_valid <= 1'b0;
      dat_evt_valid <= 1'b0;
      wr_accept_valid <= 1'b0;
      recall_fence_clear <= '0;
    end else begin
      // observe the cycle that ends
      if (victim_valid) begin
        v[victim_idx].busy = 1'b1;
        v[victim_idx].slice_addr = victim_slice_addr;
        v[victim_idx].st = victim_state;
        v[victim_idx].sharers = victim_sharers;
        v[victim_idx].owed = owed_of(victim_state, victim_sharers);
        v[victim_idx].snooped = 0;
        if (victim_state == `BZ_ST_PTR && victim_sharers[`BZ_SHARERS_PTR1_V] &&
            victim_sharers[`BZ_SHARERS_PTR1] == victim_sharers[`BZ_SHARERS_PTR0])
          n_equal_pointers++;
        if (victim_state != `BZ_ST_INV && victim_sharers[`BZ_SHARERS_W-1]) n_spare_bits++;
        v[victim_idx].dirty = (victim_state == `BZ_ST_UNIQUE) &&
            ($urandom_range(0, 99) < dirty_pct);
        v[victim_idx].job = 1'b0;
        v[victim_idx].rsp_sent = 0;
        v[victim_idx].line = -1;
        v[victim_idx].writes = 1'b0;
        v[victim_idx].released = 1'b0;
        v[victim_idx].fence_asked = 1'b0;
        v[victim_idx].fenced = 1'b0;
        v[victim_idx].fence_at = -1;
        v[victim_idx].t_start = cyc;
        v[victim_idx].rsp_at = -1;
        v[victim_idx].beat_at[0] = -1;
        v[victim_idx].beat_at[1] = -1;
        n_victim++;
        if (v[victim_idx].dirty) n_dirty++;
      end
      // the fence holds an entry for a while and then clears it
      for (int i = 0; i < RN; i++) if (recall_fence_clear[i]) v[i].fenced = 1'b1;
      if (recall_fence_valid) begin
        automatic int i = int'(recall_fence_idx);
        if (!v[i].busy || v[i].fence_asked || v[i].owed == 0)
          fail($sformatf("fence asked for entry %0d, which is idle, owes no snoop or asked before", i));
        v[i].fence_asked = 1'b1;
        v[i].fence_at = cyc + longint'($urandom_range(fence_min, fence_max));
      end
      if (recall_db_line_valid && recall_db_line_ready) begin
        automatic int i = int'(recall_db_line_hid[RW-1:0]);
        if (!v[i].fenced) fail($sformatf("line reserved for entry %0d before the fence cleared it", i));
        if (!v[i].busy || v[i].line >= 0) fail("line reserved for an idle entry or twice");
        if (v[i].st != `BZ_ST_UNIQUE)
          fail("line reserved for a victim that cannot hold dirty data");
        v[i].line = int'(recall_db_line_line);
        line_used[recall_db_line_line] = 1'b1;
      end
      if (recall_job_valid && job_ready_to_recall) begin
        automatic int i = int'(recall_job_hid[RW-1:0]);
        automatic int n;
        if (!v[i].busy || v[i].job) fail("snoop job for an idle entry or twice");
        if (!v[i].fenced) fail($sformatf("snoop job of entry %0d before the fence cleared it", i));
        if (v[i].st == `BZ_ST_UNIQUE && v[i].line < 0)
          fail("job sent before a data-buffer line was held");
        if (recall_job_la[`BZ_LA_W-1:4] != v[i].slice_addr) fail("job line address");
        n = holders(
          recall_job_coarse,
          recall_job_ptr0_valid,
          recall_job_ptr0,
          recall_job_ptr1_valid,
          recall_job_ptr1,
          recall_job_vector
        );
        if (n != v[i].owed) fail($sformatf("job names %0d agents, model %0d", n, v[i].owed));
        if (recall_job_op != `BZ_SNP_RECALL || recall_job_exclude_valid)
          fail("job is not a recall of every holder");
        v[i].job = 1'b1;
        if (!through_generator) begin
          n_snoops += n;
          for (int s = 0; s < n; s++) answer(i);
        end
      end
      // with the snoop generator in place the agents answer the snoops it sends
      if (through_generator && snp_valid) begin
        automatic logic [`BZ_MHID_W-1:0] hid = snp_flit[`BZ_SNP_HID];
        automatic int i = int'(hid[RW-1:0]);
        if (hid != `BZ_MHID_W'(hid_of(i)) || !v[i].busy || !v[i].job)
          fail($sformatf("snoop with hid %0h for no recall job", snp_flit[`BZ_SNP_HID]));
        else begin
          v[i].snooped++;
          n_snoops++;
          if (v[i].snooped > v[i].owed)
            fail($sformatf("entry %0d snooped %0d times, model %0d", i, v[i].snooped, v[i].owed));
          answer(i);
        end
        credits_owed++;
      end
      // the write reads the data buffer, so both beats must be in before it is offered
      if (recall_write_valid) begin
        automatic int i = int'(recall_write_hid[RW-1:0]);
        if (v[i].beat_at[0] < 0 || v[i].beat_at[1] < 0)
          fail($sformatf(
               "write of entry %0d offered with beat 0 %0s and beat 1 %0s",
               i,
               v[i].beat_at[0] < 0 ? "missing" : "in",
               v[i].beat_at[1] < 0 ? "missing" : "in"
               ));
        if (v[i].rsp_sent != v[i].owed) fail("write offered before the snoop response");
      end
      if (dat_evt_valid) begin
        automatic int i = int'(dat_evt_hid[RW-1:0]);
        v[i].beat_at[dat_evt_last] = cyc;
        if (v[i].beat_at[0] >= 0 && v[i].beat_at[1] >= 0) begin
          if (v[i].beat_at[1] < v[i].beat_at[0]) n_beat1_first++;
          if (v[i].rsp_at < 0) n_data_first++;
          else n_data_after++;
        end
      end
      if (recall_rsp_valid) v[recall_rsp_idx].rsp_at = cyc;
      if (recall_write_valid && recall_write_ready) begin
        automatic int   i = int'(recall_write_hid[RW-1:0]);
        automatic evt_t e;
        if (!v[i].dirty || v[i].writes) fail("write of a clean victim or twice");
        if (recall_write_slice_addr != v[i].slice_addr || int'(recall_write_line) != v[i].line || !recall_write_release)
          fail("write address, line or release");
        v[i].writes = 1'b1;
        line_used[recall_write_line] = 1'b0;
        n_writes++;
        e.t = cyc + longint'($urandom_range(0, 6));
        e.kind = EV_ACC;
        e.idx = i;
        e.data_home = 1'b0;
        e.last = 1'b0;
        evq.push_back(e);
      end
      if (recall_release_valid) begin
        automatic int owner = -1;
        for (int i = 0; i < RN; i++)
        if (v[i].busy && v[i].line == int'(recall_release_line)) owner = i;
        if (owner < 0) fail("release of a line no entry holds");
        else begin
          if (v[owner].dirty) fail("dirty data dropped");
          v[owner].released = 1'b1;
          line_used[recall_release_line] = 1'b0;
          n_rel++;
        end
      end
      if (recall_done_valid) begin
        automatic int i = int'(recall_done_idx);
        if (!v[i].busy) fail("done for an idle entry");
        if (v[i].rsp_sent != v[i].owed)
          fail($sformatf("done after %0d of %0d acks", v[i].rsp_sent, v[i].owed));
        if (through_generator && v[i].snooped != v[i].owed)
          fail($sformatf("done after %0d of %0d snoops", v[i].snooped, v[i].owed));
        if (v[i].dirty && !v[i].writes) fail("done before the dirty data was written");
        if (v[i].owed != 0 && !v[i].fenced) fail("done without the fence");
        if (v[i].fenced) n_fenced++;
        if (!v[i].dirty && v[i].line >= 0 && !v[i].released) fail("done with its line still held");
        if (cyc - v[i].t_start > longint'(max_lat)) max_lat = int'(cyc - v[i].t_start);
        for (int k = 0; k < evq.size(); k++)
        if (evq[k].idx == i) fail("done with events outstanding");
        v[i].busy = 1'b0;
        n_done++;
      end

      // drive the next cycle
      begin
        automatic logic [RN-1:0] clear = '0;
        for (int i = 0; i < RN; i++) begin
          if (v[i].busy && v[i].fence_asked && !v[i].fenced && !recall_fence_clear[i] && v[i].fence_at <= cyc)
            clear[i] = 1'b1;
        end
        recall_fence_clear <= clear;
      end
      recall_rsp_valid <= 1'b0;
      dat_evt_valid <= 1'b0;
      wr_accept_valid  <= 1'b0;
      begin
        automatic bit rsp_used = 1'b0;
        automatic bit dat_used = 1'b0;
        automatic bit acc_used = 1'b0;
        for (int k = 0; k < evq.size(); k++) begin
          if (evq[k].t <= cyc) begin
            if (evq[k].kind == EV_RSP && !rsp_used && rsp_free(evq[k].idx)) begin
              automatic logic [`BZ_RSP_W-1:0] f = '0;
              f[`BZ_RSP_OP] = `BZ_RSP_SNP_RESP;
              f[`BZ_RSP_HID] = `BZ_MHID_W'(hid_of(evq[k].idx));
              f[`BZ_RSP_DATA_HOME] = evq[k].data_home;
              recall_rsp_valid <= 1'b1;
              recall_rsp_idx   <= RW'(evq[k].idx);
              recall_rsp_flit  <= f;
              v[evq[k].idx].rsp_sent++;
              rsp_used = 1'b1;
              evq.delete(k);
              k--;
            end else if (evq[k].kind == EV_DAT && !dat_used && beat_free(
                    evq[k].idx, evq[k].last
                )) begin
              dat_evt_valid <= 1'b1;
              dat_evt_hid   <= hid_of(evq[k].idx);
              dat_evt_last  <= evq[k].last;
              dat_used = 1'b1;
              evq.delete(k);
              k--;
            end else if (evq[k].kind == EV_ACC && !acc_used) begin
              wr_accept_valid <= 1'b1;
              wr_accept_hid   <= hid_of(evq[k].idx);
              acc_used = 1'b1;
              evq.delete(k);
              k--;
            end
          end
        end
      end
      recall_job_ready <= ($urandom_range(0, 99) < rdy_pct);
      snp_credit <= (credits_owed > 0);
      if (credits_owed > 0) credits_owed--;
      recall_write_ready <= ($urandom_range(0, 99) < rdy_pct);
      begin
        automatic int l = free_line();
        recall_db_line_ready <= (l >= 0) && ($urandom_range(0, 99) < rdy_pct);
        if (l >= 0) recall_db_line_line <= `BZ_DB_W'(l);
      end
      victim_valid <= 1'b0;
      if (stim_on && $urandom_range(0, 99) < victim_pct) begin
        automatic int c[$];
        for (int i = 0; i < RN; i++)
        if (recall_free[i] && !v[i].busy && !(victim_valid && int'(victim_idx) == i)) c.push_back(i);
        if (c.size() > 0) begin
          automatic int i = c[$urandom_range(0, c.size()-1)];
          automatic int kind = unique_only ? 0 : $urandom_range(0, 2);
          automatic logic [`BZ_SHARERS_W-1:0] sharers = `BZ_SHARERS_W'($urandom);
          victim_valid <= 1'b1;
          victim_idx <= RW'(i);
          victim_slice_addr <= {$urandom, 4'($urandom)};
          if (kind == 0) begin
            victim_state <= `BZ_ST_UNIQUE;
          end else if (kind == 1) begin
            victim_state <= `BZ_ST_PTR;
          end else begin
            victim_state <= `BZ_ST_COARSE;
            if ($urandom_range(0, 3) == 0) sharers[`BZ_SHARERS_VEC] = '1;
          end
          // pointers and spare bits that only a miscorrected entry holds
          if (odd_sharers && kind == 1 && $urandom_range(0, 1) == 0) begin
            sharers[`BZ_SHARERS_PTR1]   = sharers[`BZ_SHARERS_PTR0];
            sharers[`BZ_SHARERS_PTR1_V] = 1'b1;
          end
          if (odd_sharers) sharers[`BZ_SHARERS_W-1] = 1'($urandom_range(0, 1));
          victim_sharers <= sharers;
        end
      end
    end
  end

  // order gates, a message goes out at the earliest in the cycle after its predecessor
  function automatic bit rsp_free(int idx);
    if (order != ORD_DATA_FIRST || !v[idx].dirty) return 1'b1;
    return v[idx].beat_at[0] >= 0 && v[idx].beat_at[1] >= 0;
  endfunction

  function automatic bit beat_free(int idx, bit last);
    if (order == ORD_BEAT1_FIRST) return last || v[idx].beat_at[1] >= 0;
    if (order == ORD_DATA_AFTER) return v[idx].rsp_sent == v[idx].owed && v[idx].rsp_at >= 0;
    return 1'b1;
  endfunction

  task automatic run(int n, int rdy, int victim);
    rdy_pct = rdy;
    victim_pct = victim;
    stim_on = 1'b1;
    repeat (n) @(posedge clk);
    stim_on = 1'b0;
    rdy_pct = 100;
    repeat (400) @(posedge clk);
  endtask

  string test;
  initial begin
    cyc = 0;
    errors = 0;
    n_victim = 0;
    n_done = 0;
    n_dirty = 0;
    n_writes = 0;
    n_rel = 0;
    n_snoops = 0;
    max_lat = 0;
    n_beat1_first = 0;
    n_data_first = 0;
    n_data_after = 0;
    order = ORD_FREE;
    dirty_pct = 50;
    unique_only = 1'b0;
    stim_on = 1'b0;
    odd_sharers = 1'b0;
    n_equal_pointers = 0;
    n_spare_bits = 0;
    fence_min = 2;
    fence_max = 8;
    n_fenced = 0;
    credits_owed = `BZ_LINK_CREDIT_MAX;
    rdy_pct = 100;
    victim_pct = 0;
    for (int i = 0; i < RN; i++) v[i].busy = 1'b0;
    for (int l = 0; l < DBN; l++) line_used[l] = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "recall_random";
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    case (test)
      "recall_unloaded": run(2000, 100, 2);
      "recall_random": begin
        // some recalls wait long at the fence, as behind a WriteBack of their set
        fence_max = 200;
        run(30000, 60, 30);
        if (n_fenced == 0) fail("no entry held by the fence");
      end
      "recall_stall": begin
        // data-buffer lines nearly all taken by others
        for (int l = 1; l < DBN; l++) line_used[l] = 1'b1;
        run(10000, 30, 50);
        for (int l = 1; l < DBN; l++) line_used[l] = 1'b0;
        repeat (400) @(posedge clk);
      end
      "recall_beat_swap": begin
        order = ORD_BEAT1_FIRST;
        unique_only = 1'b1;
        dirty_pct = 100;
        run(5000, 70, 20);
        if (n_beat1_first != n_dirty)
          fail($sformatf("%0d of %0d lines had beat 1 first", n_beat1_first, n_dirty));
      end
      "recall_data_first": begin
        order = ORD_DATA_FIRST;
        unique_only = 1'b1;
        dirty_pct = 100;
        run(5000, 70, 20);
        if (n_data_first != n_dirty)
          fail($sformatf("%0d of %0d lines ahead of the response", n_data_first, n_dirty));
      end
      "recall_snoop_count": begin
        through_generator = 1'b1;
        odd_sharers = 1'b1;
        run(20000, 60, 30);
        $display("  %s: %0d victims with equal pointers, %0d with the spare sharer bit", test,
                 n_equal_pointers, n_spare_bits);
        if (n_equal_pointers == 0 || n_spare_bits == 0)
          fail("no victim with equal pointers or the spare bit");
      end
      "recall_data_after": begin
        order = ORD_DATA_AFTER;
        unique_only = 1'b1;
        dirty_pct = 100;
        run(5000, 70, 20);
        if (n_data_after != n_dirty)
          fail($sformatf("%0d of %0d lines after the response", n_data_after, n_dirty));
      end
      default: fail({"unknown test ", test});
    endcase
    for (int i = 0; i < RN; i++)
    if (v[i].busy) fail($sformatf("recall entry %0d never finished", i));
    for (int l = 0; l < DBN; l++)
    if (line_used[l]) fail($sformatf("data-buffer line %0d leaked", l));
    if (n_done != n_victim) fail($sformatf("%0d victims, %0d done", n_victim, n_done));
    if (n_writes != n_dirty) fail($sformatf("%0d dirty victims, %0d writes", n_dirty, n_writes));
    $display(
        "  %s: %0d victims (%0d dirty), %0d snoops, %0d writes, %0d releases, longest recall %0d cycles",
        test, n_victim, n_dirty, n_snoops, n_writes, n_rel, max_lat);
    $display("  %s: lines with beat 1 first %0d, data before the response %0d, after it %0d", test,
             n_beat1_first, n_data_first, n_data_after);
    $display("  %s: %0d victims cleared by the fence after %0d to %0d cycles", test, n_fenced, fence_min,
             fence_max);
    if (errors == 0 && n_victim > 0) $display("PASS %s", test);
    else $display("FAIL %s (%0d errors)", test, errors);
    $finish;
  end

endmodule
