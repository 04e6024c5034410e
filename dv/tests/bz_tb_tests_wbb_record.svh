// write-backs held in the mesh while snoops of their lines take the write-back buffers

// One agent holds five lines in M and sends their WriteBacks on its reserved credit and four shared
// credits. The mesh holds the WriteBacks back, four in its queue and the fifth at the agent's link,
// while requests of other agents snoop each line, so that every snoop meets a write-back buffer and
// every WriteBack must complete with Comp and no data. In the again rounds the agent then takes each
// line back, by ReadUnique or by ReadShared, Evict and ReadUnique, stores and writes it back, and
// that WriteBack must get SendData and bring its data to memory. The reference model and the
// scoreboard run throughout and nothing is relaxed.

localparam int WBB_RECORD_LINES = 5;
localparam int WBB_RECORD_BASE = 32'h3000;
localparam int WBB_RECORD_VICTIM_SET0 = 32'h9A1;
localparam int WBB_RECORD_VICTIM_STRIDE = 13;
localparam int WBB_RECORD_MISS_K = 16;
// cycles between the last store and the first WriteBack, in which the shared credits are granted
localparam int WBB_RECORD_GATE = 400;
localparam int WBB_RECORD_EVENT_WAIT = 6000;
localparam int WBB_RECORD_WAIT = 18000;
localparam int WBB_RECORD_IO_ID = 6;

// snoop that meets the write-back buffer of a line
localparam int WBB_RECORD_FWD_UNIQUE = 0;
localparam int WBB_RECORD_FWD_SHARED = 1;
localparam int WBB_RECORD_FWD_ONCE = 2;
localparam int WBB_RECORD_IO_WRITE = 3;
localparam int WBB_RECORD_RECALL = 4;

// roles in the agent list of a round
localparam int WBB_RECORD_OWNER = 0;
localparam int WBB_RECORD_RU = 1;
localparam int WBB_RECORD_RS = 2;
localparam int WBB_RECORD_RO = 3;
localparam int WBB_RECORD_ATOMIC = 4;
localparam int WBB_RECORD_MISS = 5;
localparam int WBB_RECORD_READER = 6;
localparam int WBB_RECORD_ROLES = 7;

typedef struct {
  logic [39:0] la;
  int          txn;
  bit          shared;
  longint      sent;
  longint      arrived;
  int          answer;
  longint      answered;
} wbb_record_wb_t;

typedef struct {
  logic [39:0] la;
  int          op;
  int          hid;
  longint      at;
  longint      answered;
  bit          wbb;
  bit          data_home;
  bit          fwded;
} wbb_record_snoop_t;

// the owner's WriteBacks and the snoops sent to it, at the ports
int                wbb_record_owner = -1;
wbb_record_wb_t    wbb_record_wbs[$];
wbb_record_snoop_t wbb_record_snoops[$];

always @(posedge clk) begin
  if (!rst_n) begin
    wbb_record_wbs.delete();
    wbb_record_snoops.delete();
  end else if (wbb_record_owner >= 0) begin
    int a;
    a = wbb_record_owner;

    // WriteBack leaving the agent, reaching the home and answered at the agent
    if (agent_req_valid[a] && agent_req_ready[a] && agent_req_flit[a][`BZ_REQ_OP] == `BZ_OP_WRITEBACK) begin
      wbb_record_wb_t w;
      w.la       = agent_req_flit[a][`BZ_REQ_LA];
      w.txn      = int'(agent_req_flit[a][`BZ_REQ_TXN]);
      w.shared   = agent_req_flit[a][`BZ_REQ_SHARED];
      w.sent     = cycle;
      w.arrived  = -1;
      w.answer   = -1;
      w.answered = -1;
      wbb_record_wbs.push_back(w);
    end
    if (s_req_valid && int'(s_req_flit[`BZ_REQ_SRC]) == a && s_req_flit[`BZ_REQ_OP] == `BZ_OP_WRITEBACK) begin
      foreach (wbb_record_wbs[i]) begin
        if (wbb_record_wbs[i].arrived < 0 && wbb_record_wbs[i].la == s_req_flit[`BZ_REQ_LA] &&
            wbb_record_wbs[i].txn == int'(s_req_flit[`BZ_REQ_TXN])) begin
          wbb_record_wbs[i].arrived = cycle;
          break;
        end
      end
    end
    if (agent_rsp_in_valid[a] && (agent_rsp_in_flit[a][`BZ_RSP_OP] == `BZ_RSP_COMP ||
                                  agent_rsp_in_flit[a][`BZ_RSP_OP] == `BZ_RSP_SEND_DATA)) begin
      foreach (wbb_record_wbs[i]) begin
        if (wbb_record_wbs[i].answer < 0 && wbb_record_wbs[i].txn == int'(agent_rsp_in_flit[a][`BZ_RSP_TXN])) begin
          wbb_record_wbs[i].answer   = int'(agent_rsp_in_flit[a][`BZ_RSP_OP]);
          wbb_record_wbs[i].answered = cycle;
          break;
        end
      end
    end

    // snoops to the owner and its answers
    if (m_snp_valid && int'(m_snp_flit[`BZ_SNP_TGT]) == a) begin
      wbb_record_snoop_t s;
      s.la        = m_snp_flit[`BZ_SNP_LA];
      s.op        = int'(m_snp_flit[`BZ_SNP_OP]);
      s.hid       = int'(m_snp_flit[`BZ_SNP_HID]);
      s.at        = cycle;
      s.answered  = -1;
      s.wbb       = 0;
      s.data_home = 0;
      s.fwded     = 0;
      wbb_record_snoops.push_back(s);
    end
    if (s_rsp_valid && s_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_SNP_RESP && int'(s_rsp_flit[`BZ_RSP_NODE]) == a) begin
      foreach (wbb_record_snoops[i]) begin
        if (wbb_record_snoops[i].answered < 0 && wbb_record_snoops[i].hid == int'(s_rsp_flit[`BZ_RSP_HID])) begin
          wbb_record_snoops[i].answered  = cycle;
          wbb_record_snoops[i].wbb       = s_rsp_flit[`BZ_RSP_WBB];
          wbb_record_snoops[i].data_home = s_rsp_flit[`BZ_RSP_DATA_HOME];
          wbb_record_snoops[i].fwded     = s_rsp_flit[`BZ_RSP_FWDED];
          break;
        end
      end
    end
  end
end

function automatic string wbb_record_kind_name(int kind, bit victim);
  case (kind)
    WBB_RECORD_FWD_UNIQUE: return "SnpFwdUnique";
    WBB_RECORD_FWD_SHARED: return "SnpFwdShared";
    WBB_RECORD_FWD_ONCE:   return "SnpFwdOnce";
    WBB_RECORD_IO_WRITE:   return "SnpInv of an I/O write";
    default:               return victim ? "SnpRecall of a victim" : "SnpRecall of an atomic";
  endcase
endfunction

function automatic int wbb_record_snoop_op(int kind);
  case (kind)
    WBB_RECORD_FWD_UNIQUE: return int'(`BZ_SNP_FWD_UNIQUE);
    WBB_RECORD_FWD_SHARED: return int'(`BZ_SNP_FWD_SHARED);
    WBB_RECORD_FWD_ONCE:   return int'(`BZ_SNP_FWD_ONCE);
    WBB_RECORD_IO_WRITE:   return int'(`BZ_SNP_INV);
    default:               return int'(`BZ_SNP_RECALL);
  endcase
endfunction

function automatic string wbb_record_answer_name(int op);
  if (op == int'(`BZ_RSP_COMP)) return "Comp";
  if (op == int'(`BZ_RSP_SEND_DATA)) return "SendData";
  return "no answer";
endfunction

// distinct agents in random order, the given one first unless it is negative
function automatic void wbb_record_pick(int first, int count, output int agents[$]);
  int pool[$];
  agents.delete();
  for (int a = 0; a < N; a++) pool.push_back(a);
  if (first >= 0) begin
    pool[first] = pool[0];
    pool[0] = first;
  end
  for (int i = 0; i < count; i++) begin
    int j;
    int swap;
    j = first >= 0 && i == 0 ? 0 : i + int'(rnd(N - i));
    swap = pool[i];
    pool[i] = pool[j];
    pool[j] = swap;
    agents.push_back(pool[i]);
  end
endfunction

// first WriteBack of the line sent since a cycle, -1 if none
function automatic int wbb_record_find_wb(logic [39:0] la, longint from);
  foreach (wbb_record_wbs[i]) if (wbb_record_wbs[i].la == la && wbb_record_wbs[i].sent >= from) return i;
  return -1;
endfunction

function automatic int wbb_record_find_snoop(logic [39:0] la, longint from);
  foreach (wbb_record_snoops[i]) if (wbb_record_snoops[i].la == la && wbb_record_snoops[i].at >= from) return i;
  return -1;
endfunction

// the owner's last WriteBack result of the line
function automatic int wbb_record_find_result(int a, logic [39:0] la, longint from);
  for (int i = result_q[a].size() - 1; i >= 0; i--)
    if (result_q[a][i].op == CMD_WRITEBACK && result_q[a][i].la == la && result_q[a][i].done >= from) return i;
  return -1;
endfunction

function automatic int wbb_record_answered(logic [39:0] lines[WBB_RECORD_LINES], longint from);
  int count;
  count = 0;
  foreach (lines[i]) begin
    int s;
    s = wbb_record_find_snoop(lines[i], from);
    if (s >= 0 && wbb_record_snoops[s].answered >= 0) count++;
  end
  return count;
endfunction

function automatic logic [511:0] wbb_record_merge(logic [511:0] line, logic [511:0] data, logic [63:0] strobes);
  for (int b = 0; b < 64; b++) if (strobes[b]) line[8*b+:8] = data[8*b+:8];
  return line;
endfunction

function automatic void wbb_record_expect_result(int a, logic [1:0] grant, logic [511:0] value, string what);
  result_t r;
  r = last_result(a);
  if (!r.data || r.err || r.grant != grant || r.value !== value)
    tb_error($sformatf("%s: agent %0d got data %0d err %0d state %0d value %h, expected state %0d value %h", what, a,
                       r.data, r.err, r.grant, r.value[63:0], grant, value[63:0]));
endfunction

// steps of a round that the test waits for
localparam int WBB_RECORD_AT_GATE = 0;
localparam int WBB_RECORD_ISSUED = 1;
localparam int WBB_RECORD_IN_MESH = 2;

function automatic bit wbb_record_reached(int step);
  case (step)
    WBB_RECORD_AT_GATE: return cmd_q[wbb_record_owner].size() <= WBB_RECORD_LINES;
    WBB_RECORD_ISSUED:  return cmd_q[wbb_record_owner].size() == 0;
    default:            return wbb_record_wbs.size() >= WBB_RECORD_LINES;
  endcase
endfunction

function automatic string wbb_record_step_name(int step);
  case (step)
    WBB_RECORD_AT_GATE: return "last store before the WriteBacks";
    WBB_RECORD_ISSUED:  return "last WriteBack issued by the owner";
    default:            return "fifth WriteBack taken by the mesh";
  endcase
endfunction

// a step that is not reached ends the test, because the rounds after it would start from a wrong state
task automatic wbb_record_wait(string what, int step);
  longint from;
  from = cycle;
  while (!wbb_record_reached(step)) begin
    if (cycle - from > WBB_RECORD_EVENT_WAIT) begin
      tb_error($sformatf("%s: test setup: %s not reached within %0d cycles", what, wbb_record_step_name(step),
                         WBB_RECORD_EVENT_WAIT));
      for (int a = 0; a < N; a++)
        if (!agent_idle[a]) $display("  %s", bz_tb_agent_pkg::models[a].describe());
      finish_test();
    end
    @(posedge clk);
  end
endtask

int wbb_record_surrendered = 0;
int wbb_record_taken_back = 0;

// one round: five surrendered WriteBacks and, in the again rounds, the lines taken back and written
task automatic wbb_record_round(int round, int owner_again, bit again, output int owner);
  int agents[$];
  int kinds[WBB_RECORD_LINES];
  logic [39:0] lines[WBB_RECORD_LINES];
  logic [511:0] values[WBB_RECORD_LINES];
  logic [39:0] miss;
  logic [511:0] io_value;
  logic [63:0] io_strobes;
  logic [63:0] operand;
  logic [63:0] old;
  bz_tb_io_pkg::bz_tb_io_txn io_txn;
  bit victim;
  bit partial;
  int set;
  int offset;
  int hold;
  int reserved;
  int shared;
  bit ok;
  longint from;
  longint issued;
  longint again_from;
  string recall_name;
  string io_name;
  string credit_name;
  string take_name;
  string what;

  wbb_record_pick(owner_again, WBB_RECORD_ROLES, agents);
  owner      = agents[WBB_RECORD_OWNER];
  victim     = round % 2 == 1;
  partial    = rnd(2) == 1;
  hold       = 1200 + int'(rnd(800));
  offset     = 8 * int'(rnd(8));
  operand    = {rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
  set        = (WBB_RECORD_VICTIM_SET0 + WBB_RECORD_VICTIM_STRIDE * round) % SETS;
  miss       = line_in_set(set, WBB_RECORD_MISS_K);
  io_strobes = partial ? io_bytes(8, 40) : '1;
  snoop_delay_max = round / 2 % 2 == 0 ? 16 : 0;
  mesh_bp_pct     = rnd(2) == 1 ? 10 : 0;
  for (int i = 0; i < WBB_RECORD_LINES; i++) begin
    kinds[i] = (i + round) % WBB_RECORD_LINES;
    lines[i] = kinds[i] == WBB_RECORD_RECALL && victim ? line_in_set(set, 0) :
        line_of_slice(longint'(WBB_RECORD_BASE + 8 * round + i));
  end
  recall_name = victim ? "victim recall" : "atomic";
  io_name     = partial ? "partial" : "full";
  what = $sformatf("round %0d (owner %0d, hold %0d, %s, %s I/O write, snoop delay %0d, mesh backpressure %0d%%)", round,
                   owner, hold, recall_name, io_name, snoop_delay_max, mesh_bp_pct);
  $display("[%0d] %s", cycle, what);

  // the recall line as the only single-holder way of a full set
  if (victim) fill_set_shared(set, 1, 15, int'(rnd(N)));

  // five lines in M, and the shared credits granted at the gate before the WriteBacks
  foreach (lines[i]) push(owner, CMD_RD_UNIQUE, lines[i]);
  foreach (lines[i]) push(owner, CMD_STORE, lines[i]);
  push(owner, CMD_WAIT, lines[0], WBB_RECORD_GATE);
  foreach (lines[i]) push(owner, CMD_WRITEBACK, lines[i]);
  wbb_record_wbs.delete();
  wbb_record_snoops.delete();
  wbb_record_owner = owner;
  from = cycle;
  wbb_record_wait(what, WBB_RECORD_AT_GATE);
  if (wbb_record_find_wb(lines[0], from) >= 0) tb_error($sformatf("%s: test setup: WriteBack sent before the gate", what));
  foreach (lines[i]) values[i] = last_value[lines[i]];
  req_delay_extra[owner] = hold;
  wbb_record_wait(what, WBB_RECORD_ISSUED);
  issued = cycle;

  // one snoop for each write-back buffer
  foreach (lines[i]) begin
    case (kinds[i])
      WBB_RECORD_FWD_UNIQUE: push(agents[WBB_RECORD_RU], CMD_RD_UNIQUE, lines[i]);
      WBB_RECORD_FWD_SHARED: push(agents[WBB_RECORD_RS], CMD_RD_SHARED, lines[i]);
      WBB_RECORD_FWD_ONCE: push(agents[WBB_RECORD_RO], CMD_RD_ONCE, lines[i]);
      WBB_RECORD_IO_WRITE: begin
        io_value = io_pattern(lines[i], round);
        io_txn   = io_write(WBB_RECORD_IO_ID, lines[i], io_value, io_strobes);
      end
      default: begin
        if (victim) push(agents[WBB_RECORD_MISS], CMD_RD_UNIQUE, miss);
        else push_atomic(agents[WBB_RECORD_ATOMIC], lines[i], `BZ_AOP_ADD, 1, offset, operand);
      end
    endcase
  end

  // the fifth WriteBack enters the mesh when the first leaves it
  while (wbb_record_answered(lines, from) < WBB_RECORD_LINES && cycle - issued < WBB_RECORD_EVENT_WAIT) @(posedge clk);
  wbb_record_wait(what, WBB_RECORD_IN_MESH);
  req_delay_extra[owner] = 0;
  wait_idle(WBB_RECORD_WAIT);
  u_io.wait_all(ok, WBB_RECORD_WAIT);
  wait_idle(WBB_RECORD_WAIT);

  // every snoop met a buffer before the home saw its WriteBack, which then got Comp
  reserved = 0;
  shared   = 0;
  foreach (lines[i]) begin
    int w;
    int s;
    int r;
    string line_what;
    line_what = $sformatf("%s, line %h with %s", what, lines[i], wbb_record_kind_name(kinds[i], victim));
    w = wbb_record_find_wb(lines[i], from);
    s = wbb_record_find_snoop(lines[i], from);
    if (w < 0) begin
      tb_error($sformatf("%s: no WriteBack of agent %0d seen", line_what, owner));
      continue;
    end
    if (wbb_record_wbs[w].shared) shared++;
    else reserved++;
    if (s < 0) begin
      tb_error($sformatf("%s: test setup: no snoop of the line reached agent %0d", line_what, owner));
    end else if (wbb_record_snoops[s].op != wbb_record_snoop_op(kinds[i]) ||
                 (kinds[i] == WBB_RECORD_RECALL && (wbb_record_snoops[s].hid >= `BZ_TRK_N) != victim)) begin
      tb_error($sformatf("%s: test setup: snoop op %0d with HID %0d reached agent %0d", line_what,
                         wbb_record_snoops[s].op, wbb_record_snoops[s].hid, owner));
    end else if (!wbb_record_snoops[s].wbb || wbb_record_snoops[s].answered < 0 || wbb_record_wbs[w].arrived < 0 ||
                 wbb_record_snoops[s].answered >= wbb_record_wbs[w].arrived) begin
      tb_error($sformatf("%s: test setup: snoop answered at %0d with wbb %0d, WriteBack sent %0d and at the home %0d",
                         line_what, wbb_record_snoops[s].answered, wbb_record_snoops[s].wbb, wbb_record_wbs[w].sent,
                         wbb_record_wbs[w].arrived));
    end else begin
      wbb_record_surrendered++;
    end
    credit_name = wbb_record_wbs[w].shared ? "shared" : "reserved";
    $display("[%0d] %s: snoop answered %0d with wbb %0d, WriteBack on the %s credit sent %0d, at the home %0d, %s at %0d",
             cycle, line_what, s < 0 ? -1 : wbb_record_snoops[s].answered, s < 0 ? 0 : wbb_record_snoops[s].wbb,
             credit_name, wbb_record_wbs[w].sent, wbb_record_wbs[w].arrived,
             wbb_record_answer_name(wbb_record_wbs[w].answer), wbb_record_wbs[w].answered);
    if (wbb_record_wbs[w].answer != int'(`BZ_RSP_COMP))
      tb_error($sformatf("%s: WriteBack (txn %0d, %s credit, at the home %0d) answered with %s at %0d, expected Comp because its buffer was surrendered",
                         line_what, wbb_record_wbs[w].txn, credit_name,
                         wbb_record_wbs[w].arrived, wbb_record_answer_name(wbb_record_wbs[w].answer),
                         wbb_record_wbs[w].answered));
    r = wbb_record_find_result(owner, lines[i], from);
    if (r < 0) tb_error($sformatf("%s: WriteBack not completed at agent %0d", line_what, owner));
    else if (result_q[owner][r].data || result_q[owner][r].err)
      tb_error($sformatf("%s: WriteBack completed with data %0d err %0d, expected Comp without data", line_what,
                         result_q[owner][r].data, result_q[owner][r].err));

    // the surrendered data where the snoop sent it
    case (kinds[i])
      WBB_RECORD_FWD_UNIQUE: begin
        wbb_record_expect_result(agents[WBB_RECORD_RU], `BZ_GRANT_M, values[i], line_what);
        expect_state(agents[WBB_RECORD_RU], lines[i], ST_M, line_what);
      end
      WBB_RECORD_FWD_SHARED: begin
        wbb_record_expect_result(agents[WBB_RECORD_RS], `BZ_GRANT_S, values[i], line_what);
        expect_memory(lines[i], values[i], line_what);
      end
      WBB_RECORD_FWD_ONCE: begin
        wbb_record_expect_result(agents[WBB_RECORD_RO], `BZ_GRANT_COPY, values[i], line_what);
        expect_memory(lines[i], values[i], line_what);
      end
      WBB_RECORD_IO_WRITE: begin
        expect_io_resp(io_txn, `BZ_AXI_RESP_OKAY, line_what);
        expect_line(lines[i], partial ? wbb_record_merge(values[i], io_value, io_strobes) : io_value, line_what);
      end
      default: begin
        if (victim) begin
          expect_line(lines[i], values[i], line_what);
          expect_grant(agents[WBB_RECORD_MISS], `BZ_GRANT_E, line_what);
        end else begin
          old = get_bytes(values[i], offset, 8);
          expect_atomic(agents[WBB_RECORD_ATOMIC], lines[i], old, line_what);
          expect_line(lines[i], put_bytes(values[i], offset, 8, old + operand), line_what);
        end
      end
    endcase
  end
  if (reserved != 1 || shared != WBB_RECORD_LINES - 1)
    tb_error($sformatf("%s: test setup: %0d WriteBacks on the reserved credit and %0d on shared credits, expected 1 and %0d",
                       what, reserved, shared, WBB_RECORD_LINES - 1));

  // each line taken back, by ReadUnique or by ReadShared, Evict and ReadUnique, and written back with data
  if (again) begin
    again_from = cycle;
    foreach (lines[i]) begin
      if ((i + round) % 2 == 1) begin
        push(owner, CMD_RD_SHARED, lines[i]);
        push(owner, CMD_EVICT, lines[i]);
      end
      push(owner, CMD_RD_UNIQUE, lines[i]);
      push(owner, CMD_STORE, lines[i]);
      push(owner, CMD_WRITEBACK, lines[i]);
    end
    wait_idle(WBB_RECORD_WAIT);
    foreach (lines[i]) begin
      int w;
      int r;
      string line_what;
      take_name = (i + round) % 2 == 1 ? "ReadShared, Evict and ReadUnique" : "ReadUnique";
      line_what = $sformatf("%s, line %h taken back by %s", what, lines[i], take_name);
      w = wbb_record_find_wb(lines[i], again_from);
      if (w < 0) begin
        tb_error($sformatf("%s: no WriteBack of agent %0d seen", line_what, owner));
        continue;
      end
      credit_name = wbb_record_wbs[w].shared ? "shared" : "reserved";
      $display("[%0d] %s: WriteBack on the %s credit sent %0d, at the home %0d, %s at %0d", cycle, line_what, credit_name,
               wbb_record_wbs[w].sent, wbb_record_wbs[w].arrived, wbb_record_answer_name(wbb_record_wbs[w].answer),
               wbb_record_wbs[w].answered);
      if (wbb_record_wbs[w].answer != int'(`BZ_RSP_SEND_DATA))
        tb_error($sformatf("%s: WriteBack (txn %0d, %s credit, at the home %0d) answered with %s at %0d, expected SendData",
                           line_what, wbb_record_wbs[w].txn, credit_name,
                           wbb_record_wbs[w].arrived, wbb_record_answer_name(wbb_record_wbs[w].answer),
                           wbb_record_wbs[w].answered));
      else wbb_record_taken_back++;
      r = wbb_record_find_result(owner, lines[i], again_from);
      if (r < 0) tb_error($sformatf("%s: WriteBack not completed at agent %0d", line_what, owner));
      else if (!result_q[owner][r].data || result_q[owner][r].err)
        tb_error($sformatf("%s: WriteBack completed with data %0d err %0d, expected SendData", line_what,
                           result_q[owner][r].data, result_q[owner][r].err));
      op(agents[WBB_RECORD_READER], CMD_RD_SHARED, lines[i]);
      wbb_record_expect_result(agents[WBB_RECORD_READER], `BZ_GRANT_E, last_value[lines[i]], line_what);
      expect_memory(lines[i], last_value[lines[i]], line_what);
    end
  end

  wbb_record_owner = -1;
  snoop_delay_max  = 0;
  mesh_bp_pct      = 0;
  tagdup_audit(what);
endtask

task automatic test_wbb_record(bit again, int rounds);
  int owner;
  max_outstanding = 16;
  wait_home_ready();
  wait_idle();
  for (int c = 0; c < 6; c++) tagdup_link_base[c] = tagdup_link(c);
  owner = -1;
  // in the again test every second round keeps the owner of the round before
  for (int round = 0; round < rounds; round++) wbb_record_round(round, again && round % 2 == 1 ? owner : -1, again, owner);
  $display("write-back records: %0d rounds, %0d buffers surrendered ahead of their WriteBack, %0d lines taken back and written with SendData",
           rounds, wbb_record_surrendered, wbb_record_taken_back);
  if (wbb_record_surrendered != rounds * WBB_RECORD_LINES)
    tb_error($sformatf("test setup: %0d of %0d buffers surrendered ahead of their WriteBack", wbb_record_surrendered,
                       rounds * WBB_RECORD_LINES));
endtask

task automatic run_test_wbb_record(string name, output bit found);
  found = 1;
  case (name)
    "wbb_record_five": test_wbb_record(0, 8);
    "wbb_record_again": test_wbb_record(1, 6);
    default: found = 0;
  endcase
endtask
