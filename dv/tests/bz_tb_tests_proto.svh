// snoop and response probes
typedef struct {
  logic [39:0] la;
  int          op;
  int          target;
  int          hid;
  longint      sent;
  longint      answered;
  bit          wbb;
  bit          data_home;
} proto_snoop_t;

localparam int PATH_COMP_RCRED = 0;
localparam int PATH_COMP_ERR_RCRED = 1;
localparam int PATH_COMP_NO_RCRED = 2;
localparam int PATH_CREDIT_RCRED = 3;
localparam int PATH_CREDIT_GRANT = 4;
localparam int PATH_CREDIT_BOTH = 5;
localparam int PATH_CREDIT_RETURN = 6;
localparam int PATHS = 7;
localparam int GRANT_SKEW = 16;

proto_snoop_t proto_snoops[$];
int           proto_snoop_open[int];
int           proto_grant_agent[$];
longint       proto_grant_cycle[$];
int           proto_paths[PATHS];
bit           proto_more_seen[N];
longint       proto_rcred_cycle[N][$];
longint       proto_wb_data_cycle[int];
longint       proto_aw_cycle[logic [39:0]];
longint       proto_ar_cycle[logic [39:0]];

always @(posedge clk) begin
  if (!rst_n) begin
    proto_snoop_open.delete();
  end else begin
    if (m_snp_valid) begin
      proto_snoop_t s;
      s.la        = m_snp_flit[`BZ_SNP_LA];
      s.op        = int'(m_snp_flit[`BZ_SNP_OP]);
      s.target    = int'(m_snp_flit[`BZ_SNP_TGT]);
      s.hid       = int'(m_snp_flit[`BZ_SNP_HID]);
      s.sent      = cycle;
      s.answered  = -1;
      s.wbb       = 0;
      s.data_home = 0;
      proto_snoops.push_back(s);
      proto_snoop_open[s.hid * N + s.target] = proto_snoops.size() - 1;
    end
    if (s_rsp_valid && s_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_SNP_RESP) begin
      int k;
      k = int'(s_rsp_flit[`BZ_RSP_HID]) * N + int'(s_rsp_flit[`BZ_RSP_NODE]);
      if (proto_snoop_open.exists(k)) begin
        proto_snoops[proto_snoop_open[k]].answered  = cycle;
        proto_snoops[proto_snoop_open[k]].wbb       = s_rsp_flit[`BZ_RSP_WBB];
        proto_snoops[proto_snoop_open[k]].data_home = s_rsp_flit[`BZ_RSP_DATA_HOME];
        proto_snoop_open.delete(k);
      end
    end
    if (s_rsp_valid && s_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_CREDIT_RET) proto_paths[PATH_CREDIT_RETURN]++;
    if (s_req_valid && s_req_flit[`BZ_REQ_MORE]) proto_more_seen[s_req_flit[`BZ_REQ_SRC]] = 1;
    if (s_dat_valid && s_dat_flit[`BZ_DAT_OP] == `BZ_DAT_WB_DATA)
      proto_wb_data_cycle[int'(s_dat_flit[`BZ_DAT_NODE])] = cycle;
    if (m_axi_awvalid && m_axi_awready) proto_aw_cycle[m_axi_awaddr[`BZ_PA_W-1:`BZ_OFF_W]] = cycle;
    if (m_axi_arvalid && m_axi_arready) proto_ar_cycle[m_axi_araddr[`BZ_PA_W-1:`BZ_OFF_W]] = cycle;
    if (m_rsp_valid) begin
      int node;
      node = int'(m_rsp_flit[`BZ_RSP_NODE]);
      case (m_rsp_flit[`BZ_RSP_OP])
        `BZ_RSP_COMP: begin
          if (m_rsp_flit[`BZ_RSP_RCRED] && m_rsp_flit[`BZ_RSP_ERR]) proto_paths[PATH_COMP_ERR_RCRED]++;
          else if (m_rsp_flit[`BZ_RSP_RCRED]) proto_paths[PATH_COMP_RCRED]++;
          else proto_paths[PATH_COMP_NO_RCRED]++;
        end
        `BZ_RSP_CREDIT: begin
          if (m_rsp_flit[`BZ_RSP_RCRED] && m_rsp_flit[`BZ_RSP_GRANT]) proto_paths[PATH_CREDIT_BOTH]++;
          else if (m_rsp_flit[`BZ_RSP_RCRED]) proto_paths[PATH_CREDIT_RCRED]++;
          else proto_paths[PATH_CREDIT_GRANT]++;
          if (m_rsp_flit[`BZ_RSP_RCRED]) proto_rcred_cycle[node].push_back(cycle);
          if (m_rsp_flit[`BZ_RSP_GRANT]) begin
            proto_grant_agent.push_back(node);
            proto_grant_cycle.push_back(cycle);
          end
        end
        default: ;
      endcase
    end
  end
end

// agents snooped for a line with one opcode since a mark in the probe queue
function automatic logic [N-1:0] proto_targets(logic [39:0] la, logic [2:0] snoop_op, int from);
  logic [N-1:0] mask;
  mask = '0;
  for (int i = from; i < proto_snoops.size(); i++)
  if (proto_snoops[i].la == la && proto_snoops[i].op == int'(snoop_op)) mask[proto_snoops[i].target] = 1'b1;
  return mask;
endfunction

function automatic int proto_snoop_count(logic [39:0] la, int from);
  int count;
  count = 0;
  for (int i = from; i < proto_snoops.size(); i++) if (proto_snoops[i].la == la) count++;
  return count;
endfunction

// last answer to a snoop of the line since the mark, -1 while one is unanswered
function automatic longint proto_last_answer(logic [39:0] la, logic [2:0] snoop_op, int from);
  longint last;
  last = 0;
  for (int i = from; i < proto_snoops.size(); i++) begin
    if (proto_snoops[i].la != la || proto_snoops[i].op != int'(snoop_op)) continue;
    if (proto_snoops[i].answered < 0) return -1;
    if (proto_snoops[i].answered > last) last = proto_snoops[i].answered;
  end
  return last;
endfunction

function automatic int proto_wbb_answers(logic [39:0] la, logic [2:0] snoop_op, int from);
  int count;
  count = 0;
  for (int i = from; i < proto_snoops.size(); i++)
  if (proto_snoops[i].la == la && proto_snoops[i].op == int'(snoop_op) && proto_snoops[i].wbb) count++;
  return count;
endfunction

function automatic logic [N-1:0] agent_mask(int agents[$]);
  logic [N-1:0] mask;
  mask = '0;
  foreach (agents[i]) mask[agents[i]] = 1'b1;
  return mask;
endfunction

function automatic logic [N-1:0] group_mask(logic [15:0] groups);
  logic [N-1:0] mask;
  mask = '0;
  for (int g = 0; g < 16; g++) if (groups[g]) mask[4*g+:4] = 4'hf;
  return mask;
endfunction

// filter entry of a line read through the back door, -1 when no way holds it
function automatic int proto_entry(logic [39:0] la, output logic [`BZ_ST_W+`BZ_SHARERS_W-1:0] entry);
  logic [`BZ_ROW_W-1:0] row;
  row   = filter_row(int'(la[`BZ_SET_BITS+3:4]));
  entry = '0;
  for (int way = 0; way < `BZ_SF_WAYS; way++) begin
    logic [`BZ_ENT_DATA_W-1:0] d;
    d = row[`BZ_ENT_W*way+:`BZ_ENT_DATA_W];
    if (d[`BZ_SHARERS_W+:`BZ_ST_W] != `BZ_ST_INV &&
        d[`BZ_ENT_DATA_W-1:`BZ_SHARERS_W+`BZ_ST_W] == la[39:`BZ_SET_BITS+4]) begin
      entry = d[`BZ_SHARERS_W+`BZ_ST_W-1:0];
      return way;
    end
  end
  return -1;
endfunction

// the filter entry has the given state and holders, and the model agrees
function automatic void expect_entry(logic [39:0] la, logic [`BZ_ST_W-1:0] st, logic [N-1:0] holders,
                                     string what);
  logic [`BZ_ST_W+`BZ_SHARERS_W-1:0] entry;
  int way;
  way = proto_entry(la, entry);
  if (st == `BZ_ST_INV) begin
    if (way >= 0)
      tb_error($sformatf("%s: line %h is in way %0d with state %0d, expected no entry", what, la, way,
                         entry[`BZ_SHARERS_W+:`BZ_ST_W]));
  end else if (way < 0) begin
    tb_error($sformatf("%s: line %h has no filter entry, expected state %0d", what, la, st));
  end else if (int'(entry[`BZ_SHARERS_W+:`BZ_ST_W]) != int'(st) || entry_holders(entry) != holders) begin
    tb_error($sformatf("%s: line %h entry state %0d holders %h, expected state %0d holders %h", what, la,
                       entry[`BZ_SHARERS_W+:`BZ_ST_W], entry_holders(entry), st, holders));
  end
  if (!model_off && (u_refmodel.predicted_state(la) != int'(st) ||
                     (st != `BZ_ST_INV && u_refmodel.predicted_holders(la) != holders)))
    tb_error($sformatf("%s: model predicts state %0d holders %h for line %h, expected state %0d holders %h",
                       what, u_refmodel.predicted_state(la), u_refmodel.predicted_holders(la), la, st,
                       holders));
endfunction

// The model keeps a recalled line's entry until the line is used again, because
// the end of a recall is not visible at the ports, so only the filter is read.
function automatic void expect_no_entry(logic [39:0] la, string what);
  logic [`BZ_ST_W+`BZ_SHARERS_W-1:0] entry;
  int way;
  way = proto_entry(la, entry);
  if (way >= 0)
    tb_error($sformatf("%s: line %h is in way %0d with state %0d, expected no entry", what, la, way,
                       entry[`BZ_SHARERS_W+:`BZ_ST_W]));
endfunction

function automatic void expect_no_memory_write(logic [39:0] la, longint since, string what);
  if (proto_aw_cycle.exists(la) && proto_aw_cycle[la] >= since)
    tb_error($sformatf("%s: line %h written to memory at cycle %0d", what, la, proto_aw_cycle[la]));
endfunction

// ReadOnce from memory and from an owner
task automatic test_basic_read_once();
  logic [39:0] la;
  logic [511:0] value;
  int mark;
  longint start;
  mesh_fixed = 1;
  wait_home_ready();

  // invalid line, nothing allocated
  la = line_of_slice(600);
  mark = proto_snoops.size();
  op(0, CMD_RD_ONCE, la);
  expect_grant(0, `BZ_GRANT_COPY, "ReadOnce of an invalid line");
  expect_value(0, mem_line(la), "ReadOnce of an invalid line");
  expect_state(0, la, ST_I, "ReadOnce of an invalid line");
  if (!first_ar.exists(la)) tb_error("ReadOnce of an invalid line read no memory");
  if (proto_snoop_count(la, mark) != 0) tb_error("ReadOnce of an invalid line sent a snoop");
  expect_entry(la, `BZ_ST_INV, '0, "ReadOnce of an invalid line");
  op(1, CMD_RD_SHARED, la);
  expect_grant(1, `BZ_GRANT_E, "ReadShared after a ReadOnce of an invalid line");

  // pointer form with two pointers and with one
  la = line_of_slice(601);
  op(1, CMD_RD_SHARED, la);
  op(2, CMD_RD_SHARED, la);
  mark = proto_snoops.size();
  op(3, CMD_RD_ONCE, la);
  expect_grant(3, `BZ_GRANT_COPY, "ReadOnce of a two-pointer line");
  expect_value(3, mem_line(la), "ReadOnce of a two-pointer line");
  expect_states('{1, 2}, la, ST_S, "ReadOnce of a two-pointer line");
  expect_state(3, la, ST_I, "ReadOnce of a two-pointer line");
  if (proto_snoop_count(la, mark) != 0) tb_error("ReadOnce of a two-pointer line sent a snoop");
  expect_entry(la, `BZ_ST_PTR, agent_mask('{1, 2}), "ReadOnce of a two-pointer line");
  op(2, CMD_EVICT, la);
  op(4, CMD_RD_ONCE, la);
  expect_grant(4, `BZ_GRANT_COPY, "ReadOnce of a one-pointer line");
  expect_value(4, mem_line(la), "ReadOnce of a one-pointer line");
  expect_entry(la, `BZ_ST_PTR, agent_mask('{1}), "ReadOnce of a one-pointer line");

  // a sharer that dropped its copy silently reads once and stays named
  op(1, CMD_DROP, la);
  op(1, CMD_RD_ONCE, la);
  expect_grant(1, `BZ_GRANT_COPY, "ReadOnce by a silently dropped sharer");
  expect_value(1, mem_line(la), "ReadOnce by a silently dropped sharer");
  expect_state(1, la, ST_I, "ReadOnce by a silently dropped sharer");
  expect_entry(la, `BZ_ST_PTR, agent_mask('{1}), "ReadOnce by a silently dropped sharer");

  // coarse form, from inside and outside the marked groups
  la = line_of_slice(602);
  op(1, CMD_RD_SHARED, la);
  op(5, CMD_RD_SHARED, la);
  op(9, CMD_RD_SHARED, la);
  mark = proto_snoops.size();
  op(13, CMD_RD_ONCE, la);
  op(6, CMD_RD_ONCE, la);
  expect_grant(13, `BZ_GRANT_COPY, "ReadOnce of a coarse line");
  expect_value(13, mem_line(la), "ReadOnce of a coarse line");
  expect_grant(6, `BZ_GRANT_COPY, "ReadOnce of a coarse line from a marked group");
  expect_value(6, mem_line(la), "ReadOnce of a coarse line from a marked group");
  expect_states('{1, 5, 9}, la, ST_S, "ReadOnce of a coarse line");
  expect_states('{6, 13}, la, ST_I, "ReadOnce of a coarse line");
  if (proto_snoop_count(la, mark) != 0) tb_error("ReadOnce of a coarse line sent a snoop");
  expect_entry(la, `BZ_ST_COARSE, group_mask(16'h0007), "ReadOnce of a coarse line");

  // exclusive and modified owners forward and keep their state
  la = line_of_slice(603);
  op(4, CMD_RD_UNIQUE, la);
  mark  = proto_snoops.size();
  start = cycle;
  op(5, CMD_RD_ONCE, la);
  expect_grant(5, `BZ_GRANT_COPY, "ReadOnce of an exclusive line");
  expect_value(5, mem_line(la), "ReadOnce of an exclusive line");
  expect_state(4, la, ST_E, "owner after a ReadOnce");
  if (proto_targets(la, `BZ_SNP_FWD_ONCE, mark) != agent_mask('{4}))
    tb_error("ReadOnce of an exclusive line sent no SnpFwdOnce to the owner");
  if (proto_ar_cycle.exists(la) && proto_ar_cycle[la] >= start) tb_error("ReadOnce of an exclusive line read memory");
  expect_entry(la, `BZ_ST_UNIQUE, agent_mask('{4}), "ReadOnce of an exclusive line");

  op(4, CMD_STORE, la);
  value = last_value[la];
  start = cycle;
  op(7, CMD_RD_ONCE, la);
  expect_grant(7, `BZ_GRANT_COPY, "ReadOnce of a modified line");
  expect_value(7, value, "ReadOnce of a modified line");
  expect_state(4, la, ST_M, "owner after a ReadOnce of its modified line");
  expect_no_memory_write(la, start, "ReadOnce of a modified line");
  expect_entry(la, `BZ_ST_UNIQUE, agent_mask('{4}), "ReadOnce of a modified line");
  op(8, CMD_RD_SHARED, la);
  expect_value(8, value, "ReadShared after a ReadOnce of a modified line");
endtask

// third sharer conversion and invalidation of every group count
task automatic test_sharers_coarse();
  longint conversions;
  longint snoops;
  int mark;
  int sent_before;
  int total_snoops;
  mesh_fixed = 1;
  wait_home_ready();
  count_event(0, 8'h15);
  count_event(1, 8'h12);
  sent_before = proto_snoops.size();

  for (int n = 1; n <= 16; n++) begin
    logic [39:0] la;
    logic [15:0] groups;
    int readers[$];
    int requester;
    logic [N-1:0] expected;
    string what;
    la   = line_of_slice(620 + n);
    what = $sformatf("%0d groups", n);
    readers.delete();
    if (n == 1) readers = '{0, 1, 2};
    else if (n == 2) readers = '{4, 0, 5};
    else for (int g = 0; g < n; g++) readers.push_back(4 * g + (n + g) % 4);
    groups = '0;
    foreach (readers[i]) groups[readers[i] / 4] = 1'b1;

    op(readers[0], CMD_RD_SHARED, la);
    op(readers[1], CMD_RD_SHARED, la);
    expect_entry(la, `BZ_ST_PTR, agent_mask('{readers[0], readers[1]}), {what, ", two pointers"});
    for (int i = 2; i < readers.size(); i++) op(readers[i], CMD_RD_SHARED, la);
    expect_entry(la, `BZ_ST_COARSE, group_mask(groups), {what, ", coarse"});

    // a new agent of a marked group leaves the vector unchanged
    if (n <= 8) begin
      int extra;
      bit listed;
      extra  = (readers[0] / 4) * 4 + (readers[0] + 2) % 4;
      listed = 0;
      foreach (readers[i]) if (readers[i] == extra) listed = 1;
      if (!listed) begin
        op(extra, CMD_RD_SHARED, la);
        expect_grant(extra, `BZ_GRANT_S, {what, ", sharer of a marked group"});
        expect_entry(la, `BZ_ST_COARSE, group_mask(groups), {what, ", sharer of a marked group"});
      end
    end

    // the requester alternates between a sharer and an agent outside every marked group
    if (n % 2 == 0 || n == 16) requester = readers[readers.size() - 1];
    else requester = 4 * n + 1;
    expected = group_mask(groups);
    expected[requester] = 1'b0;
    mark = proto_snoops.size();
    op(requester, CMD_RD_UNIQUE, la);
    expect_grant(requester, `BZ_GRANT_E, {what, ", ReadUnique"});
    if (proto_targets(la, `BZ_SNP_INV, mark) != expected)
      tb_error($sformatf("%s: SnpInv sent to %h, expected %h", what, proto_targets(la, `BZ_SNP_INV, mark),
                         expected));
    if (proto_snoop_count(la, mark) != $countones(expected))
      tb_error($sformatf("%s: %0d snoops for %0d agents", what, proto_snoop_count(la, mark),
                         $countones(expected)));
    for (int a = 0; a < N; a++) if (a != requester) expect_state(a, la, ST_I, {what, ", after ReadUnique"});
    expect_entry(la, `BZ_ST_UNIQUE, agent_mask('{requester}), {what, ", after ReadUnique"});
    $display("%s: %0d SnpInv, one answer each", what, proto_snoop_count(la, mark));
  end

  // a listed pointer that dropped its copy reads again
  begin
    logic [39:0] la;
    la = line_of_slice(640);
    op(10, CMD_RD_SHARED, la);
    op(20, CMD_RD_SHARED, la);
    op(10, CMD_DROP, la);
    op(10, CMD_RD_SHARED, la);
    expect_grant(10, `BZ_GRANT_S, "listed pointer reading again");
    expect_entry(la, `BZ_ST_PTR, agent_mask('{10, 20}), "listed pointer reading again");
  end

  read_count(0, conversions);
  read_count(1, snoops);
  total_snoops = proto_snoops.size() - sent_before;
  $display("conversions counted %0d (expected 16), snoops counted %0d, seen %0d", conversions, snoops,
           total_snoops);
  if (conversions != 16) tb_error($sformatf("%0d conversions counted, expected 16", conversions));
  if (snoops != longint'(total_snoops))
    tb_error($sformatf("snoop counter %0d, %0d snoops seen at the port", snoops, total_snoops));
endtask

// Between two grants to one agent, every other agent that stayed eligible the
// whole time must get a grant. The model's view of a release can lead the home's
// by a few cycles, so eligibility counts from GRANT_SKEW cycles before the first grant.
task automatic watch_grants(int agents[$], output int pool_max, output int low, output int high);
  int first;
  int counts[int];
  longint streak[int];
  longint last_grant[int];
  int pairs;
  int waiting;
  int overtaken;
  first     = proto_grant_agent.size();
  waiting   = 0;
  pool_max  = 0;
  pairs     = 0;
  overtaken = 0;
  foreach (agents[i]) begin
    counts[agents[i]]     = 0;
    streak[agents[i]]     = -1;
    last_grant[agents[i]] = -1;
  end
  repeat (2) @(posedge clk);
  while (!all_idle()) begin
    int pool;
    bit all_busy;
    @(posedge clk);
    pool = u_refmodel.model.definitely_live(-1);
    for (int a = 0; a < N; a++) pool += u_refmodel.model.shared_unused[a];
    if (pool > pool_max) pool_max = pool;

    // eligibility streaks while every agent still has reads to send
    all_busy = 1;
    foreach (agents[i]) if (cmd_q[agents[i]].size() == 0) all_busy = 0;
    foreach (agents[i]) begin
      int b;
      bit eligible;
      b = agents[i];
      eligible = all_busy && u_refmodel.model.more_flag[b] &&
          u_refmodel.model.definitely_live(b) + u_refmodel.model.shared_unused[b] < 4;
      if (!eligible) streak[b] = -1;
      else if (streak[b] < 0) streak[b] = cycle;
    end

    for (int i = first; i < proto_grant_agent.size(); i++) begin
      int a;
      a = proto_grant_agent[i];
      if (!counts.exists(a) || !all_busy) continue;
      counts[a]++;
      if (last_grant[a] >= 0) begin
        pairs++;
        foreach (agents[j]) begin
          int b;
          b = agents[j];
          if (b == a || streak[b] < 0 || streak[b] > last_grant[a] - GRANT_SKEW) continue;
          waiting++;
          if (last_grant[b] > last_grant[a]) continue;
          overtaken++;
          if (overtaken <= 4)
            tb_error($sformatf("agent %0d granted at %0d and %0d, agent %0d eligible since %0d got none between",
                               a, last_grant[a], proto_grant_cycle[i], b, streak[b]));
        end
      end
      last_grant[a] = proto_grant_cycle[i];
    end
    first = proto_grant_agent.size();
  end
  wait_idle();
  low  = 1 << 30;
  high = 0;
  foreach (agents[i]) begin
    if (counts[agents[i]] < low) low = counts[agents[i]];
    if (counts[agents[i]] > high) high = counts[agents[i]];
  end
  $display("round robin: %0d pairs of grants to one agent, %0d eligible agents waiting across them, %0d passed over",
           pairs, waiting, overtaken);
  if (pairs == 0 || waiting == 0) tb_error("no pair of grants to one agent had another agent waiting across it");
endtask

// credit paths, grants, the limit per agent, an empty pool and round robin
task automatic test_credits();
  logic [39:0] la;
  longint granted;
  longint wb_at;
  int pool_max;
  int held_max;
  int out_max;
  int low;
  int high;
  int phase_agents[$];
  errors_expected = 1;
  mesh_fixed = 1;
  mem_fixed  = 1;
  mem_latency = 100;
  wait_home_ready();
  count_event(0, 8'h1b);

  // reserved credit in Comp, in Credit after CompAck and after the write-back data
  la = line_of_slice(660);
  op(0, CMD_RD_SHARED, la);
  op(0, CMD_EVICT, la);
  op(0, CMD_RAW, la, 7);
  expect_no_data(0, 1, "unknown opcode on the reserved credit");
  op(1, CMD_RD_UNIQUE, la);
  op(1, CMD_STORE, la);
  op(1, CMD_WRITEBACK, la);
  if (!last_result(1).data) tb_error("WriteBack on the reserved credit got no SendData");
  wb_at = proto_wb_data_cycle.exists(1) ? proto_wb_data_cycle[1] : -1;
  if (proto_rcred_cycle[1].size() == 0) tb_error("no Credit returned the reserved credit of the WriteBack");
  else if (wb_at < 0 || proto_rcred_cycle[1][proto_rcred_cycle[1].size()-1] < wb_at)
    tb_error($sformatf("reserved credit of the WriteBack returned at %0d, write-back data at %0d",
                       proto_rcred_cycle[1][proto_rcred_cycle[1].size()-1], wb_at));
  op(2, CMD_RD_SHARED, la);
  op(3, CMD_RD_SHARED, la);
  op(3, CMD_UPGRADE, la);
  expect_no_data(3, 0, "Upgrade on the reserved credit");

  // an agent whose requests all say more = 0 is never granted a credit
  la = line_of_slice(661);
  op(20, CMD_RD_SHARED, la);
  op(20, CMD_EVICT, la);

  // one agent with twelve reads in flight holds at most four shared credits
  mem_latency = 300;
  max_outstanding = 16;
  held_max = 0;
  out_max = 0;
  for (int i = 0; i < 12; i++) push(10, CMD_RD_SHARED, line_of_slice(670 + i));
  repeat (2) @(posedge clk);
  while (!all_idle()) begin
    int held;
    @(posedge clk);
    held = bz_tb_agent_pkg::models[10].shared_credit;
    for (int t = 0; t < 16; t++)
    if (bz_tb_agent_pkg::models[10].txn_table[t].busy && bz_tb_agent_pkg::models[10].txn_table[t].shared)
      held++;
    if (held > held_max) held_max = held;
    if (bz_tb_agent_pkg::models[10].outstanding > out_max) out_max = bz_tb_agent_pkg::models[10].outstanding;
  end
  wait_idle();
  $display("single agent: at most %0d shared credits held, %0d requests outstanding", held_max, out_max);
  if (held_max != 4) tb_error($sformatf("agent held at most %0d shared credits, expected 4", held_max));
  if (out_max != 5) tb_error($sformatf("agent had at most %0d requests outstanding, expected 5", out_max));

  // twelve agents compete for the pool of 24
  mem_latency = 400;
  for (int a = 32; a < 44; a++) begin
    phase_agents.push_back(a);
    for (int i = 0; i < 16; i++) push(a, CMD_RD_SHARED, line_of_slice(700 + 16 * (a - 32) + i));
  end
  watch_grants(phase_agents, pool_max, low, high);
  $display("pool: at most %0d of 24 entries held, grants per agent while all waited %0d to %0d", pool_max,
           low, high);
  if (pool_max != 24) tb_error($sformatf("pool held at most %0d entries, expected 24", pool_max));
  if (high == 0) tb_error("no grant while all twelve agents waited");
  if (high - low > 2) tb_error($sformatf("round robin gave %0d to %0d grants per agent", low, high));

  // every agent that got a grant had said more = 1
  foreach (proto_grant_agent[i]) begin
    if (!proto_more_seen[proto_grant_agent[i]])
      tb_error($sformatf("agent %0d granted a credit without ever sending more = 1", proto_grant_agent[i]));
  end
  foreach (proto_grant_agent[i])
  if (proto_grant_agent[i] == 20) tb_error("agent 20 granted a credit after requests with more = 0");

  read_count(0, granted);
  $display("credit paths: Comp rcred %0d, Comp err rcred %0d, Comp no rcred %0d, Credit rcred %0d, grant %0d, both %0d, CreditReturn %0d",
           proto_paths[PATH_COMP_RCRED], proto_paths[PATH_COMP_ERR_RCRED], proto_paths[PATH_COMP_NO_RCRED],
           proto_paths[PATH_CREDIT_RCRED], proto_paths[PATH_CREDIT_GRANT], proto_paths[PATH_CREDIT_BOTH],
           proto_paths[PATH_CREDIT_RETURN]);
  if (granted != longint'(proto_grant_agent.size()))
    tb_error($sformatf("grant counter %0d, %0d grants seen", granted, proto_grant_agent.size()));
  foreach (proto_paths[p])
  if (p != PATH_CREDIT_BOTH && proto_paths[p] == 0) tb_error($sformatf("credit path %0d never taken", p));
endtask

`include "bz_tb_tests_proto_recall.svh"

// An I/O write and an atomic that enter after START invalidate lines of masked
// agents whose snoop answers are held back until long after the walk has passed.
task automatic test_drain_waits_io_snoop();
  logic [39:0] io_line;
  logic [39:0] atomic_line;
  logic [511:0] value;
  logic [511:0] pattern;
  bz_tb_io_pkg::bz_tb_io_txn t;
  longint took;
  longint answered;
  int mark;
  mesh_fixed = 1;
  wait_home_ready();

  // The walk reads one set at a time from set 0, so lines in the last sets of either size are
  // looked up by both requests before the walk can reach them.
  io_line     = line_in_set(32'hff0, 0);
  atomic_line = line_in_set(32'hff8, 0);
  pattern     = io_pattern(io_line, 5);
  io_own_modified(9, io_line, value);
  op(10, CMD_RD_SHARED, atomic_line);
  op(21, CMD_RD_SHARED, atomic_line);

  snoop_delay_extra[9]  = 15000;
  snoop_delay_extra[10] = 15000;
  mark = proto_snoops.size();
  drain_start(16'h0004);
  t = io_write(3, io_line, pattern);
  push_atomic(20, atomic_line, 0, 1, 0, 64'd1);
  drain_wait_done(16'h0004, "drain with an I/O write and an atomic snooping masked agents", took);
  answered = proto_last_answer(io_line, `BZ_SNP_INV, mark);
  if (answered < 0 || answered > drain_started + took)
    tb_error($sformatf("DONE %0d cycles after START, before agent 9 answered the SnpInv of the I/O write",
                       took));
  answered = proto_last_answer(atomic_line, `BZ_SNP_RECALL, mark);
  if (answered < 0 || answered > drain_started + took)
    tb_error($sformatf("DONE %0d cycles after START, before agent 10 answered the SnpRecall of the atomic",
                       took));
  io_wait_all(40000);
  wait_idle(100000);
  snoop_delay_extra[9]  = 0;
  snoop_delay_extra[10] = 0;

  expect_io_resp(t, `BZ_AXI_RESP_OKAY, "I/O write during a drain");
  expect_memory(io_line, pattern, "I/O write during a drain");
  if (proto_targets(io_line, `BZ_SNP_INV, mark) != agent_mask('{9}))
    tb_error("I/O write during a drain did not snoop the masked owner");
  if (proto_targets(atomic_line, `BZ_SNP_RECALL, mark) != agent_mask('{10, 21}))
    tb_error("atomic during a drain did not recall both sharers");
  check_filter_rows(16'h0004, "drain with an I/O write and an atomic snooping masked agents");
  drain_stop("drain with an I/O write and an atomic snooping masked agents");
endtask

event  proto_test_go;
string proto_test_name;
bit    proto_test_busy = 0;

initial begin
  @(proto_test_go);
  if (proto_test_name == "basic_read_once") begin
    test_basic_read_once();
    proto_test_busy = 0;
  end
end

initial begin
  @(proto_test_go);
  if (proto_test_name == "sharers_coarse") begin
    test_sharers_coarse();
    proto_test_busy = 0;
  end
end

initial begin
  @(proto_test_go);
  if (proto_test_name == "credits") begin
    test_credits();
    proto_test_busy = 0;
  end
end

initial begin
  @(proto_test_go);
  if (proto_test_name == "recall_victim") begin
    test_recall_victim();
    proto_test_busy = 0;
  end
end

initial begin
  @(proto_test_go);
  if (proto_test_name == "dr06_wb_crossing_inv") begin
    test_wb_crossing_inv();
    proto_test_busy = 0;
  end
end

initial begin
  @(proto_test_go);
  if (proto_test_name == "dr02_recall_chain") begin
    test_recall_chain();
    proto_test_busy = 0;
  end
end

initial begin
  @(proto_test_go);
  if (proto_test_name == "dr04_wait_recall_line") begin
    test_wait_recall_line();
    proto_test_busy = 0;
  end
end

initial begin
  @(proto_test_go);
  if (proto_test_name == "drain_waits_io_snoop") begin
    test_drain_waits_io_snoop();
    proto_test_busy = 0;
  end
end

task automatic run_test_proto(string name, output bit found);
  found = name inside {"basic_read_once", "sharers_coarse", "credits", "recall_victim",
                       "dr06_wb_crossing_inv", "dr02_recall_chain", "dr04_wait_recall_line",
                       "drain_waits_io_snoop"};
  if (!found) return;
  proto_test_name = name;
  proto_test_busy = 1;
  -> proto_test_go;
  wait (!proto_test_busy);
endtask
