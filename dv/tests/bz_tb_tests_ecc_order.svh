// a tag-bit miscorrection made into a line while a transaction of that line is open

// X and Y differ in one tag bit, as in the ecc_miscorrect_tag tests, and X's entry is corrected to
// Y's tag after Y's transaction has looked the line up. Where that lookup left Y without a valid
// entry, the correction gives Y a new entry naming X's holders, agent 8, and a miss of the full set
// then recalls it while the transaction is still open. A WriteBack that owes its data must hold
// that recall back until its WbData is in. Where Y keeps its entry, the correction must leave X's
// entry Invalid. The model stays in reset. Agent and scoreboard errors raised during a round with a
// new entry of Y are printed, counted and taken back as the loss of coherence that the
// miscorrection allows. The checks of the round's own setup and scenario, completion, credits and
// open memory accesses are never relaxed.

// In the early kinds agent 8's WriteBack of Y is held in the mesh while the snoop of another
// request of Y takes its write-back buffer, and X's entry is corrected into Unique 8 of Y before the
// WriteBack reaches the home. That WriteBack must complete with Comp and no data, and the new entry
// must then be Invalid. Only errors raised from the correcting read on are relaxed.

localparam int MISCORDER_SET0 = 32'h2C3;
localparam int MISCORDER_SET_STRIDE = 53;
localparam int MISCORDER_EVENT_WAIT = 4000;
localparam int MISCORDER_DRAIN_WAIT = 40000;
localparam logic [15:0] MISCORDER_DRAIN_MASK = 16'h0004;
localparam int MISCORDER_INJECTOR = 1;

// transaction of Y during which the correction is made
localparam int MISCORDER_WB = 0;
localparam int MISCORDER_WB_EARLY = 1;
localparam int MISCORDER_EVICT = 2;
localparam int MISCORDER_ATOMIC = 3;
localparam int MISCORDER_IO_WRITE = 4;
localparam int MISCORDER_RU = 5;
localparam int MISCORDER_RS = 6;
localparam int MISCORDER_UPGRADE = 7;
localparam int MISCORDER_DRAIN = 8;
localparam int MISCORDER_EARLY_FWD_UNIQUE = 9;
localparam int MISCORDER_EARLY_FWD_SHARED = 10;
localparam int MISCORDER_EARLY_FWD_ONCE = 11;
localparam int MISCORDER_EARLY_IO_READ = 12;
localparam int MISCORDER_EARLY_IO_WRITE = 13;
localparam int MISCORDER_EARLY_ATOMIC = 14;

// early kinds: the reader that takes the injection, and the mesh delay of the WriteBack beyond the
// round's hold
localparam int MISCORDER_EARLY_INJECTOR = 42;
localparam int MISCORDER_EARLY_DELAY = 2400;

typedef struct {
  longint at;
  int     op;
  int     target;
  int     hid;
  longint delivered;
  longint answered;
  bit     wbb;
} miscorder_snoop_t;

// events of the line under test at the ports
miscorder_snoop_t miscorder_snoops[$];
logic [39:0]  miscorder_line = '0;
logic [39:0]  miscorder_x = '0;
logic [39:0]  miscorder_probe = '0;
bit           miscorder_watch = 0;
int           miscorder_requester = -1;
longint       miscorder_req_at = -1;
longint       miscorder_x_req_at = -1;
longint       miscorder_sent_at = -1;
int           miscorder_sent_op = -1;
int           miscorder_sent_hid = -1;
longint       miscorder_probe_req_at = -1;
int           miscorder_wb_beats = 0;
longint       miscorder_wb_data_at = -1;
longint       miscorder_got_at = -1;
longint       miscorder_ack_at = -1;
int           miscorder_wb_txn = -1;
longint       miscorder_wb_send_data_at = -1;
longint       miscorder_wb_comp_at = -1;

always @(posedge clk) begin
  if (rst_n && miscorder_watch) begin
    if (m_snp_valid && m_snp_flit[`BZ_SNP_LA] == miscorder_line) begin
      miscorder_snoop_t s;
      s.at       = cycle;
      s.op       = int'(m_snp_flit[`BZ_SNP_OP]);
      s.target   = int'(m_snp_flit[`BZ_SNP_TGT]);
      s.hid      = int'(m_snp_flit[`BZ_SNP_HID]);
      s.delivered = -1;
      s.answered = -1;
      s.wbb      = 0;
      miscorder_snoops.push_back(s);
    end
    foreach (miscorder_snoops[i]) begin
      int a;
      a = miscorder_snoops[i].target;
      if (miscorder_snoops[i].delivered < 0 && a < N && agent_snp_valid[a] &&
          agent_snp_flit[a][`BZ_SNP_LA] == miscorder_line && int'(agent_snp_flit[a][`BZ_SNP_HID]) == miscorder_snoops[i].hid &&
          int'(agent_snp_flit[a][`BZ_SNP_OP]) == miscorder_snoops[i].op)
        miscorder_snoops[i].delivered = cycle;
    end
    if (s_rsp_valid && s_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_SNP_RESP) begin
      foreach (miscorder_snoops[i]) begin
        if (miscorder_snoops[i].answered < 0 && miscorder_snoops[i].target == int'(s_rsp_flit[`BZ_RSP_NODE]) &&
            miscorder_snoops[i].hid == int'(s_rsp_flit[`BZ_RSP_HID])) begin
          miscorder_snoops[i].answered = cycle;
          miscorder_snoops[i].wbb = s_rsp_flit[`BZ_RSP_WBB];
          break;
        end
      end
    end
    if (s_rsp_valid && s_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP_ACK && miscorder_ack_at < 0 &&
        int'(s_rsp_flit[`BZ_RSP_NODE]) == miscorder_requester)
      miscorder_ack_at = cycle;
    if (s_req_valid && int'(s_req_flit[`BZ_REQ_SRC]) == TAGDUP_OWNER) begin
      if (s_req_flit[`BZ_REQ_LA] == miscorder_line && miscorder_req_at < 0 &&
          (s_req_flit[`BZ_REQ_OP] == `BZ_OP_WRITEBACK || s_req_flit[`BZ_REQ_OP] == `BZ_OP_EVICT))
        miscorder_req_at = cycle;
      if (s_req_flit[`BZ_REQ_LA] == miscorder_x && miscorder_x_req_at < 0) miscorder_x_req_at = cycle;
      if (s_req_flit[`BZ_REQ_LA] == miscorder_line && s_req_flit[`BZ_REQ_OP] == `BZ_OP_WRITEBACK && miscorder_wb_txn < 0)
        miscorder_wb_txn = int'(s_req_flit[`BZ_REQ_TXN]);
    end
    if (m_rsp_valid && int'(m_rsp_flit[`BZ_RSP_NODE]) == TAGDUP_OWNER && miscorder_wb_txn >= 0 &&
        int'(m_rsp_flit[`BZ_RSP_TXN]) == miscorder_wb_txn) begin
      if (m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_SEND_DATA && miscorder_wb_send_data_at < 0) miscorder_wb_send_data_at = cycle;
      if (m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP && miscorder_wb_comp_at < 0) miscorder_wb_comp_at = cycle;
    end
    if (s_req_valid && int'(s_req_flit[`BZ_REQ_SRC]) == TAGDUP_PROBE_READER && s_req_flit[`BZ_REQ_LA] == miscorder_probe &&
        miscorder_probe_req_at < 0)
      miscorder_probe_req_at = cycle;
    if (m_rsp_valid && int'(m_rsp_flit[`BZ_RSP_NODE]) == TAGDUP_OWNER && miscorder_sent_at < 0 &&
        (m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_SEND_DATA || m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP)) begin
      miscorder_sent_at = cycle;
      miscorder_sent_op = int'(m_rsp_flit[`BZ_RSP_OP]);
      miscorder_sent_hid = int'(m_rsp_flit[`BZ_RSP_HID]);
    end
    if (s_dat_valid && s_dat_flit[`BZ_DAT_OP] == `BZ_DAT_WB_DATA && int'(s_dat_flit[`BZ_DAT_NODE]) == TAGDUP_OWNER &&
        miscorder_sent_op == int'(`BZ_RSP_SEND_DATA) && int'(s_dat_flit[`BZ_DAT_HID]) == miscorder_sent_hid &&
        miscorder_wb_data_at < 0) begin
      miscorder_wb_beats++;
      if (miscorder_wb_beats == 2) miscorder_wb_data_at = cycle;
    end
    if (agent_rsp_in_valid[TAGDUP_OWNER] && miscorder_got_at < 0 &&
        (agent_rsp_in_flit[TAGDUP_OWNER][`BZ_RSP_OP] == `BZ_RSP_SEND_DATA ||
         agent_rsp_in_flit[TAGDUP_OWNER][`BZ_RSP_OP] == `BZ_RSP_COMP))
      miscorder_got_at = cycle;
  end
end

function automatic string miscorder_kind_name(int kind);
  case (kind)
    MISCORDER_WB:       return "WriteBack";
    MISCORDER_WB_EARLY: return "WriteBack behind a recall";
    MISCORDER_EVICT:    return "Evict";
    MISCORDER_ATOMIC:   return "atomic";
    MISCORDER_IO_WRITE: return "I/O full write";
    MISCORDER_RU:       return "ReadUnique";
    MISCORDER_RS:       return "ReadShared";
    MISCORDER_UPGRADE:  return "Upgrade";
    MISCORDER_DRAIN:    return "WriteBack and drain";
    MISCORDER_EARLY_FWD_UNIQUE: return "WriteBack behind a SnpFwdUnique";
    MISCORDER_EARLY_FWD_SHARED: return "WriteBack behind a SnpFwdShared";
    MISCORDER_EARLY_FWD_ONCE:   return "WriteBack behind a SnpFwdOnce";
    MISCORDER_EARLY_IO_READ:    return "WriteBack behind an I/O read's SnpCopy";
    MISCORDER_EARLY_IO_WRITE:   return "WriteBack behind an I/O write's SnpInv";
    default:                    return "WriteBack behind an atomic's SnpRecall";
  endcase
endfunction

function automatic bit miscorder_early(int kind);
  return kind inside {[MISCORDER_EARLY_FWD_UNIQUE : MISCORDER_EARLY_ATOMIC]};
endfunction

// the snoop of an early kind that meets agent 8's write-back buffer
function automatic int miscorder_early_op(int kind);
  case (kind)
    MISCORDER_EARLY_FWD_UNIQUE: return int'(`BZ_SNP_FWD_UNIQUE);
    MISCORDER_EARLY_FWD_SHARED: return int'(`BZ_SNP_FWD_SHARED);
    MISCORDER_EARLY_FWD_ONCE:   return int'(`BZ_SNP_FWD_ONCE);
    MISCORDER_EARLY_IO_READ:    return int'(`BZ_SNP_COPY);
    MISCORDER_EARLY_IO_WRITE:   return int'(`BZ_SNP_INV);
    default:                    return int'(`BZ_SNP_RECALL);
  endcase
endfunction

function automatic string miscorder_early_snoop_name(int kind);
  case (kind)
    MISCORDER_EARLY_FWD_UNIQUE: return "SnpFwdUnique";
    MISCORDER_EARLY_FWD_SHARED: return "SnpFwdShared";
    MISCORDER_EARLY_FWD_ONCE:   return "SnpFwdOnce";
    MISCORDER_EARLY_IO_READ:    return "SnpCopy";
    MISCORDER_EARLY_IO_WRITE:   return "SnpInv";
    default:                    return "SnpRecall";
  endcase
endfunction

// errors of the round's own checks, kept when the traffic's errors are taken back
int miscorder_kept = 0;

function automatic void miscorder_fail(string msg);
  miscorder_kept++;
  tb_error(msg);
endfunction

task automatic miscorder_expect_reg(logic [11:0] addr, logic [31:0] value, string what);
  logic [31:0] data;
  apb_rd(addr, data);
  if (data != value) miscorder_fail($sformatf("%s: register %h reads %h, expected %h", what, addr, data, value));
endtask

// one corrected error in X's way, then the logs cleared
task automatic miscorder_expect_one_single(logic [39:0] la, int way, string what);
  logic [31:0] data;
  miscorder_expect_reg(12'h020, 32'h0000_0001, {what, ", ECC_COUNT"});
  miscorder_expect_reg(12'h024, {1'b1, 6'd0, 1'b0, 4'd0, 4'(way), 4'd0, set_of(la)}, {what, ", ECC_LAST"});
  apb_rd(12'h040, data);
  if (data[1:0] != 2'b01) miscorder_fail($sformatf("%s: INT_STATUS %h, expected ECC_SBE alone of the ECC bits", what, data));
  apb_wr(12'h020, 32'h0);
  apb_wr(12'h024, 32'h0);
  apb_wr(12'h040, 32'h0000_0003);
endtask

// filler lines held by two agents each
task automatic miscorder_fill(int set, int count);
  for (int k = 0; k < count; k++) begin
    push(TAGDUP_FILL_AGENT + 2 * (k % 12), CMD_RD_SHARED, line_in_set(set, TAGDUP_FILL_K + k));
    push(TAGDUP_FILL_AGENT + 2 * (k % 12) + 1, CMD_RD_SHARED, line_in_set(set, TAGDUP_FILL_K + k));
  end
  wait_idle();
endtask

task automatic miscorder_wait_disarm(string what, output bit ok);
  logic [31:0] data;
  longint from;
  from = cycle;
  ok = 0;
  while (cycle - from < MISCORDER_EVENT_WAIT) begin
    apb_rd(12'h028, data);
    if (!data[31]) begin
      ok = 1;
      return;
    end
  end
  miscorder_fail($sformatf("%s: test setup: ECC_INJ still armed %0d cycles after the injecting request", what,
                       MISCORDER_EVENT_WAIT));
endtask

// the last result of an agent for a line, completed after a cycle
function automatic bit miscorder_done_since(int a, logic [39:0] la, longint from);
  for (int i = result_q[a].size() - 1; i >= 0; i--)
    if (result_q[a][i].la == la) return result_q[a][i].done >= from;
  return 0;
endfunction

task automatic miscorder_wait_result(int a, logic [39:0] la, longint from, string what, output bit ok);
  ok = 1;
  while (!miscorder_done_since(a, la, from)) begin
    if (cycle - from > MISCORDER_EVENT_WAIT) begin
      miscorder_fail($sformatf("%s: test setup: the request of agent %0d for %h not completed after %0d cycles", what, a,
                           la, MISCORDER_EVENT_WAIT));
      ok = 0;
      return;
    end
    @(posedge clk);
  end
endtask

// first snoop of the line matching the filters, -1 if none
function automatic int miscorder_find_snoop(bit from_recall, int target, int op);
  foreach (miscorder_snoops[i])
    if ((miscorder_snoops[i].hid >= `BZ_TRK_N) == from_recall && (target < 0 || miscorder_snoops[i].target == target) &&
        (op < 0 || miscorder_snoops[i].op == op))
      return i;
  return -1;
endfunction

function automatic string miscorder_snoop_text();
  string text;
  text = "";
  foreach (miscorder_snoops[i])
    text = {text, $sformatf(" [op %0d to %0d hid %0d at %0d, delivered %0d, answered %0d wbb %0d]", miscorder_snoops[i].op,
                            miscorder_snoops[i].target, miscorder_snoops[i].hid, miscorder_snoops[i].at,
                            miscorder_snoops[i].delivered, miscorder_snoops[i].answered, miscorder_snoops[i].wbb)};
  return text;
endfunction

// the correction made between the WriteBack's SendData leaving the home and reaching agent 8, and a
// recall of the new entry after it
function automatic bit miscorder_fence_reached(longint probe_done);
  if (miscorder_sent_op != int'(`BZ_RSP_SEND_DATA) || miscorder_probe_req_at <= miscorder_sent_at || probe_done < 0 ||
      miscorder_got_at < 0 || probe_done >= miscorder_got_at)
    return 0;
  foreach (miscorder_snoops[i])
    if (miscorder_snoops[i].hid >= `BZ_TRK_N && miscorder_snoops[i].target == TAGDUP_OWNER &&
        miscorder_snoops[i].op == int'(`BZ_SNP_RECALL) && miscorder_snoops[i].at > probe_done)
      return 1;
  return 0;
endfunction

// Once the WriteBack has been sent SendData, no snoop of Y may be sent to or reach agent 8 until its
// WbData is in, and agent 8 may never answer one from its write-back buffer, because that SendData
// would then find the buffer surrendered. A recall snoop in that time breaks the rule of the
// write-back buffer, and any other snoop breaks the order of the requests of one line.
function automatic void miscorder_fence_rule(string what);
  longint last;
  if (miscorder_sent_op != int'(`BZ_RSP_SEND_DATA)) return;
  if (miscorder_wb_data_at < 0)
    miscorder_fail($sformatf("%s: SendData with hid %0d sent %0d and delivered %0d, but no WbData arrived", what,
                             miscorder_sent_hid, miscorder_sent_at, miscorder_got_at));
  last = miscorder_wb_data_at < 0 ? cycle : miscorder_wb_data_at;
  foreach (miscorder_snoops[i]) begin
    miscorder_snoop_t s;
    s = miscorder_snoops[i];
    if (s.target != TAGDUP_OWNER) continue;
    if ((s.at >= miscorder_sent_at && s.at <= last) || (s.delivered >= miscorder_sent_at && s.delivered <= last))
      miscorder_fail($sformatf("%s: %s of Y (op %0d, hid %0d) sent %0d and delivered %0d to agent %0d while its WriteBack waited for WbData (SendData sent %0d, WbData in %0d)",
                               what, s.hid >= `BZ_TRK_N ? "recall snoop" : "snoop", s.op, s.hid, s.at, s.delivered,
                               TAGDUP_OWNER, miscorder_sent_at, miscorder_wb_data_at));
    if (s.wbb)
      miscorder_fail($sformatf("%s: snoop of Y (op %0d, hid %0d) delivered %0d answered %0d from the write-back buffer, so the SendData sent %0d and delivered %0d met a surrendered buffer",
                               what, s.op, s.hid, s.delivered, s.answered, miscorder_sent_at, miscorder_got_at));
  end
endfunction

// exactly one entry of Y with the given holders, in the given way unless way is negative, and none of X
function automatic void miscorder_expect_entries(int set, logic [39:0] x, logic [39:0] y, int way, int st,
                                             logic [N-1:0] holders, string what);
  int ways_x[$];
  int ways_y[$];
  logic [`BZ_ROW_W-1:0] row;
  logic [`BZ_ENT_DATA_W-1:0] d;
  tagdup_ways(set, x, ways_x);
  tagdup_ways(set, y, ways_y);
  if (ways_x.size() != 0 || ways_y.size() != 1) begin
    string copies;
    copies = "";
    foreach (ways_y[i]) copies = {copies, " ", tagdup_entry_text(set, ways_y[i])};
    miscorder_fail($sformatf("%s: %0d entries of X and %0d of Y (%s) after the correction, expected one of Y and none of X",
                         what, ways_x.size(), ways_y.size(), copies));
    return;
  end
  row = filter_row(set);
  d = row[`BZ_ENT_W*ways_y[0]+:`BZ_ENT_DATA_W];
  if ((way >= 0 && ways_y[0] != way) || int'(d[`BZ_SHARERS_W+:`BZ_ST_W]) != st ||
      entry_holders(d[`BZ_SHARERS_W+`BZ_ST_W-1:0]) != holders)
    miscorder_fail($sformatf("%s: Y in %s after the correction, expected way %0d state %0d holders %h", what,
                         tagdup_entry_text(set, ways_y[0]), way, st, holders));
endfunction

function automatic logic [N-1:0] miscorder_agents(int first, int second = -1);
  logic [N-1:0] set;
  set = '0;
  set[first] = 1'b1;
  if (second >= 0) set[second] = 1'b1;
  return set;
endfunction

// no valid entry of the set names a drained agent
function automatic void miscorder_expect_undrained(int set, string what);
  logic [`BZ_ROW_W-1:0] row;
  row = filter_row(set);
  for (int way = 0; way < `BZ_SF_WAYS; way++) begin
    logic [`BZ_ENT_DATA_W-1:0] d;
    d = row[`BZ_ENT_W*way+:`BZ_ENT_DATA_W];
    if (d[`BZ_SHARERS_W+:`BZ_ST_W] != `BZ_ST_INV &&
        (entry_holders(d[`BZ_SHARERS_W+`BZ_ST_W-1:0]) & cluster_agents(MISCORDER_DRAIN_MASK)) != '0)
      miscorder_fail($sformatf("%s: after DONE set %h holds %s, which names a drained agent", what, set,
                           tagdup_entry_text(set, way)));
  end
endfunction

longint miscorder_done_at = -1;

task automatic miscorder_drain_done(string what);
  logic [31:0] status;
  longint from;
  from = cycle;
  miscorder_done_at = -1;
  status = '0;
  while (cycle - from < MISCORDER_DRAIN_WAIT) begin
    apb_rd(12'h018, status);
    if (status[2]) break;
    repeat (8) @(posedge clk);
  end
  if (!status[2]) miscorder_fail($sformatf("%s: DONE not set %0d cycles after START (status %h)", what, MISCORDER_DRAIN_WAIT,
                                       status));
  else begin
    miscorder_done_at = cycle;
    $display("[%0d] %s: DONE %0d cycles after START", cycle, what, cycle - from);
  end
endtask

// misses of fresh lines of the set, each held open by a late CompAck so that the next finds its way busy
task automatic miscorder_misses(int set, int count, int delay);
  for (int j = 0; j < count; j++) begin
    rsp_delay_extra[TAGDUP_MISS_AGENT + j] = 200;
    push(TAGDUP_MISS_AGENT + j, CMD_WAIT, line_in_set(set, TAGDUP_MISS_K + j), delay + 3 * j);
    push(TAGDUP_MISS_AGENT + j, j % 2 == 0 ? CMD_RD_UNIQUE : CMD_RD_SHARED, line_in_set(set, TAGDUP_MISS_K + j));
  end
endtask

// reads of Y from agents that the round leaves free, and an I/O read
task automatic miscorder_behind(int kind, logic [39:0] y, int delay);
  if (kind != MISCORDER_RS) begin
    push(TAGDUP_RS, CMD_WAIT, y, delay);
    push(TAGDUP_RS, CMD_RD_SHARED, y);
  end
  push(TAGDUP_RO, CMD_WAIT, y, delay + 2);
  push(TAGDUP_RO, CMD_RD_ONCE, y);
  if (!(kind inside {MISCORDER_RU, MISCORDER_UPGRADE})) begin
    push(TAGDUP_RU, CMD_WAIT, y, delay + 4);
    push(TAGDUP_RU, CMD_RD_UNIQUE, y);
  end
  if (kind != MISCORDER_ATOMIC) begin
    push(TAGDUP_ATOMIC, CMD_WAIT, y, delay + 6);
    push_atomic(TAGDUP_ATOMIC, y, `BZ_AOP_ADD, 1, 16, 64'h100);
  end
  fork
    tagdup_io_read_after(y, delay + 3);
  join_none
endtask

task automatic miscorder_clear_delays();
  tagdup_clear_delays();
  snoop_delay_extra[TAGDUP_RS] = 0;
  rsp_delay_extra[TAGDUP_RS] = 0;
  req_delay_extra[TAGDUP_OWNER] = 0;
  for (int j = 0; j < 4; j++) rsp_delay_extra[TAGDUP_MISS_AGENT + j] = 0;
endtask

// The request of an early kind, up to the end of its transaction and the requester's release of Y,
// after which no entry of Y may be left. The snoop must have met agent 8's write-back buffer.
task automatic miscorder_early_request(int kind, int set, logic [39:0] y, int round, string what, output bit ok);
  bz_tb_io_pkg::bz_tb_io_txn t;
  logic [511:0] value;
  longint from;
  int ways[$];
  int s;
  t = null;
  from = cycle;
  case (kind)
    MISCORDER_EARLY_FWD_UNIQUE: push(TAGDUP_RU, CMD_RD_UNIQUE, y);
    MISCORDER_EARLY_FWD_SHARED: push(TAGDUP_RS, CMD_RD_SHARED, y);
    MISCORDER_EARLY_FWD_ONCE: push(TAGDUP_RO, CMD_RD_ONCE, y);
    MISCORDER_EARLY_IO_READ: t = io_read(TAGDUP_IO_READ_ID, y);
    MISCORDER_EARLY_IO_WRITE: begin
      value = io_pattern(y, 2 * round + 1);
      tagdup_io_value.push_back(value);
      t = io_write(TAGDUP_IO_WRITE_ID, y, value);
    end
    default: push_atomic(TAGDUP_ATOMIC, y, `BZ_AOP_ADD, 1, 8, 64'h1);
  endcase
  if (t != null) begin
    while (!t.done && !t.lost && cycle - from < MISCORDER_EVENT_WAIT) @(posedge clk);
    ok = t.done;
    if (!ok)
      miscorder_fail($sformatf("%s: test setup: %s not finished after %0d cycles", what, t.name(), MISCORDER_EVENT_WAIT));
  end else begin
    miscorder_wait_result(miscorder_requester, y, from, what, ok);
  end

  // the requester writes Y back or evicts it
  if (ok && kind inside {MISCORDER_EARLY_FWD_UNIQUE, MISCORDER_EARLY_FWD_SHARED}) begin
    @(posedge clk);
    from = cycle;
    if (kind == MISCORDER_EARLY_FWD_UNIQUE) begin
      push(TAGDUP_RU, CMD_STORE, y);
      push(TAGDUP_RU, CMD_WRITEBACK, y);
    end else begin
      push(TAGDUP_RS, CMD_EVICT, y);
    end
    miscorder_wait_result(miscorder_requester, y, from, what, ok);
  end

  // a forwarded CompData can reach the requester before the SnpResp reaches the home
  from = cycle;
  s = miscorder_find_snoop(0, TAGDUP_OWNER, miscorder_early_op(kind));
  while (ok && (s < 0 || miscorder_snoops[s].answered < 0) && cycle - from < MISCORDER_EVENT_WAIT) begin
    @(posedge clk);
    s = miscorder_find_snoop(0, TAGDUP_OWNER, miscorder_early_op(kind));
  end
  if (ok && (s < 0 || miscorder_snoops[s].answered < 0 || !miscorder_snoops[s].wbb)) begin
    miscorder_fail($sformatf("%s: test setup: no %s of Y answered from agent %0d's write-back buffer (snoops of Y:%s)",
                             what, miscorder_early_snoop_name(kind), TAGDUP_OWNER, miscorder_snoop_text()));
    ok = 0;
  end
  if (ok) begin
    repeat (20) @(posedge clk);
    tagdup_ways(set, y, ways);
    if (ways.size() != 0) begin
      miscorder_fail($sformatf("%s: %s of Y after the %s that took the write-back buffer and the requester's release, expected no entry of Y",
                               what, tagdup_entry_text(set, ways[0]), miscorder_early_snoop_name(kind)));
      ok = 0;
    end
  end
endtask

// The WriteBack of an early kind must get Comp and no SendData, at the home's port and at agent 8,
// and the entry that names agent 8 owner of Y must then be Invalid.
task automatic miscorder_early_answer(int set, logic [39:0] y, string what);
  longint from;
  int ways[$];
  result_t r;
  from = cycle;
  while (miscorder_wb_send_data_at < 0 && miscorder_wb_comp_at < 0 && cycle - from < MISCORDER_EVENT_WAIT)
    @(posedge clk);
  if (miscorder_wb_send_data_at >= 0) begin
    miscorder_fail($sformatf("%s: WriteBack of Y (txn %0d) at the home at %0d, whose buffer a snoop took, got SendData at %0d, expected Comp and no data",
                             what, miscorder_wb_txn, miscorder_req_at, miscorder_wb_send_data_at));
    return;
  end
  if (miscorder_wb_comp_at < 0) begin
    miscorder_fail($sformatf("%s: WriteBack of Y (txn %0d) at the home at %0d got neither Comp nor SendData within %0d cycles",
                             what, miscorder_wb_txn, miscorder_req_at, MISCORDER_EVENT_WAIT));
    return;
  end
  repeat (20) @(posedge clk);
  r.op   = CMD_WAIT;
  r.data = 0;
  r.done = -1;
  for (int i = result_q[TAGDUP_OWNER].size() - 1; i >= 0; i--)
    if (result_q[TAGDUP_OWNER][i].la == y) begin
      r = result_q[TAGDUP_OWNER][i];
      break;
    end
  if (r.op != CMD_WRITEBACK || r.data || r.done < miscorder_wb_comp_at)
    miscorder_fail($sformatf("%s: agent %0d's last request of Y is a %s completed at %0d with data %0d, expected its WriteBack completed by the Comp sent at %0d",
                             what, TAGDUP_OWNER, cmd_name(r.op), r.done, r.data, miscorder_wb_comp_at));
  tagdup_ways(set, y, ways);
  if (ways.size() != 0)
    miscorder_fail($sformatf("%s: %s of Y after the WriteBack's Comp at %0d, expected the entry naming agent %0d owner written Invalid",
                             what, tagdup_entry_text(set, ways[0]), miscorder_wb_comp_at, TAGDUP_OWNER));
endtask

int miscorder_reached = 0;
int miscorder_relaxed_tb = 0;
int miscorder_relaxed_sb = 0;

// One round: the set filled, Y's transaction opened and held, the correction made, misses and later
// requests of Y, and every request, burst and credit finished. The variant picks the injection and
// the hold: in an atomic round an injection into X's placed entry with a slow requester, or into X's
// allocation with a slow owner; in a ReadUnique, ReadShared or Upgrade round a late CompAck or a slow
// owner; in a WriteBack round behind a recall the WriteBack held in the mesh or in the request buffer;
// in a drain round no misses, or misses that recall the new entry before the drain starts; in an
// early round a set without fillers and a ReadUnique and a ReadShared of Y after the WriteBack, or a
// filled set and the reads of miscorder_behind.
task automatic miscorder_round(int kind, int round, int tag_bit, int hold, int variant, int misses);
  logic [39:0] x;
  logic [39:0] y;
  logic [39:0] probe;
  logic [6:0] mask;
  int set;
  int way_x;
  int way_y;
  int ways[$];
  bit allocate;
  bit new_entry;
  bit early;
  bit twice;
  bit ok;
  bit reached;
  int tb_before;
  int sb_before;
  int kept_before;
  int tb_raised;
  int sb_raised;
  int s;
  longint from;
  longint probe_done;
  string what;

  set      = (MISCORDER_SET0 + round * MISCORDER_SET_STRIDE) % SETS;
  x        = line_in_set(set, TAGDUP_KX);
  y        = line_in_set(set, TAGDUP_KX ^ (1 << tag_bit));
  probe    = line_in_set(set, TAGDUP_PROBE_K);
  mask     = data_bit_mask(`BZ_SHARERS_W + `BZ_ST_W + tag_bit);
  allocate = kind inside {MISCORDER_WB_EARLY, MISCORDER_IO_WRITE} || (kind == MISCORDER_ATOMIC && variant == 1);
  new_entry = !(kind inside {MISCORDER_RU, MISCORDER_RS, MISCORDER_UPGRADE});
  early    = miscorder_early(kind);
  what = $sformatf("round %0d (set %h, X %h, Y %h, tag bit %0d, mask %h, %s, variant %0d, hold %0d, %0d misses)",
                   round, set, x, y, tag_bit, mask, miscorder_kind_name(kind), variant, hold, misses);
  $display("[%0d] %s", cycle, what);

  // X as Unique 8 before or after Y, and Y at agent 8: modified, clean for an Evict, shared with
  // agent 12 for its Upgrade
  if (!allocate && round / 2 % 2 == 1) op(TAGDUP_OWNER, CMD_RD_UNIQUE, x);
  if (kind == MISCORDER_UPGRADE) begin
    op(TAGDUP_OWNER, CMD_RD_SHARED, y);
    op(TAGDUP_RU, CMD_RD_SHARED, y);
  end else begin
    op(TAGDUP_OWNER, CMD_RD_UNIQUE, y);
    if (kind != MISCORDER_EVICT) op(TAGDUP_OWNER, CMD_STORE, y);
  end
  if (!allocate && round / 2 % 2 == 0) op(TAGDUP_OWNER, CMD_RD_UNIQUE, x);
  if (!(early && variant == 0)) miscorder_fill(set, allocate ? 15 : 14);
  tagdup_ways(set, y, ways);
  if (ways.size() != 1) begin
    miscorder_fail($sformatf("%s: test setup: %0d entries of Y after the fill", what, ways.size()));
    return;
  end
  way_y = ways[0];

  // watch the ports from here on
  tb_before   = tb_errors;
  sb_before   = bz_tb_sb_pkg::sb_errors;
  kept_before = miscorder_kept;
  miscorder_snoops.delete();
  miscorder_line      = y;
  miscorder_x         = x;
  miscorder_probe     = probe;
  miscorder_req_at    = -1;
  miscorder_x_req_at  = -1;
  miscorder_sent_at   = -1;
  miscorder_sent_op   = -1;
  miscorder_sent_hid  = -1;
  miscorder_probe_req_at = -1;
  miscorder_wb_beats  = 0;
  miscorder_wb_data_at = -1;
  miscorder_got_at    = -1;
  miscorder_ack_at    = -1;
  miscorder_wb_txn    = -1;
  miscorder_wb_send_data_at = -1;
  miscorder_wb_comp_at = -1;
  miscorder_requester = kind inside {MISCORDER_ATOMIC, MISCORDER_EARLY_ATOMIC} ? TAGDUP_ATOMIC :
      kind inside {MISCORDER_RU, MISCORDER_UPGRADE, MISCORDER_EARLY_FWD_UNIQUE} ? TAGDUP_RU :
      kind inside {MISCORDER_RS, MISCORDER_EARLY_FWD_SHARED} ? TAGDUP_RS : kind == MISCORDER_EARLY_FWD_ONCE ? TAGDUP_RO : -1;
  tagdup_line = y;
  tagdup_io_value.delete();
  miscorder_watch = 1;
  from = cycle;

  // Y's transaction, held open, up to the evidence of its lookup
  case (kind)
    MISCORDER_WB, MISCORDER_DRAIN, MISCORDER_EVICT: begin
      u_mesh.rsp_hold[TAGDUP_OWNER] = hold;
      push(TAGDUP_OWNER, kind == MISCORDER_EVICT ? CMD_EVICT : CMD_WRITEBACK, y);
      while (miscorder_sent_at < 0 && cycle - from < MISCORDER_EVENT_WAIT) @(posedge clk);
      ok = miscorder_sent_at >= 0;
    end
    MISCORDER_WB_EARLY: begin
      // X's allocation recalls Y, the set's only single-holder way, and takes the injection
      snoop_delay_extra[TAGDUP_OWNER] = hold;
      apb_wr(12'h028, arm_value(mask));
      push(TAGDUP_OWNER, CMD_RD_UNIQUE, x);
      push(TAGDUP_OWNER, CMD_WRITEBACK, y);
      while (miscorder_x_req_at < 0 && cycle - from < MISCORDER_EVENT_WAIT) @(posedge clk);
      if (variant == 0) req_delay_extra[TAGDUP_OWNER] = hold + 400;
      while (miscorder_find_snoop(1, TAGDUP_OWNER, `BZ_SNP_RECALL) < 0 && cycle - from < MISCORDER_EVENT_WAIT)
        @(posedge clk);
      ok = miscorder_x_req_at >= 0 && miscorder_find_snoop(1, TAGDUP_OWNER, `BZ_SNP_RECALL) >= 0;
    end
    MISCORDER_EARLY_FWD_UNIQUE, MISCORDER_EARLY_FWD_SHARED, MISCORDER_EARLY_FWD_ONCE, MISCORDER_EARLY_IO_READ,
    MISCORDER_EARLY_IO_WRITE, MISCORDER_EARLY_ATOMIC: begin
      // agent 8's WriteBack held in the mesh until after the correction
      req_delay_extra[TAGDUP_OWNER] = hold + MISCORDER_EARLY_DELAY;
      push(TAGDUP_OWNER, CMD_WRITEBACK, y);
      while (!bz_tb_agent_pkg::models[TAGDUP_OWNER].wbb_live.exists(y) && cycle - from < MISCORDER_EVENT_WAIT)
        @(posedge clk);
      ok = bz_tb_agent_pkg::models[TAGDUP_OWNER].wbb_live.exists(y);
      repeat (3) @(posedge clk);
      if (ok) miscorder_early_request(kind, set, y, round, what, ok);
    end
    MISCORDER_ATOMIC: begin
      if (variant == 0) begin
        rsp_delay_extra[TAGDUP_ATOMIC] = hold;
        bz_tb_agent_pkg::models[TAGDUP_ATOMIC].atomic_data_hold = hold / 2;
      end else begin
        snoop_delay_extra[TAGDUP_OWNER] = hold;
      end
      push_atomic(TAGDUP_ATOMIC, y, `BZ_AOP_ADD, 1, 8, 64'h1);
      while (miscorder_find_snoop(0, TAGDUP_OWNER, -1) < 0 && cycle - from < MISCORDER_EVENT_WAIT) @(posedge clk);
      ok = miscorder_find_snoop(0, TAGDUP_OWNER, -1) >= 0;
    end
    MISCORDER_IO_WRITE: begin
      snoop_delay_extra[TAGDUP_OWNER] = hold;
      tagdup_io_value.push_back(io_pattern(y, 2 * round));
      void'(io_write(TAGDUP_IO_WRITE_ID, y, io_pattern(y, 2 * round)));
      while (miscorder_find_snoop(0, TAGDUP_OWNER, -1) < 0 && cycle - from < MISCORDER_EVENT_WAIT) @(posedge clk);
      ok = miscorder_find_snoop(0, TAGDUP_OWNER, -1) >= 0;
    end
    default: begin
      if (variant == 0) rsp_delay_extra[miscorder_requester] = hold;
      else snoop_delay_extra[TAGDUP_OWNER] = hold;
      push(miscorder_requester, kind == MISCORDER_UPGRADE ? CMD_UPGRADE : kind == MISCORDER_RS ? CMD_RD_SHARED : CMD_RD_UNIQUE, y);
      while (miscorder_find_snoop(0, TAGDUP_OWNER, -1) < 0 && cycle - from < MISCORDER_EVENT_WAIT) @(posedge clk);
      ok = miscorder_find_snoop(0, TAGDUP_OWNER, -1) >= 0;
    end
  endcase
  if (!ok) miscorder_fail($sformatf("%s: test setup: no sign of the lookup of the %s within %0d cycles (snoops of Y:%s)",
                                what, miscorder_kind_name(kind), MISCORDER_EVENT_WAIT, miscorder_snoop_text()));

  // the injection, into X's placed entry by agent 1's ReadOnce or into X's allocation by agent 8
  if (ok && allocate && kind != MISCORDER_WB_EARLY) begin
    apb_wr(12'h028, arm_value(mask));
    push(TAGDUP_OWNER, CMD_RD_UNIQUE, x);
  end else if (ok && !allocate) begin
    apb_wr(12'h028, arm_value(mask));
    push(early ? MISCORDER_EARLY_INJECTOR : MISCORDER_INJECTOR, CMD_RD_ONCE, x);
  end
  if (ok) miscorder_wait_disarm(what, ok);
  if (ok) begin
    tagdup_ways(set, x, ways);
    if (ways.size() != 1) begin
      miscorder_fail($sformatf("%s: test setup: %0d entries of X after the injection", what, ways.size()));
      ok = 0;
    end else begin
      way_x = ways[0];
    end
  end

  // the correcting read, and the set it leaves
  twice = 0;
  probe_done = -1;
  if (early) begin
    tb_before   = tb_errors;
    sb_before   = bz_tb_sb_pkg::sb_errors;
    kept_before = miscorder_kept;
  end
  if (ok) begin
    push(TAGDUP_PROBE_READER, CMD_RD_ONCE, probe);
    miscorder_wait_result(TAGDUP_PROBE_READER, probe, cycle, what, ok);
    probe_done = cycle;
  end
  if (ok) begin
    tagdup_ways(set, y, ways);
    twice = ways.size() > 1;
    case (kind)
      MISCORDER_RU: miscorder_expect_entries(set, x, y, way_y, `BZ_ST_UNIQUE, miscorder_agents(TAGDUP_RU), what);
      MISCORDER_UPGRADE: miscorder_expect_entries(set, x, y, way_y, `BZ_ST_UNIQUE, miscorder_agents(TAGDUP_RU), what);
      MISCORDER_RS: miscorder_expect_entries(set, x, y, way_y, `BZ_ST_PTR, miscorder_agents(TAGDUP_OWNER, TAGDUP_RS), what);
      default: miscorder_expect_entries(set, x, y, way_x, `BZ_ST_UNIQUE, miscorder_agents(TAGDUP_OWNER), what);
    endcase
    miscorder_expect_one_single(x, way_x, what);
  end

  // Misses of the full set recall the new entry, the only single-holder way that is not busy, once
  // the request that took the injection has ended. The first finds Y's old way Invalid after a
  // WriteBack or Evict and takes it.
  if (ok && new_entry && !(early || kind == MISCORDER_WB_EARLY || kind == MISCORDER_DRAIN && variant == 0)) begin
    miscorder_wait_result(allocate ? TAGDUP_OWNER : MISCORDER_INJECTOR, x, from, what, ok);
    repeat (30) @(posedge clk);
    miscorder_misses(set, misses, 0);
  end

  // a drain of agent 8's cluster, with the new entry in place or just recalled
  if (kind == MISCORDER_DRAIN) begin
    repeat (20) @(posedge clk);
    drain_start(MISCORDER_DRAIN_MASK);
    miscorder_drain_done(what);
  end

  // later requests of Y, behind the WriteBack where it has not reached the home yet
  if (kind == MISCORDER_WB_EARLY || early) begin
    while (miscorder_req_at < 0 && cycle - from < 2 * MISCORDER_EVENT_WAIT) @(posedge clk);
    if (miscorder_req_at < 0) miscorder_fail($sformatf("%s: the WriteBack did not reach the home", what));
  end
  if (early && miscorder_req_at >= 0) miscorder_early_answer(set, y, what);
  if (early && variant == 0) begin
    push(TAGDUP_RU, CMD_WAIT, y, 20);
    push(TAGDUP_RU, CMD_RD_UNIQUE, y);
    push(TAGDUP_RS, CMD_WAIT, y, 22);
    push(TAGDUP_RS, CMD_RD_SHARED, y);
  end else begin
    miscorder_behind(kind, y, 20);
  end

  // every request completes and every burst is answered
  repeat (60) @(posedge clk);
  wait_idle(TAGDUP_WAIT);
  u_io.wait_all(ok, TAGDUP_WAIT);
  if (!ok) begin
    tb_error($sformatf("%s: the I/O port did not finish", what));
    finish_test();
  end
  wait_idle(TAGDUP_WAIT);
  miscorder_watch = 0;

  // the scenario the round is for
  reached = 0;
  case (kind)
    MISCORDER_WB: begin
      reached = miscorder_fence_reached(probe_done);
      miscorder_fence_rule(what);
    end
    MISCORDER_WB_EARLY: begin
      s = miscorder_find_snoop(1, TAGDUP_OWNER, `BZ_SNP_RECALL);
      reached = s >= 0 && miscorder_snoops[s].wbb && miscorder_req_at >= 0 && probe_done >= 0 &&
          (variant == 0 ? miscorder_req_at > miscorder_snoops[s].answered && miscorder_req_at > probe_done :
                          miscorder_req_at < miscorder_snoops[s].answered && probe_done < miscorder_snoops[s].answered);
    end
    MISCORDER_EVICT: begin
      s = miscorder_find_snoop(1, TAGDUP_OWNER, `BZ_SNP_RECALL);
      reached = s >= 0 && miscorder_sent_op == int'(`BZ_RSP_COMP) && miscorder_snoops[s].at > miscorder_sent_at &&
          (miscorder_got_at < 0 || miscorder_snoops[s].at < miscorder_got_at);
    end
    MISCORDER_ATOMIC, MISCORDER_IO_WRITE: begin
      int t;
      s = miscorder_find_snoop(1, TAGDUP_OWNER, `BZ_SNP_RECALL);
      t = miscorder_find_snoop(0, TAGDUP_OWNER, -1);
      if (kind == MISCORDER_ATOMIC && variant == 0)
        reached = s >= 0 && (miscorder_ack_at < 0 || miscorder_snoops[s].at < miscorder_ack_at);
      else
        reached = s >= 0 && t >= 0 && (miscorder_snoops[t].answered < 0 || miscorder_snoops[s].at < miscorder_snoops[t].answered);
    end
    MISCORDER_DRAIN: begin
      if (variant == 0) begin
        s = miscorder_find_snoop(0, TAGDUP_OWNER, `BZ_SNP_RECALL);
        reached = s >= 0 && miscorder_done_at >= 0 && miscorder_snoops[s].at < miscorder_done_at;
      end else begin
        reached = miscorder_fence_reached(probe_done);
      end
      miscorder_fence_rule(what);
      miscorder_expect_undrained(set, what);
      drain_stop(what);
    end
    MISCORDER_RU, MISCORDER_RS, MISCORDER_UPGRADE:
      reached = probe_done >= 0 && (miscorder_ack_at < 0 || probe_done < miscorder_ack_at);
    default: begin
      s = miscorder_find_snoop(0, TAGDUP_OWNER, miscorder_early_op(kind));
      reached = s >= 0 && miscorder_snoops[s].wbb && miscorder_req_at >= 0 && probe_done >= 0 &&
          miscorder_req_at > miscorder_snoops[s].answered && miscorder_req_at > probe_done;
    end
  endcase
  if (reached) miscorder_reached++;
  else
    miscorder_fail($sformatf("%s: scenario not reached (%s sent %0d and delivered %0d, WbData in %0d, WriteBack or Evict at %0d, CompAck at %0d, correcting read at %0d and done %0d, snoops of Y:%s)",
                         what, miscorder_sent_op < 0 ? "no SendData or Comp" : miscorder_sent_op == int'(`BZ_RSP_COMP) ? "Comp" : "SendData",
                         miscorder_sent_at, miscorder_got_at, miscorder_wb_data_at, miscorder_req_at, miscorder_ack_at,
                         miscorder_probe_req_at, probe_done, miscorder_snoop_text()));
  $display("[%0d] round %0d: owner's %s sent %0d and delivered %0d, WbData in %0d, WriteBack or Evict at %0d, requester's CompAck at %0d, correcting read at %0d and done %0d, snoops of Y:%s",
           cycle, round, miscorder_sent_op < 0 ? "response" : miscorder_sent_op == int'(`BZ_RSP_COMP) ? "Comp" : "SendData",
           miscorder_sent_at, miscorder_got_at, miscorder_wb_data_at, miscorder_req_at, miscorder_ack_at, miscorder_probe_req_at,
           probe_done, miscorder_snoop_text());

  // relaxed with a new entry of Y or with Y held twice: errors of lost coherence
  tb_raised = tb_errors - tb_before - (miscorder_kept - kept_before);
  sb_raised = int'(bz_tb_sb_pkg::sb_errors) - sb_before;
  if (new_entry || twice) begin
    tb_errors = tb_before + (miscorder_kept - kept_before);
    bz_tb_sb_pkg::sb_errors = sb_before;
    miscorder_relaxed_tb += tb_raised;
    miscorder_relaxed_sb += sb_raised;
  end
  $display("[%0d] round %0d: %0d agent errors and %0d scoreboard errors raised during the traffic%s", cycle, round,
           tb_raised, sb_raised, new_entry || twice ? ", relaxed as loss of coherence" : "");

  // never relaxed: credits and memory accesses
  tagdup_audit(what);
  miscorder_clear_delays();
  apb_wr(12'h040, 32'h0000_0003);
endtask

task automatic test_ecc_miscorrect_order(int kind, int rounds);
  int bits[4] = '{0, 1, 2, 3};
  int holds[3] = '{1000, 1300, 1600};
  int hold[4];
  int misses[4];
  int only;
  int ran;
  model_off = 1;
  mem_lat_min = 20;
  mem_lat_max = 200;
  wait_home_ready();
  wait_idle();
  for (int c = 0; c < 6; c++) tagdup_link_base[c] = tagdup_link(c);
  tagdup_audit("before the first round");
  for (int i = 3; i > 0; i--) begin
    int j;
    int swap;
    j = int'(rnd(i + 1));
    swap = bits[i];
    bits[i] = bits[j];
    bits[j] = swap;
  end
  // the draws of every round come first, so that +miscorder_round=N runs round N alone as in the whole test
  for (int round = 0; round < rounds; round++) begin
    hold[round]   = holds[rnd(3)];
    misses[round] = 2 + int'(rnd(2));
  end
  if (!$value$plusargs("miscorder_round=%d", only)) only = -1;
  ran = 0;
  for (int round = 0; round < rounds; round++) begin
    if (only >= 0 && round != only) continue;
    miscorder_round(kind, round, bits[round % 4], hold[round], round % 2, misses[round]);
    ran++;
  end
  $display("miscorrection during the %s: %0d rounds run, %0d reached their scenario; %0d agent and %0d scoreboard errors relaxed",
           miscorder_kind_name(kind), ran, miscorder_reached, miscorder_relaxed_tb, miscorder_relaxed_sb);
endtask

// one call of the test task, because each call is inlined into the group's coroutine
task automatic run_test_ecc_order(string name, output bit found);
  int kind;
  int rounds;
  found  = 1;
  rounds = 2;
  case (name)
    "ecc_miscorrect_order_writeback": begin
      kind   = MISCORDER_WB;
      rounds = 4;
    end
    "ecc_miscorrect_order_writeback_early": begin
      kind   = MISCORDER_WB_EARLY;
      rounds = 4;
    end
    "ecc_miscorrect_order_evict": kind = MISCORDER_EVICT;
    "ecc_miscorrect_order_atomic": begin
      kind   = MISCORDER_ATOMIC;
      rounds = 4;
    end
    "ecc_miscorrect_order_io_write": kind = MISCORDER_IO_WRITE;
    "ecc_miscorrect_order_read_unique": kind = MISCORDER_RU;
    "ecc_miscorrect_order_read_shared": kind = MISCORDER_RS;
    "ecc_miscorrect_order_upgrade": kind = MISCORDER_UPGRADE;
    "ecc_miscorrect_order_drain": kind = MISCORDER_DRAIN;
    "ecc_miscorrect_order_writeback_forward": begin
      kind   = MISCORDER_EARLY_FWD_UNIQUE;
      rounds = 4;
    end
    "ecc_miscorrect_order_writeback_fwd_shared": begin
      kind   = MISCORDER_EARLY_FWD_SHARED;
      rounds = 4;
    end
    "ecc_miscorrect_order_writeback_fwd_once": begin
      kind   = MISCORDER_EARLY_FWD_ONCE;
      rounds = 4;
    end
    "ecc_miscorrect_order_writeback_io_read": begin
      kind   = MISCORDER_EARLY_IO_READ;
      rounds = 4;
    end
    "ecc_miscorrect_order_writeback_io_write": begin
      kind   = MISCORDER_EARLY_IO_WRITE;
      rounds = 4;
    end
    "ecc_miscorrect_order_writeback_atomic": begin
      kind   = MISCORDER_EARLY_ATOMIC;
      rounds = 4;
    end
    default: found = 0;
  endcase
  if (found) test_ecc_miscorrect_order(kind, rounds);
endtask
