// five surrendered write-back buffers of one agent, each line then miscorrected into its owner

// Agent 8 holds five modified lines Y0 to Y4 in five sets and sends a WriteBack of each, one on its
// reserved credit and four on shared credits, which the mesh holds. A ReadOnce of each line takes
// its write-back buffer (wbb = 1), so the home keeps one record for each of the five. Then X, Unique
// 8 in the set of Y and one tag bit away from it, is corrected into Unique 8 of Y, in every set. When
// the WriteBacks arrive, each must complete with Comp and no data and leave no entry of its line.
// The model stays in reset because it keeps X's entry. Nothing is relaxed.

localparam int WBBFIVE_LINES = 5;
localparam int WBBFIVE_SET0 = 32'h0E9;
localparam int WBBFIVE_SET_STRIDE = 71;
localparam int WBBFIVE_OWNER = 8;
localparam int WBBFIVE_INJECTOR = 42;
localparam int WBBFIVE_PROBE_READER = 2;
localparam int WBBFIVE_WAIT = 4000;

// Mesh delay of the WriteBacks, longer than the five ReadOnces and five corrections after them. The
// testbench mesh queues four requests of an agent, so the fifth WriteBack leaves agent 8 only when
// the first is delivered, and reaches the home one delay later.
localparam int WBBFIVE_HOLD = 5000;

typedef struct {
  int          set;
  int          tag_bit;
  logic [39:0] x;
  logic [39:0] y;
  logic [39:0] probe;
  int          reader;
  int          snoop_hid;
  bit          snooped;
  bit          wbb;
  longint      fixed_at;
  int          wb_txn;
  longint      wb_at;
  longint      send_data_at;
  longint      comp_at;
} wbbfive_line_t;

wbbfive_line_t wbbfive[WBBFIVE_LINES];
bit wbbfive_watch = 0;

// snoops, answers, WriteBacks and their responses at the home's ports
always @(posedge clk) begin
  if (rst_n && wbbfive_watch) begin
    for (int i = 0; i < WBBFIVE_LINES; i++) begin
      if (m_snp_valid && m_snp_flit[`BZ_SNP_LA] == wbbfive[i].y && int'(m_snp_flit[`BZ_SNP_TGT]) == WBBFIVE_OWNER &&
          !wbbfive[i].snooped) begin
        wbbfive[i].snooped   = 1;
        wbbfive[i].snoop_hid = int'(m_snp_flit[`BZ_SNP_HID]);
      end
      if (s_rsp_valid && s_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_SNP_RESP && int'(s_rsp_flit[`BZ_RSP_NODE]) == WBBFIVE_OWNER &&
          wbbfive[i].snooped && int'(s_rsp_flit[`BZ_RSP_HID]) == wbbfive[i].snoop_hid && s_rsp_flit[`BZ_RSP_WBB])
        wbbfive[i].wbb = 1;
      if (s_req_valid && int'(s_req_flit[`BZ_REQ_SRC]) == WBBFIVE_OWNER && s_req_flit[`BZ_REQ_OP] == `BZ_OP_WRITEBACK &&
          s_req_flit[`BZ_REQ_LA] == wbbfive[i].y && wbbfive[i].wb_at < 0) begin
        wbbfive[i].wb_at  = cycle;
        wbbfive[i].wb_txn = int'(s_req_flit[`BZ_REQ_TXN]);
      end
      if (m_rsp_valid && int'(m_rsp_flit[`BZ_RSP_NODE]) == WBBFIVE_OWNER && wbbfive[i].wb_at >= 0 &&
          int'(m_rsp_flit[`BZ_RSP_TXN]) == wbbfive[i].wb_txn) begin
        if (m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_SEND_DATA && wbbfive[i].send_data_at < 0) wbbfive[i].send_data_at = cycle;
        if (m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP && wbbfive[i].comp_at < 0) wbbfive[i].comp_at = cycle;
      end
    end
  end
end

task automatic wbbfive_wait_result(int a, logic [39:0] la, longint from, string what, output bit ok);
  ok = 1;
  while (!miscorder_done_since(a, la, from)) begin
    if (cycle - from > WBBFIVE_WAIT) begin
      tb_error($sformatf("%s: test setup: the request of agent %0d for %h not completed after %0d cycles", what, a, la,
                         WBBFIVE_WAIT));
      ok = 0;
      return;
    end
    @(posedge clk);
  end
endtask

// X and Y placed at agent 8, Y modified, and the five WriteBacks sent together
task automatic wbbfive_place(string what, output bit ok);
  longint from;
  for (int i = 0; i < WBBFIVE_LINES; i++) begin
    push(WBBFIVE_OWNER, CMD_RD_UNIQUE, wbbfive[i].x);
    push(WBBFIVE_OWNER, CMD_RD_UNIQUE, wbbfive[i].y);
  end
  for (int i = 0; i < WBBFIVE_LINES; i++) push(WBBFIVE_OWNER, CMD_STORE, wbbfive[i].y);

  // The reads announce more requests, so shared credits are granted. The wait keeps agent 8 busy,
  // because an idle agent gives its shared credits back.
  push(WBBFIVE_OWNER, CMD_WAIT, '0, 400);
  for (int i = 0; i < WBBFIVE_LINES; i++) push(WBBFIVE_OWNER, CMD_WRITEBACK, wbbfive[i].y);

  // the mesh holds the WriteBacks, which are sent after the wait
  from = cycle;
  while (cmd_q[WBBFIVE_OWNER].size() > WBBFIVE_LINES && cycle - from < WBBFIVE_WAIT) @(posedge clk);
  req_delay_extra[WBBFIVE_OWNER] = WBBFIVE_HOLD;
  ok = 0;
  while (!ok && cycle - from < 2 * WBBFIVE_WAIT) begin
    @(posedge clk);
    ok = 1;
    for (int i = 0; i < WBBFIVE_LINES; i++)
      if (!bz_tb_agent_pkg::models[WBBFIVE_OWNER].wbb_live.exists(wbbfive[i].y)) ok = 0;
  end
  if (!ok) begin
    tb_error($sformatf("%s: test setup: agent %0d did not send all five WriteBacks (%s)", what, WBBFIVE_OWNER,
                       bz_tb_agent_pkg::models[WBBFIVE_OWNER].describe()));
    return;
  end
  for (int i = 0; i < WBBFIVE_LINES; i++) begin
    int ways[$];
    tagdup_ways(wbbfive[i].set, wbbfive[i].x, ways);
    if (ways.size() != 1) begin
      tb_error($sformatf("%s: test setup: %0d entries of X%0d %h after the placement", what, ways.size(), i, wbbfive[i].x));
      ok = 0;
    end
    if (wbbfive[i].wb_at >= 0) begin
      tb_error($sformatf("%s: test setup: WriteBack of Y%0d at the home at %0d, before its buffer was taken", what, i,
                         wbbfive[i].wb_at));
      ok = 0;
    end
  end
endtask

// a ReadOnce of each line meets agent 8's write-back buffer, and no entry of the line is left
task automatic wbbfive_surrender(string what, output bit ok);
  longint from;
  from = cycle;
  for (int i = 0; i < WBBFIVE_LINES; i++) push(wbbfive[i].reader, CMD_RD_ONCE, wbbfive[i].y);
  ok = 1;
  for (int i = 0; i < WBBFIVE_LINES && ok; i++) wbbfive_wait_result(wbbfive[i].reader, wbbfive[i].y, from, what, ok);
  if (!ok) return;

  // a forwarded CompData can reach the reader before the SnpResp reaches the home
  while (cycle - from < WBBFIVE_WAIT) begin
    bit all;
    all = 1;
    for (int i = 0; i < WBBFIVE_LINES; i++) if (!wbbfive[i].wbb) all = 0;
    if (all) break;
    @(posedge clk);
  end
  repeat (20) @(posedge clk);
  for (int i = 0; i < WBBFIVE_LINES; i++) begin
    int ways[$];
    if (!wbbfive[i].wbb) begin
      tb_error($sformatf("%s: test setup: no snoop of Y%0d %h answered from agent %0d's write-back buffer", what, i,
                         wbbfive[i].y, WBBFIVE_OWNER));
      ok = 0;
    end
    expect_value(wbbfive[i].reader, last_value[wbbfive[i].y], $sformatf("%s: ReadOnce of Y%0d", what, i));
    tagdup_ways(wbbfive[i].set, wbbfive[i].y, ways);
    if (ways.size() != 0) begin
      tb_error($sformatf("%s: %s of Y%0d after the SnpFwdOnce that took the write-back buffer, expected no entry", what,
                         tagdup_entry_text(wbbfive[i].set, ways[0]), i));
      ok = 0;
    end
  end
endtask

// X's entry written with the check bits of one tag bit flipped, and corrected into Unique 8 of Y by
// a read of the set
task automatic wbbfive_miscorrect(int i, string what, output bit ok);
  logic [6:0] mask;
  logic [31:0] data;
  longint from;
  int ways[$];
  int way_x;
  string line_what;
  line_what = $sformatf("%s, line %0d (set %h, X %h, Y %h, tag bit %0d)", what, i, wbbfive[i].set, wbbfive[i].x,
                        wbbfive[i].y, wbbfive[i].tag_bit);
  mask = data_bit_mask(`BZ_SHARERS_W + `BZ_ST_W + wbbfive[i].tag_bit);
  apb_wr(12'h028, arm_value(mask));
  from = cycle;
  push(WBBFIVE_INJECTOR, CMD_RD_ONCE, wbbfive[i].x);
  wbbfive_wait_result(WBBFIVE_INJECTOR, wbbfive[i].x, from, line_what, ok);
  if (!ok) return;
  ok = 0;
  while (!ok && cycle - from < WBBFIVE_WAIT) begin
    apb_rd(12'h028, data);
    ok = !data[31];
  end
  if (!ok) begin
    tb_error($sformatf("%s: test setup: ECC_INJ still armed after the injecting ReadOnce", line_what));
    return;
  end
  tagdup_ways(wbbfive[i].set, wbbfive[i].x, ways);
  if (ways.size() != 1) begin
    tb_error($sformatf("%s: test setup: %0d entries of X after the injection", line_what, ways.size()));
    ok = 0;
    return;
  end
  way_x = ways[0];

  from = cycle;
  push(WBBFIVE_PROBE_READER, CMD_RD_ONCE, wbbfive[i].probe);
  wbbfive_wait_result(WBBFIVE_PROBE_READER, wbbfive[i].probe, from, line_what, ok);
  if (!ok) return;
  wbbfive[i].fixed_at = cycle;
  miscorder_expect_entries(wbbfive[i].set, wbbfive[i].x, wbbfive[i].y, way_x, `BZ_ST_UNIQUE,
                           miscorder_agents(WBBFIVE_OWNER), line_what);
  miscorder_expect_one_single(wbbfive[i].x, way_x, line_what);
endtask

// every WriteBack gets Comp and no SendData, agent 8 completes it without data, and no entry of its
// line is left
task automatic wbbfive_answers(string what);
  longint from;
  from = cycle;
  while (cycle - from < 2 * WBBFIVE_HOLD + WBBFIVE_WAIT) begin
    bit all;
    all = 1;
    for (int i = 0; i < WBBFIVE_LINES; i++)
      if (wbbfive[i].send_data_at < 0 && wbbfive[i].comp_at < 0) all = 0;
    if (all) break;
    @(posedge clk);
  end
  repeat (20) @(posedge clk);
  for (int i = 0; i < WBBFIVE_LINES; i++) begin
    result_t r;
    int ways[$];
    $display("[%0d] %s: Y%0d answered with wbb = %0d, set corrected by %0d, WriteBack at the home at %0d, SendData at %0d, Comp at %0d",
             cycle, what, i, wbbfive[i].wbb, wbbfive[i].fixed_at, wbbfive[i].wb_at, wbbfive[i].send_data_at,
             wbbfive[i].comp_at);
    if (wbbfive[i].wb_at < wbbfive[i].fixed_at)
      tb_error($sformatf("%s: scenario not reached: WriteBack of Y%0d at the home at %0d, before the correction of its set ended at %0d",
                         what, i, wbbfive[i].wb_at, wbbfive[i].fixed_at));
    if (wbbfive[i].send_data_at >= 0) begin
      tb_error($sformatf("%s: WriteBack of Y%0d %h (txn %0d) at the home at %0d, whose buffer a snoop took, got SendData at %0d, expected Comp and no data",
                         what, i, wbbfive[i].y, wbbfive[i].wb_txn, wbbfive[i].wb_at, wbbfive[i].send_data_at));
      continue;
    end
    if (wbbfive[i].comp_at < 0) begin
      tb_error($sformatf("%s: WriteBack of Y%0d %h (txn %0d) at the home at %0d got neither Comp nor SendData", what, i,
                         wbbfive[i].y, wbbfive[i].wb_txn, wbbfive[i].wb_at));
      continue;
    end
    r.op   = CMD_WAIT;
    r.data = 0;
    r.done = -1;
    for (int k = result_q[WBBFIVE_OWNER].size() - 1; k >= 0; k--)
      if (result_q[WBBFIVE_OWNER][k].la == wbbfive[i].y) begin
        r = result_q[WBBFIVE_OWNER][k];
        break;
      end
    if (r.op != CMD_WRITEBACK || r.data || r.done < wbbfive[i].comp_at)
      tb_error($sformatf("%s: agent %0d's last request of Y%0d is a %s completed at %0d with data %0d, expected its WriteBack completed by the Comp sent at %0d",
                         what, WBBFIVE_OWNER, i, cmd_name(r.op), r.done, r.data, wbbfive[i].comp_at));
    tagdup_ways(wbbfive[i].set, wbbfive[i].y, ways);
    if (ways.size() != 0)
      tb_error($sformatf("%s: %s of Y%0d after the WriteBack's Comp, expected the entry naming agent %0d owner written Invalid",
                         what, tagdup_entry_text(wbbfive[i].set, ways[0]), i, WBBFIVE_OWNER));
  end
endtask

// The rounds differ in their sets, tag bits and readers, and the second corrects the sets in the
// reverse order.
task automatic wbbfive_round(int round);
  int readers[WBBFIVE_LINES] = '{15, 14, 12, 13, 11};
  string what;
  bit ok;
  what = $sformatf("round %0d", round);
  foreach (wbbfive[i]) begin
    wbbfive[i].set          = (WBBFIVE_SET0 + (round * WBBFIVE_LINES + i) * WBBFIVE_SET_STRIDE) % SETS;
    wbbfive[i].tag_bit      = (i + round) % 4;
    wbbfive[i].x            = line_in_set(wbbfive[i].set, TAGDUP_KX);
    wbbfive[i].y            = line_in_set(wbbfive[i].set, TAGDUP_KX ^ (1 << wbbfive[i].tag_bit));
    wbbfive[i].probe        = line_in_set(wbbfive[i].set, TAGDUP_PROBE_K);
    wbbfive[i].reader       = readers[(i + round) % WBBFIVE_LINES];
    wbbfive[i].snoop_hid    = -1;
    wbbfive[i].snooped      = 0;
    wbbfive[i].wbb          = 0;
    wbbfive[i].fixed_at     = -1;
    wbbfive[i].wb_txn       = -1;
    wbbfive[i].wb_at        = -1;
    wbbfive[i].send_data_at = -1;
    wbbfive[i].comp_at      = -1;
    $display("[%0d] %s: line %0d in set %h, X %h, Y %h, tag bit %0d, reader %0d", cycle, what, i, wbbfive[i].set,
             wbbfive[i].x, wbbfive[i].y, wbbfive[i].tag_bit, wbbfive[i].reader);
  end
  wbbfive_watch = 1;

  wbbfive_place(what, ok);
  if (ok) wbbfive_surrender(what, ok);
  for (int k = 0; k < WBBFIVE_LINES && ok; k++)
    wbbfive_miscorrect(round % 2 == 0 ? k : WBBFIVE_LINES - 1 - k, what, ok);
  if (ok) begin
    $display("[%0d] %s: five buffers surrendered and five sets corrected", cycle, what);
    wbbfive_answers(what);
  end

  // agent 8 evicts X, which has no entry left, and the lines written back by the snoops are in memory
  req_delay_extra[WBBFIVE_OWNER] = 0;
  for (int i = 0; i < WBBFIVE_LINES; i++) push(WBBFIVE_OWNER, CMD_EVICT, wbbfive[i].x);
  wait_idle(TAGDUP_WAIT);
  wbbfive_watch = 0;
  for (int i = 0; i < WBBFIVE_LINES; i++)
    expect_memory(wbbfive[i].y, last_value[wbbfive[i].y], $sformatf("%s: Y%0d after its WriteBack", what, i));
  tagdup_audit(what);
  apb_wr(12'h040, 32'h0000_0003);
endtask

task automatic test_wbb_five_records();
  model_off = 1;
  max_outstanding = WBBFIVE_LINES;
  mem_lat_min = 20;
  mem_lat_max = 200;
  wait_home_ready();
  wait_idle();
  for (int c = 0; c < 6; c++) tagdup_link_base[c] = tagdup_link(c);
  for (int round = 0; round < 2; round++) wbbfive_round(round);
endtask

task automatic run_test_wbb_mutant(string name, output bit found);
  found = 1;
  case (name)
    "ecc_miscorrect_wbb_five_records": test_wbb_five_records();
    default: found = 0;
  endcase
endtask
