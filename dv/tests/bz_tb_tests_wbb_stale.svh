// a wbb = 1 answer that reaches the home after its WriteBack was looked up

// A double-bit error removes the owner's entry of Y, so its WriteBack completes with Comp, which the
// mesh holds back. Readers make Y SharedCoarse with the owner's group marked, and a ReadUnique of
// another group sends SnpInv to the owner, which answers it from its write-back buffer. The record of
// that answer must be dropped by the owner's next request of Y, so that its next WriteBack gets
// SendData. The model stays in reset. From the WriteBack to the end of the owner's ReadUnique the
// scoreboard errors, and in a round that misses the scenario also the agent errors, are printed,
// counted and taken back as the loss of coherence that the double-bit error allows. The round's own
// checks, completion, credits and everything from the owner's store on are never relaxed.

localparam int WBSTALE_SET0 = 32'h1E9;
localparam int WBSTALE_SET_STRIDE = 41;
localparam int WBSTALE_K = 6;
localparam int WBSTALE_EVENT_WAIT = 6000;
// below the watchdog of the testbench top, so that a release that fails is seen as a hang
localparam int WBSTALE_HOLD = 12000;
// response channel of the mesh model
localparam int WBSTALE_RSP_CHANNEL = 1;

typedef struct {
  longint at;
  int     op;
  int     target;
  int     hid;
  longint answered;
  bit     wbb;
  bit     kept;
  bit     data_home;
  bit     fwded;
} wbstale_snoop_t;

typedef struct {
  longint at;
  int     op;
  int     txn;
  int     hid;
} wbstale_msg_t;

typedef struct {
  longint       at;
  int           op;
  int           hid;
  int           beat;
  logic [255:0] data;
} wbstale_beat_t;

// events of the line and its owner at the ports
bit             wbstale_watch = 0;
logic [39:0]    wbstale_line = '0;
int             wbstale_owner = 0;
wbstale_snoop_t wbstale_snoops[$];
wbstale_msg_t   wbstale_reqs[$];
wbstale_msg_t   wbstale_sent[$];
wbstale_msg_t   wbstale_got[$];
wbstale_beat_t  wbstale_beats[$];

always @(posedge clk) begin
  if (rst_n && wbstale_watch) begin
    if (m_snp_valid && m_snp_flit[`BZ_SNP_LA] == wbstale_line) begin
      wbstale_snoop_t s;
      s.at        = cycle;
      s.op        = int'(m_snp_flit[`BZ_SNP_OP]);
      s.target    = int'(m_snp_flit[`BZ_SNP_TGT]);
      s.hid       = int'(m_snp_flit[`BZ_SNP_HID]);
      s.answered  = -1;
      s.wbb       = 0;
      s.kept      = 0;
      s.data_home = 0;
      s.fwded     = 0;
      wbstale_snoops.push_back(s);
    end
    if (s_rsp_valid && s_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_SNP_RESP) begin
      foreach (wbstale_snoops[i]) begin
        if (wbstale_snoops[i].answered < 0 && wbstale_snoops[i].target == int'(s_rsp_flit[`BZ_RSP_NODE]) &&
            wbstale_snoops[i].hid == int'(s_rsp_flit[`BZ_RSP_HID])) begin
          wbstale_snoops[i].answered  = cycle;
          wbstale_snoops[i].wbb       = s_rsp_flit[`BZ_RSP_WBB];
          wbstale_snoops[i].kept      = s_rsp_flit[`BZ_RSP_KEPT];
          wbstale_snoops[i].data_home = s_rsp_flit[`BZ_RSP_DATA_HOME];
          wbstale_snoops[i].fwded     = s_rsp_flit[`BZ_RSP_FWDED];
          break;
        end
      end
    end
    if (s_req_valid && int'(s_req_flit[`BZ_REQ_SRC]) == wbstale_owner && s_req_flit[`BZ_REQ_LA] == wbstale_line)
      wbstale_reqs.push_back('{cycle, int'(s_req_flit[`BZ_REQ_OP]), int'(s_req_flit[`BZ_REQ_TXN]), -1});
    if (m_rsp_valid && int'(m_rsp_flit[`BZ_RSP_NODE]) == wbstale_owner &&
        (m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP || m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_SEND_DATA))
      wbstale_sent.push_back('{cycle, int'(m_rsp_flit[`BZ_RSP_OP]), int'(m_rsp_flit[`BZ_RSP_TXN]),
                               int'(m_rsp_flit[`BZ_RSP_HID])});
    if (agent_rsp_in_valid[wbstale_owner] &&
        (agent_rsp_in_flit[wbstale_owner][`BZ_RSP_OP] == `BZ_RSP_COMP ||
         agent_rsp_in_flit[wbstale_owner][`BZ_RSP_OP] == `BZ_RSP_SEND_DATA))
      wbstale_got.push_back('{cycle, int'(agent_rsp_in_flit[wbstale_owner][`BZ_RSP_OP]),
                              int'(agent_rsp_in_flit[wbstale_owner][`BZ_RSP_TXN]),
                              int'(agent_rsp_in_flit[wbstale_owner][`BZ_RSP_HID])});
    if (s_dat_valid && int'(s_dat_flit[`BZ_DAT_NODE]) == wbstale_owner &&
        (s_dat_flit[`BZ_DAT_OP] == `BZ_DAT_SNP_DATA || s_dat_flit[`BZ_DAT_OP] == `BZ_DAT_WB_DATA))
      wbstale_beats.push_back('{cycle, int'(s_dat_flit[`BZ_DAT_OP]), int'(s_dat_flit[`BZ_DAT_HID]),
                                int'(s_dat_flit[`BZ_DAT_BEAT]), s_dat_flit[`BZ_DAT_DATA]});
  end
end

// errors of the round's own checks, kept when the traffic's errors are taken back
int wbstale_kept = 0;

function automatic void wbstale_fail(string msg);
  wbstale_kept++;
  tb_error(msg);
endfunction

task automatic wbstale_expect_reg(logic [11:0] addr, logic [31:0] value, string what);
  logic [31:0] data;
  apb_rd(addr, data);
  if (data != value) wbstale_fail($sformatf("%s: register %h reads %h, expected %h", what, addr, data, value));
endtask

// index of the owner's nth request of the line with the opcode, -1 if none
function automatic int wbstale_req(int opcode, int nth);
  int seen;
  seen = 0;
  foreach (wbstale_reqs[i]) begin
    if (wbstale_reqs[i].op != opcode) continue;
    if (seen == nth) return i;
    seen++;
  end
  return -1;
endfunction

// first Comp or SendData of a txn from a cycle on, sent by the home or delivered to the owner
function automatic int wbstale_sent_for(int txn, longint from);
  foreach (wbstale_sent[i]) if (wbstale_sent[i].txn == txn && wbstale_sent[i].at >= from) return i;
  return -1;
endfunction

function automatic int wbstale_got_for(int txn, longint from);
  foreach (wbstale_got[i]) if (wbstale_got[i].txn == txn && wbstale_got[i].at >= from) return i;
  return -1;
endfunction

// both beats of the owner's data flit with the opcode and HID, from a cycle on
function automatic bit wbstale_line_data(int op, int hid, longint from, output logic [511:0] value);
  bit seen[2];
  seen[0] = 0;
  seen[1] = 0;
  value = '0;
  foreach (wbstale_beats[i]) begin
    if (wbstale_beats[i].op != op || wbstale_beats[i].hid != hid || wbstale_beats[i].at < from ||
        seen[wbstale_beats[i].beat])
      continue;
    value[256*wbstale_beats[i].beat+:256] = wbstale_beats[i].data;
    seen[wbstale_beats[i].beat] = 1;
  end
  return seen[0] && seen[1];
endfunction

function automatic string wbstale_rsp_name(int index);
  if (index < 0) return "no response";
  if (wbstale_sent[index].op == int'(`BZ_RSP_COMP)) return "Comp";
  return "SendData";
endfunction

// the owner's snoops of the line sent after a cycle
function automatic int wbstale_owner_snoop(longint after);
  foreach (wbstale_snoops[i])
    if (wbstale_snoops[i].target == wbstale_owner && wbstale_snoops[i].at > after) return i;
  return -1;
endfunction

function automatic string wbstale_snoop_text();
  string text;
  text = "";
  foreach (wbstale_snoops[i])
    text = {text, $sformatf(" [op %0d to %0d hid %0d at %0d, answered %0d wbb %0d]", wbstale_snoops[i].op,
                            wbstale_snoops[i].target, wbstale_snoops[i].hid, wbstale_snoops[i].at,
                            wbstale_snoops[i].answered, wbstale_snoops[i].wbb)};
  return text;
endfunction

// the owner's answers with wbb = 1 seen at the response port
function automatic int wbstale_wbb_answers();
  int count;
  count = 0;
  foreach (wbstale_snoops[i])
    if (wbstale_snoops[i].target == wbstale_owner && wbstale_snoops[i].answered >= 0 && wbstale_snoops[i].wbb) count++;
  return count;
endfunction

// completion of an agent's request of the line from a cycle on, -1 if none
function automatic longint wbstale_done_at(int a, logic [39:0] la, cmd_op_e cmd, longint from);
  for (int i = result_q[a].size() - 1; i >= 0; i--)
    if (result_q[a][i].la == la && result_q[a][i].op == cmd && result_q[a][i].done >= from) return result_q[a][i].done;
  return -1;
endfunction

task automatic wbstale_wait(int agents[$], logic [39:0] la, cmd_op_e cmd, longint from, string what, output bit ok);
  ok = 1;
  foreach (agents[i]) begin
    while (wbstale_done_at(agents[i], la, cmd, from) < 0) begin
      if (cycle - from > WBSTALE_EVENT_WAIT) begin
        wbstale_fail($sformatf("%s: the %s of agent %0d for %h not completed %0d cycles after %0d", what, cmd_name(cmd),
                               agents[i], la, WBSTALE_EVENT_WAIT, from));
        ok = 0;
        return;
      end
      @(posedge clk);
    end
  end
endtask

// Responses to the agent still held in the mesh are made due at once, in their order.
function automatic int wbstale_release(int a);
  int released;
  released = 0;
  for (int i = 0; i < u_mesh.out_q[WBSTALE_RSP_CHANNEL][a].size(); i++) begin
    if (u_mesh.out_q[WBSTALE_RSP_CHANNEL][a][i].due > cycle) begin
      u_mesh.out_q[WBSTALE_RSP_CHANNEL][a][i].due = cycle;
      released++;
    end
  end
  return released;
endfunction

// the filter entry of Y in its set, with its state and holders, -1 as way when there is none
function automatic void wbstale_entry(int set, logic [39:0] y, output int way, output int st, output logic [N-1:0] holders,
                                      output logic [`BZ_SHARERS_W-1:0] sharers, output logic [6:0] flipped);
  int ways[$];
  logic [`BZ_ROW_W-1:0] row;
  logic [`BZ_ENT_DATA_W-1:0] d;
  logic [`BZ_ECC_W-1:0] check;
  way     = -1;
  st      = 0;
  holders = '0;
  sharers = '0;
  flipped = '0;
  tagdup_ways(set, y, ways);
  if (ways.size() != 1) return;
  way     = ways[0];
  row     = filter_row(set);
  d       = row[`BZ_ENT_W*way+:`BZ_ENT_DATA_W];
  check   = row[`BZ_ENT_W*way+`BZ_ENT_DATA_W+:`BZ_ECC_W];
  st      = int'(d[`BZ_SHARERS_W+:`BZ_ST_W]);
  sharers = d[`BZ_SHARERS_W-1:0];
  holders = entry_holders(d[`BZ_SHARERS_W+`BZ_ST_W-1:0]);
  flipped = check ^ entry_check_bits(d);
endfunction

int wbstale_reached = 0;
int wbstale_answers = 0;
int wbstale_relaxed_tb = 0;
int wbstale_relaxed_sb = 0;
string wbstale_missed = "";

// One round on a fresh set. The injection is made by the owner's allocating ReadUnique (variant 0)
// or by another agent's ReadOnce that hits the entry and is forwarded to the owner (variant 1).
task automatic wbstale_round(int round, int owner, int mates[$], int others[$], int requester, int injector, int reader,
                             int variant, logic [6:0] mask);
  logic [39:0] y;
  logic [511:0] first_value;
  logic [511:0] final_value;
  logic [511:0] value;
  logic [N-1:0] holders;
  logic [`BZ_SHARERS_W-1:0] sharers;
  logic [6:0] flipped;
  int readers[$];
  int set;
  int way;
  int way_y;
  int st;
  int wb;
  int wb_sent;
  int wb_got;
  int ru;
  int final_wb;
  int final_sent;
  int inv;
  int released;
  int answers;
  int tb_before;
  int sb_before;
  int kept_before;
  int tb_raised;
  int sb_raised;
  bit reached;
  bit ok;
  longint from;
  longint ru_from;
  logic [N-1:0] only_owner;
  result_t r;
  string names;
  string what;

  set = (WBSTALE_SET0 + round * WBSTALE_SET_STRIDE) % SETS;
  y   = line_in_set(set, WBSTALE_K);
  readers = {mates, others};
  for (int i = readers.size() - 1; i > 0; i--) begin
    int j;
    int swap;
    j = int'(rnd(i + 1));
    swap = readers[i];
    readers[i] = readers[j];
    readers[j] = swap;
  end
  names = $sformatf("%0d", readers[0]);
  for (int i = 1; i < readers.size(); i++) names = {names, $sformatf(" %0d", readers[i])};
  what = $sformatf("round %0d (set %h, Y %h, owner %0d, readers %s, ReadUnique by %0d, injection by %0d with mask %h, final reader %0d)",
                   round, set, y, owner, names, requester, variant == 0 ? owner : injector, mask, reader);
  $display("[%0d] %s", cycle, what);

  // Y modified at the owner, with the double-bit error in its entry
  if (variant == 0) apb_wr(12'h028, arm_value(mask));
  op(owner, CMD_RD_UNIQUE, y);
  op(owner, CMD_STORE, y);
  if (variant == 1) begin
    apb_wr(12'h028, arm_value(mask));
    op(injector, CMD_RD_ONCE, y);
  end
  first_value = last_value[y];
  wbstale_expect_reg(12'h028, {25'd0, mask}, {what, ", ECC_INJ after the injecting lookup"});
  wbstale_expect_reg(12'h020, 32'h0, {what, ", ECC_COUNT before the WriteBack"});
  wbstale_entry(set, y, way_y, st, holders, sharers, flipped);
  only_owner = '0;
  only_owner[owner] = 1'b1;
  if (way_y < 0 || st != int'(`BZ_ST_UNIQUE) || holders != only_owner || flipped != mask) begin
    wbstale_fail($sformatf("%s: test setup: Y in way %0d state %0d holders %h with check bits %h flipped, expected Unique %0d with %h flipped",
                           what, way_y, st, holders, flipped, owner, mask));
    return;
  end

  // the WriteBack, looked up as a miss, with its Comp held in the mesh
  tb_before   = tb_errors;
  sb_before   = bz_tb_sb_pkg::sb_errors;
  kept_before = wbstale_kept;
  wbstale_snoops.delete();
  wbstale_reqs.delete();
  wbstale_sent.delete();
  wbstale_got.delete();
  wbstale_beats.delete();
  wbstale_line  = y;
  wbstale_owner = owner;
  wbstale_watch = 1;
  from = cycle;
  u_mesh.rsp_hold[owner] = WBSTALE_HOLD;
  push(owner, CMD_WRITEBACK, y);
  wb = -1;
  wb_sent = -1;
  while (wb_sent < 0 && cycle - from < WBSTALE_EVENT_WAIT) begin
    @(posedge clk);
    wb = wbstale_req(int'(`BZ_OP_WRITEBACK), 0);
    if (wb >= 0) wb_sent = wbstale_sent_for(wbstale_reqs[wb].txn, wbstale_reqs[wb].at);
  end
  ok = wb_sent >= 0;
  if (!ok) wbstale_fail($sformatf("%s: no Comp or SendData for the WriteBack within %0d cycles", what, WBSTALE_EVENT_WAIT));
  if (ok && wbstale_sent[wb_sent].op != int'(`BZ_RSP_COMP))
    wbstale_fail($sformatf("%s: WriteBack of Y whose entry had a double-bit error got SendData at %0d, expected Comp because its lookup finds Y Invalid",
                           what, wbstale_sent[wb_sent].at));
  if (ok) begin
    logic [31:0] data;
    wbstale_expect_reg(12'h020, 32'h0001_0000, {what, ", ECC_COUNT after the WriteBack"});
    wbstale_expect_reg(12'h024, {1'b1, 6'd0, 1'b1, 4'd0, 4'(way_y), 4'd0, set_of(y)}, {what, ", ECC_LAST after the WriteBack"});
    apb_rd(12'h040, data);
    if (data[1:0] != 2'b10) wbstale_fail($sformatf("%s: INT_STATUS %h, expected ECC_DBE alone of the ECC bits", what, data));
    apb_wr(12'h020, 32'h0);
    apb_wr(12'h024, 32'h0);
    apb_wr(12'h040, 32'h0000_0003);
    wbstale_entry(set, y, way, st, holders, sharers, flipped);
    if (way >= 0) wbstale_fail($sformatf("%s: Y still in way %0d state %0d after the WriteBack's lookup", what, way, st));

    // the agent keeps its write-back buffer while the Comp is in the mesh
    if (wbstale_got_for(wbstale_reqs[wb].txn, wbstale_reqs[wb].at) < 0 &&
        !bz_tb_agent_pkg::models[owner].wbb_live.exists(y))
      wbstale_fail($sformatf("%s: agent %0d dropped its write-back buffer of Y before its WriteBack completed", what, owner));
  end

  // readers make Y SharedCoarse with the owner's group, then a ReadUnique of another group
  if (ok) begin
    from = cycle;
    foreach (readers[i]) begin
      if (i > 0) push(readers[i], CMD_WAIT, y, 3 * i);
      push(readers[i], CMD_RD_SHARED, y);
    end
    wbstale_wait(readers, y, CMD_RD_SHARED, from, what, ok);
  end
  if (ok) begin
    wbstale_entry(set, y, way, st, holders, sharers, flipped);
    if (way < 0 || st != int'(`BZ_ST_COARSE) || !sharers[owner/4]) begin
      wbstale_fail($sformatf("%s: test setup: Y in way %0d state %0d sharers %h after the reads, expected SharedCoarse with group %0d",
                             what, way, st, sharers, owner / 4));
      ok = 0;
    end
  end
  if (ok) begin
    from = cycle;
    push(requester, CMD_RD_UNIQUE, y);
    wbstale_wait('{requester}, y, CMD_RD_UNIQUE, from, what, ok);
  end

  // the Comp released, then the owner's ReadUnique, the end of what the double-bit error excuses
  released = wbstale_release(owner);
  u_mesh.rsp_hold[owner] = 0;
  ru_from = cycle;
  push(owner, CMD_RD_UNIQUE, y);
  wbstale_wait('{owner}, y, CMD_RD_UNIQUE, ru_from, what, ok);
  wb_got = wb >= 0 ? wbstale_got_for(wbstale_reqs[wb].txn, wbstale_reqs[wb].at) : -1;
  inv = wb_sent >= 0 ? wbstale_owner_snoop(wbstale_sent[wb_sent].at) : -1;
  ru = wbstale_req(int'(`BZ_OP_RD_UNIQUE), 0);
  answers = wbstale_wbb_answers();
  reached = wb_sent >= 0 && wbstale_sent[wb_sent].op == int'(`BZ_RSP_COMP) && inv >= 0 && wbstale_snoops[inv].wbb &&
      wbstale_snoops[inv].answered >= 0 && wb_got >= 0 && wbstale_snoops[inv].answered < wbstale_got[wb_got].at &&
      ru >= 0 && wbstale_reqs[ru].at > wbstale_snoops[inv].answered;

  // the answer from the buffer, as the write-back buffer rule gives it
  if (inv >= 0 && wbstale_snoops[inv].wbb) begin
    if (wbstale_snoops[inv].op != int'(`BZ_SNP_INV) || wbstale_snoops[inv].kept || !wbstale_snoops[inv].data_home ||
        wbstale_snoops[inv].fwded)
      wbstale_fail($sformatf("%s: snoop op %0d answered from the buffer with kept %0d data_home %0d fwded %0d, expected SnpInv with 0, 1, 0",
                             what, wbstale_snoops[inv].op, wbstale_snoops[inv].kept, wbstale_snoops[inv].data_home,
                             wbstale_snoops[inv].fwded));
    if (!wbstale_line_data(int'(`BZ_DAT_SNP_DATA), wbstale_snoops[inv].hid, wbstale_snoops[inv].at, value) ||
        value != first_value)
      wbstale_fail($sformatf("%s: SnpData of the buffer with HID %0d carries %h, expected the written-back %h", what,
                             wbstale_snoops[inv].hid, value[63:0], first_value[63:0]));
  end
  if (inv >= 0 && !wbstale_snoops[inv].wbb && wbstale_snoops[inv].answered >= 0 && wb_got >= 0 &&
      wbstale_snoops[inv].answered < wbstale_got[wb_got].at)
    wbstale_fail($sformatf("%s: agent %0d answered snoop op %0d of Y with wbb = 0 at %0d before its WriteBack's Comp arrived at %0d, so it did not keep its buffer",
                           what, owner, wbstale_snoops[inv].op, wbstale_snoops[inv].answered, wbstale_got[wb_got].at));

  // relaxed: scoreboard errors, and agent errors where the buffer's data was simply dropped
  tb_raised = tb_errors - tb_before - (wbstale_kept - kept_before);
  sb_raised = int'(bz_tb_sb_pkg::sb_errors) - sb_before;
  bz_tb_sb_pkg::sb_errors = sb_before;
  wbstale_relaxed_sb += sb_raised;
  if (!reached) begin
    tb_errors = tb_before + (wbstale_kept - kept_before);
    wbstale_relaxed_tb += tb_raised;
  end
  if (reached)
    $display("[%0d] round %0d: %0d agent errors and %0d scoreboard errors up to the owner's ReadUnique, the scoreboard errors relaxed",
             cycle, round, tb_raised, sb_raised);
  else
    $display("[%0d] round %0d: %0d agent errors and %0d scoreboard errors up to the owner's ReadUnique, both relaxed", cycle,
             round, tb_raised, sb_raised);

  // never relaxed: a new value written back with SendData and read from memory
  push(owner, CMD_STORE, y);
  push(owner, CMD_WRITEBACK, y);
  wait_idle(TAGDUP_WAIT);
  final_value = last_value[y];
  final_wb = wbstale_req(int'(`BZ_OP_WRITEBACK), 1);
  final_sent = final_wb >= 0 ? wbstale_sent_for(wbstale_reqs[final_wb].txn, wbstale_reqs[final_wb].at) : -1;
  if (final_value == first_value) wbstale_fail($sformatf("%s: test setup: the owner's store left Y unchanged", what));
  if (final_sent < 0 || wbstale_sent[final_sent].op != int'(`BZ_RSP_SEND_DATA))
    wbstale_fail($sformatf("%s: owner %0d wrote Y back after its ReadUnique at %0d, which followed its wbb = 1 answer at %0d; expected SendData, seen %s at %0d",
                           what, owner, ru >= 0 ? wbstale_reqs[ru].at : -1, inv >= 0 ? wbstale_snoops[inv].answered : -1,
                           wbstale_rsp_name(final_sent), final_sent < 0 ? -1 : wbstale_sent[final_sent].at));
  else if (!wbstale_line_data(int'(`BZ_DAT_WB_DATA), wbstale_sent[final_sent].hid, wbstale_sent[final_sent].at, value) ||
           value != final_value)
    wbstale_fail($sformatf("%s: WbData with HID %0d carries %h, expected the stored %h", what, wbstale_sent[final_sent].hid,
                           value[63:0], final_value[63:0]));
  r = last_result(owner);
  if (r.op != CMD_WRITEBACK || r.la != y || !r.data)
    wbstale_fail($sformatf("%s: the owner's last WriteBack of Y completed with data %0d, expected SendData", what, r.data));
  value = mem_line(y);
  if (value != final_value)
    wbstale_fail($sformatf("%s: memory holds %h for Y after the WriteBack, expected %h", what, value[63:0],
                           final_value[63:0]));
  op(reader, CMD_RD_SHARED, y);
  r = last_result(reader);
  if (r.op != CMD_RD_SHARED || !r.data || r.grant != `BZ_GRANT_E || r.value != final_value)
    wbstale_fail($sformatf("%s: agent %0d read %h with grant %0d after the WriteBack, expected %h in E", what, reader,
                           r.value[63:0], r.grant, final_value[63:0]));
  expect_io_line(y, final_value, {what, ", I/O read after the WriteBack"});
  wbstale_expect_reg(12'h020, 32'h0, {what, ", ECC_COUNT at the end of the round"});
  wbstale_watch = 0;

  if (reached) wbstale_reached++;
  else begin
    wbstale_missed = {wbstale_missed, $sformatf(" %0d", round)};
    $display("[%0d] round %0d: scenario not reached", cycle, round);
  end
  wbstale_answers += answers;
  $display("[%0d] round %0d: WriteBack %s sent %0d and delivered %0d, %0d held responses released, %0d wbb = 1 answers of the owner, owner's ReadUnique at %0d, final WriteBack %s at %0d, snoops of Y:%s",
           cycle, round, wbstale_rsp_name(wb_sent), wb_sent < 0 ? -1 : wbstale_sent[wb_sent].at,
           wb_got < 0 ? -1 : wbstale_got[wb_got].at, released, answers, ru < 0 ? -1 : wbstale_reqs[ru].at,
           wbstale_rsp_name(final_sent), final_sent < 0 ? -1 : wbstale_sent[final_sent].at, wbstale_snoop_text());

  // never relaxed: credits and memory accesses
  tagdup_audit(what);
  u_mesh.rsp_hold[owner] = 0;
endtask

function automatic string wbstale_missed_text();
  if (wbstale_missed == "") return "";
  return {" (not reached in rounds", wbstale_missed, ")"};
endfunction

// Each round takes an owner from another group, and its readers, requester, injector and final reader
// from groups at fixed distances from the owner's.
task automatic test_wbb_record_stale(int rounds);
  int groups[16];
  model_off   = 1;
  mem_lat_min = 20;
  mem_lat_max = 200;
  wait_home_ready();
  wait_idle();
  for (int c = 0; c < 6; c++) tagdup_link_base[c] = tagdup_link(c);
  tagdup_audit("before the first round");
  foreach (groups[g]) groups[g] = g;
  for (int i = 15; i > 0; i--) begin
    int j;
    int swap;
    j = int'(rnd(i + 1));
    swap = groups[i];
    groups[i] = groups[j];
    groups[j] = swap;
  end
  for (int round = 0; round < rounds; round++) begin
    int g;
    int owner;
    int mates[$];
    int picked[$];
    int others[$];
    int low;
    logic [6:0] mask;
    g = groups[round % 16];
    owner = 4 * g + int'(rnd(4));
    for (int k = 0; k < 4; k++) if (4 * g + k != owner) mates.push_back(4 * g + k);
    for (int i = 2; i > 0; i--) begin
      int j;
      int swap;
      j = int'(rnd(i + 1));
      swap = mates[i];
      mates[i] = mates[j];
      mates[j] = swap;
    end
    for (int k = 0; k < 1 + round % 3; k++) picked.push_back(mates[k]);
    others.push_back(4 * ((g + 5) % 16) + int'(rnd(4)));
    others.push_back(4 * ((g + 10) % 16) + int'(rnd(4)));
    low  = int'(rnd(7));
    mask = 7'(1 << low) | 7'(1 << ((low + 1 + int'(rnd(6))) % 7));
    wbstale_round(round, owner, picked, others, 4 * ((g + 7) % 16) + int'(rnd(4)), 4 * ((g + 13) % 16) + int'(rnd(4)),
                  4 * ((g + 3) % 16) + int'(rnd(4)), round % 2, mask);
  end
  $display("wbb record after a late answer: %0d rounds, %0d reached the late wbb = 1 answer%s, %0d wbb = 1 answers of the owners; %0d agent and %0d scoreboard errors relaxed",
           rounds, wbstale_reached, wbstale_missed_text(),
           wbstale_answers, wbstale_relaxed_tb, wbstale_relaxed_sb);
  if (wbstale_reached == 0) tb_error("no round reached a wbb = 1 answer after its WriteBack's lookup");
endtask

// one call of the test task, because each call is inlined into the group's coroutine
task automatic run_test_wbb_stale(string name, output bit found);
  found = 1;
  case (name)
    "wbb_record_stale": test_wbb_record_stale(6);
    default: found = 0;
  endcase
endtask
