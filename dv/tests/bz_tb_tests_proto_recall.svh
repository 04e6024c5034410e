// pseudo-LRU and way model of the sets a test uses, keyed by set * 16 + way
logic [14:0] plru_tree[int];
logic [39:0] plru_line[int];
bit          plru_valid[int];

function automatic int plru_set(logic [39:0] la);
  return int'(la[`BZ_SET_BITS+3:4]);
endfunction

function automatic bit plru_way_valid(int set, int way);
  return plru_valid.exists(set * 16 + way) && plru_valid[set*16+way];
endfunction

function automatic int plru_find(int set, logic [39:0] la);
  for (int way = 0; way < 16; way++) if (plru_way_valid(set, way) && plru_line[set*16+way] == la) return way;
  return -1;
endfunction

// every node bit on the path points away from the way
function automatic void plru_touch(int set, int way);
  logic [14:0] tree;
  logic [3:0] bits;
  int node;
  tree = plru_tree.exists(set) ? plru_tree[set] : '0;
  bits = 4'(way);
  node = 0;
  for (int depth = 0; depth < 4; depth++) begin
    tree[node] = !bits[3-depth];
    node = 2 * node + 1 + int'(bits[3-depth]);
  end
  plru_tree[set] = tree;
endfunction

function automatic bit plru_any(logic [15:0] mask, int low, int size);
  for (int way = low; way < low + size; way++) if (mask[way]) return 1;
  return 0;
endfunction

function automatic int plru_pick(int set, logic [15:0] eligible);
  logic [14:0] tree;
  int node;
  int low;
  int size;
  tree = plru_tree.exists(set) ? plru_tree[set] : '0;
  node = 0;
  low  = 0;
  size = 16;
  for (int depth = 0; depth < 4; depth++) begin
    bit right;
    size  = size / 2;
    right = tree[node] ? plru_any(eligible, low + size, size) : !plru_any(eligible, low, size);
    if (right) low += size;
    node = 2 * node + 1 + int'(right);
  end
  return low;
endfunction

function automatic bit plru_single(logic [39:0] la);
  int st;
  st = u_refmodel.predicted_state(la);
  return st == int'(`BZ_ST_UNIQUE) ||
      (st == int'(`BZ_ST_PTR) && $countones(u_refmodel.predicted_holders(la)) == 1);
endfunction

// one request lookup, returns the way hit or taken and the line it evicts
function automatic int plru_lookup(logic [39:0] la, bit allocate, output logic [39:0] victim, output bit evicts);
  int set;
  int way;
  logic [15:0] invalid;
  logic [15:0] single;
  set    = plru_set(la);
  victim = '0;
  evicts = 0;
  way    = plru_find(set, la);
  if (way >= 0) begin
    plru_touch(set, way);
    return way;
  end
  if (!allocate) return -1;
  invalid = '0;
  single  = '0;
  for (int w = 0; w < 16; w++) begin
    if (!plru_way_valid(set, w)) invalid[w] = 1'b1;
    else if (plru_single(plru_line[set*16+w])) single[w] = 1'b1;
  end
  way = plru_pick(set, invalid != '0 ? invalid : single != '0 ? single : 16'hffff);
  if (plru_way_valid(set, way)) begin
    evicts = 1;
    victim = plru_line[set*16+way];
  end
  plru_line[set*16+way]  = la;
  plru_valid[set*16+way] = 1;
  plru_touch(set, way);
  return way;
endfunction

// ways whose entry the model predicts as Invalid are free again
function automatic void plru_settle(int set);
  for (int way = 0; way < 16; way++)
  if (plru_way_valid(set, way) && u_refmodel.predicted_state(plru_line[set*16+way]) == int'(`BZ_ST_INV))
    plru_valid[set*16+way] = 0;
endfunction

// the lines of the set sit in the ways the model placed them in
function automatic void plru_compare(int set, string what);
  logic [`BZ_ROW_W-1:0] row;
  row = filter_row(set);
  for (int way = 0; way < 16; way++) begin
    logic [`BZ_ENT_DATA_W-1:0] d;
    bit valid;
    d = row[`BZ_ENT_W*way+:`BZ_ENT_DATA_W];
    valid = d[`BZ_SHARERS_W+:`BZ_ST_W] != `BZ_ST_INV;
    if (valid != plru_way_valid(set, way) ||
        (valid && d[`BZ_ENT_DATA_W-1:`BZ_SHARERS_W+`BZ_ST_W] != plru_line[set*16+way][39:`BZ_SET_BITS+4]))
      tb_error($sformatf("%s: set %h way %0d valid %0d tag %h, the model placed %0s", what, set, way, valid,
                         d[`BZ_ENT_DATA_W-1:`BZ_SHARERS_W+`BZ_ST_W],
                         plru_way_valid(set, way) ? $sformatf("line %h", plru_line[set*16+way]) : "nothing"));
  end
endfunction

task automatic plru_op(int a, cmd_op_e cmd, logic [39:0] la);
  logic [39:0] victim;
  bit evicts;
  void'(plru_lookup(la, cmd inside {CMD_RD_SHARED, CMD_RD_UNIQUE, CMD_UPGRADE}, victim, evicts));
  if (evicts) tb_error($sformatf("test setup: %s of %h would evict %h", cmd_name(cmd), la, victim));
  op(a, cmd, la);
  plru_settle(plru_set(la));
endtask

// Touch one way in the sibling subtree of every level, deepest first, so that
// every node on the path of the way points to it.
task automatic plru_steer(int set, int way, int agent);
  for (int depth = 3; depth >= 0; depth--) begin
    int other;
    other = way ^ (1 << (3 - depth));
    if (!plru_way_valid(set, other)) tb_error($sformatf("test setup: way %0d of set %h is empty", other, set));
    else plru_op(agent, CMD_RD_ONCE, plru_line[set*16+other]);
  end
endtask

// A miss in a full set recalls the line the model predicts. A waiter, when
// given, sends ReadOnce of the victim line a fixed time after the miss.
task automatic recall_miss(int set, int steer_way, int requester, logic [39:0] fresh, int waiter,
                           output string kind);
  logic [39:0] victim;
  logic [N-1:0] holders;
  logic [511:0] value;
  bit evicts;
  bit dirty;
  int st;
  int way;
  int mark;
  longint start;
  longint answered;
  string what;

  if (steer_way >= 0) plru_steer(set, steer_way, 63);
  way     = plru_lookup(fresh, 1, victim, evicts);
  holders = evicts ? u_refmodel.predicted_holders(victim) : '0;
  st      = evicts ? u_refmodel.predicted_state(victim) : int'(`BZ_ST_INV);
  dirty   = 0;
  for (int a = 0; a < N; a++) if (holders[a] && state_of(a, victim) == ST_M) dirty = 1;
  value = evicts ? (dirty ? last_value[victim] : mem_line(victim)) : '0;
  if (!evicts) kind = "invalid way";
  else if (st == int'(`BZ_ST_UNIQUE)) kind = dirty ? "unique modified" : "unique clean";
  else if (st == int'(`BZ_ST_PTR)) kind = $countones(holders) == 1 ? "one pointer" : "two pointers";
  else kind = "coarse";
  what = $sformatf("miss of %h in set %h (%s victim)", fresh, set, kind);
  $display("%s: the model takes way %0d%0s", what, way, evicts ? $sformatf(" from line %h", victim) : "");

  mark  = proto_snoops.size();
  start = cycle;
  push(requester, CMD_RD_SHARED, fresh);
  if (waiter >= 0 && evicts) begin
    push(waiter, CMD_WAIT, victim, 30);
    push(waiter, CMD_RD_ONCE, victim);
  end
  wait_idle(100000);

  expect_grant(requester, `BZ_GRANT_E, what);
  expect_value(requester, mem_line(fresh), what);
  for (int k = 0; k < 16; k++) begin
    if (!plru_way_valid(set, k)) continue;
    if (proto_targets(plru_line[set*16+k], `BZ_SNP_RECALL, mark) != '0)
      tb_error($sformatf("%s: line %h of way %0d recalled", what, plru_line[set*16+k], k));
  end
  if (evicts) begin
    if (proto_targets(victim, `BZ_SNP_RECALL, mark) != holders)
      tb_error($sformatf("%s: SnpRecall for %h sent to %h, expected %h", what, victim,
                         proto_targets(victim, `BZ_SNP_RECALL, mark), holders));
    for (int a = 0; a < N; a++) if (holders[a]) expect_state(a, victim, ST_I, what);
    if (dirty) expect_memory(victim, value, what);
    else expect_no_memory_write(victim, start, what);
    expect_no_entry(victim, what);
  end
  if (waiter >= 0 && evicts) begin
    result_t r;
    longint accepted;
    r = last_result(waiter);
    accepted = accept_cycle[{6'(waiter), 4'(r.txn)}];
    answered = proto_last_answer(victim, `BZ_SNP_RECALL, mark);
    expect_grant(waiter, `BZ_GRANT_COPY, {what, ", ReadOnce of the victim"});
    expect_value(waiter, value, {what, ", ReadOnce of the victim"});
    if (accepted > answered)
      tb_error($sformatf("%s: ReadOnce of the victim accepted at %0d, after the recall was answered at %0d", what,
                         accepted, answered));
    if (r.done <= answered)
      tb_error($sformatf("%s: ReadOnce of the victim done at %0d, before the recall was answered at %0d", what,
                         r.done, answered));
  end
  plru_settle(set);
  plru_compare(set, what);
endtask

task automatic test_recall_victim();
  int set = 32'h510;
  logic [39:0] line[24];
  string kind;
  bit seen[string];
  longint handed;
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();
  count_event(0, 8'h11);
  foreach (line[k]) line[k] = line_in_set(set, k);

  // modified, exclusive, one-pointer, coarse and two-pointer entries
  plru_op(1, CMD_RD_UNIQUE, line[0]);
  op(1, CMD_STORE, line[0]);
  plru_op(2, CMD_RD_SHARED, line[1]);
  plru_op(3, CMD_RD_SHARED, line[2]);
  plru_op(4, CMD_RD_SHARED, line[2]);
  plru_op(4, CMD_EVICT, line[2]);
  plru_op(5, CMD_RD_SHARED, line[3]);
  plru_op(6, CMD_RD_SHARED, line[3]);
  plru_op(7, CMD_RD_SHARED, line[3]);
  for (int k = 4; k < 16; k++) begin
    plru_op(8 + 2 * (k - 4), CMD_RD_SHARED, line[k]);
    plru_op(9 + 2 * (k - 4), CMD_RD_SHARED, line[k]);
  end
  plru_compare(set, "filled set");

  // single-holder victims, the modified one with a ReadOnce waiting on its recall
  snoop_delay_extra[1] = 300;
  recall_miss(set, plru_find(set, line[0]), 40, line[16], 50, kind);
  seen[kind] = 1;
  snoop_delay_extra[1] = 0;
  plru_op(41, CMD_RD_SHARED, line[16]);
  recall_miss(set, plru_find(set, line[1]), 42, line[17], -1, kind);
  seen[kind] = 1;
  plru_op(43, CMD_RD_SHARED, line[17]);
  recall_miss(set, plru_find(set, line[2]), 44, line[18], -1, kind);
  seen[kind] = 1;
  plru_op(45, CMD_RD_SHARED, line[18]);

  // no single holder left, so the tree alone decides
  recall_miss(set, plru_find(set, line[3]), 46, line[19], -1, kind);
  seen[kind] = 1;
  plru_op(47, CMD_RD_SHARED, line[19]);
  recall_miss(set, plru_find(set, line[4]), 48, line[20], -1, kind);
  seen[kind] = 1;
  plru_op(49, CMD_RD_SHARED, line[20]);

  // an invalid way wins over the way the tree points to
  plru_op(10, CMD_EVICT, line[5]);
  plru_op(11, CMD_EVICT, line[5]);
  recall_miss(set, plru_find(set, line[6]), 51, line[21], -1, kind);
  seen[kind] = 1;

  // two single holders, the tree pointing at neither
  plru_op(15, CMD_EVICT, line[7]);
  recall_miss(set, plru_find(set, line[8]), 52, line[22], -1, kind);
  if (!(kind inside {"unique clean", "one pointer"}))
    tb_error($sformatf("miss with two single holders took a %s victim", kind));

  foreach (seen[name]) $display("victim class covered: %s", name);
  if (seen.size() != 6) tb_error($sformatf("%0d victim classes covered, expected 6", seen.size()));
  read_count(0, handed);
  $display("victims handed to recall entries: %0d (expected 6)", handed);
  if (handed != 6) tb_error($sformatf("%0d victims counted, expected 6", handed));
endtask

// SnpCopy and SnpInv from the I/O port meeting a write-back in flight
task automatic crossing_case(int owner, logic [39:0] la, int kind, bit crossing, int reader);
  logic [511:0] value;
  logic [511:0] old_memory;
  logic [511:0] pattern;
  logic [511:0] expected;
  logic [63:0] mask;
  bz_tb_io_pkg::bz_tb_io_txn t;
  logic [2:0] snoop_op;
  int mark;
  string what;
  what = $sformatf("%s %0s write-back", kind == 0 ? "I/O read" : kind == 1 ? "I/O full write" : "I/O partial write",
                   crossing ? "crossing a" : "without a");
  io_own_modified(owner, la, value);
  old_memory  = mem_line(la);
  pattern = io_pattern(la, 31 * kind + 7);
  mask    = kind == 2 ? io_bytes(8, 20) : '1;
  mark    = proto_snoops.size();
  if (crossing) begin
    req_delay_extra[owner] = 60;
    push(owner, CMD_WRITEBACK, la);
    repeat (3) @(posedge clk);
  end
  if (kind == 0) t = io_read(2, la);
  else t = io_write(3, la, pattern, mask);
  io_wait_all();
  wait_idle();
  req_delay_extra[owner] = 0;

  snoop_op = kind == 0 ? `BZ_SNP_COPY : `BZ_SNP_INV;
  if (proto_targets(la, snoop_op, mark) != agent_mask('{owner}) || proto_snoop_count(la, mark) != 1)
    tb_error($sformatf("%s: %0d snoops, opcode %0d to %h, expected one to agent %0d", what,
                       proto_snoop_count(la, mark), snoop_op, proto_targets(la, snoop_op, mark), owner));
  if (proto_wbb_answers(la, snoop_op, mark) != int'(crossing))
    tb_error($sformatf("%s: %0d answers with wbb = 1, expected %0d", what, proto_wbb_answers(la, snoop_op, mark),
                       crossing));
  if (crossing) begin
    if (last_result(owner).op != CMD_WRITEBACK) tb_error($sformatf("%s: WriteBack result missing", what));
    else expect_no_data(owner, 0, {what, ", WriteBack"});
  end

  case (kind)
    0: begin
      expect_io_read(t, value, what);
      expected = value;
      if (crossing) begin
        expect_memory(la, value, what);
        expect_state(owner, la, ST_I, what);
        expect_entry(la, `BZ_ST_INV, '0, what);
      end else begin
        expect_memory(la, old_memory, what);
        expect_state(owner, la, ST_M, what);
        expect_entry(la, `BZ_ST_UNIQUE, agent_mask('{owner}), what);
      end
    end
    default: begin
      expect_io_resp(t, `BZ_AXI_RESP_OKAY, what);
      expected = kind == 1 ? pattern : bz_tb_io_pkg::merge(value, pattern, mask);
      expect_memory(la, expected, what);
      expect_state(owner, la, ST_I, what);
      expect_entry(la, `BZ_ST_INV, '0, what);
    end
  endcase
  op(reader, CMD_RD_SHARED, la);
  expect_value(reader, expected, {what, ", read after"});
endtask

task automatic test_wb_crossing_inv();
  int set = 32'h530;
  logic [39:0] victim;
  logic [511:0] value;
  int mark;
  mesh_fixed = 1;
  wait_home_ready();
  for (int kind = 0; kind < 3; kind++) begin
    crossing_case(kind, line_of_slice(760 + 2 * kind), kind, 0, 10 + kind);
    crossing_case(4 + kind, line_of_slice(761 + 2 * kind), kind, 1, 14 + kind);
  end

  // SnpRecall of a victim recall meeting the write-back
  victim = line_in_set(set, 0);
  io_own_modified(0, victim, value);
  fill_set_shared(set, 1, 15, 16);
  mark = proto_snoops.size();
  req_delay_extra[0] = 80;
  push(0, CMD_WRITEBACK, victim);
  repeat (3) @(posedge clk);
  push(1, CMD_RD_SHARED, line_in_set(set, 16));
  wait_idle(100000);
  req_delay_extra[0] = 0;
  if (proto_targets(victim, `BZ_SNP_RECALL, mark) != agent_mask('{0}))
    tb_error($sformatf("victim recall crossing a write-back: SnpRecall sent to %h",
                       proto_targets(victim, `BZ_SNP_RECALL, mark)));
  else if (proto_wbb_answers(victim, `BZ_SNP_RECALL, mark) != 1)
    tb_error("victim recall crossing a write-back not answered with wbb = 1");
  if (last_result(0).op != CMD_WRITEBACK) tb_error("victim recall crossing a write-back: WriteBack result missing");
  else expect_no_data(0, 0, "WriteBack crossed by a victim recall");
  expect_memory(victim, value, "victim recall crossing a write-back");
  expect_entry(victim, `BZ_ST_INV, '0, "victim recall crossing a write-back");
  op(2, CMD_RD_SHARED, victim);
  expect_grant(2, `BZ_GRANT_E, "read after a victim recall crossing a write-back");
  expect_value(2, value, "read after a victim recall crossing a write-back");
endtask

// requests chained behind a line under recall keep their order
task automatic test_recall_chain();
  int set = 32'h560;
  logic [39:0] victim;
  logic [511:0] value;
  int agents[6] = '{2, 3, 4, 5, 6, 7};
  cmd_op_e cmds[6] = '{CMD_RD_SHARED, CMD_RD_SHARED, CMD_RD_UNIQUE, CMD_RD_ONCE, CMD_RD_SHARED, CMD_RD_UNIQUE};
  logic [1:0] grants[6] = '{`BZ_GRANT_E, `BZ_GRANT_S, `BZ_GRANT_E, `BZ_GRANT_COPY, `BZ_GRANT_S, `BZ_GRANT_E};
  longint answered;
  longint appended;
  longint waits;
  longint previous;
  int mark;
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();
  victim = line_in_set(set, 0);
  io_own_modified(0, victim, value);
  fill_set_shared(set, 1, 15, 16);
  count_event(0, 8'h0c);
  count_event(1, 8'h1a);

  snoop_delay_extra[0] = 400;
  mark = proto_snoops.size();
  push(1, CMD_RD_SHARED, line_in_set(set, 16));
  foreach (agents[i]) begin
    push(agents[i], CMD_WAIT, victim, 30 + 3 * i);
    push(agents[i], cmds[i], victim);
  end
  wait_idle(100000);
  snoop_delay_extra[0] = 0;

  if (proto_targets(victim, `BZ_SNP_RECALL, mark) != agent_mask('{0}))
    tb_error($sformatf("line %h not recalled from its owner alone (SnpRecall to %h)", victim,
                       proto_targets(victim, `BZ_SNP_RECALL, mark)));
  answered = proto_last_answer(victim, `BZ_SNP_RECALL, mark);
  expect_memory(victim, value, "recalled line");
  previous = answered;
  foreach (agents[i]) begin
    result_t r;
    longint accepted;
    string what;
    what = $sformatf("%s of agent %0d, place %0d of the chain", cmd_name(cmds[i]), agents[i], i);
    r = last_result(agents[i]);
    accepted = accept_cycle[{6'(agents[i]), 4'(r.txn)}];
    if (r.la != victim || !r.data) tb_error($sformatf("%s did not finish with data", what));
    expect_grant(agents[i], grants[i], what);
    expect_value(agents[i], value, what);
    if (accepted > answered)
      tb_error($sformatf("%s accepted at %0d, after the recall was answered at %0d", what, accepted, answered));
    if (r.done <= previous)
      tb_error($sformatf("%s done at %0d, not after the one ahead of it or the recall (%0d)", what, r.done,
                         previous));
    previous = r.done;
  end
  for (int a = 0; a < 8; a++) if (a != 7) expect_state(a, victim, ST_I, "end of the chain");
  expect_state(7, victim, ST_E, "end of the chain");
  expect_entry(victim, `BZ_ST_UNIQUE, agent_mask('{7}), "end of the chain");

  read_count(0, appended);
  read_count(1, waits);
  $display("recall chain: recall answered at %0d, %0d requests appended behind a live request, %0d recall waits",
           answered, appended, waits);
  if (appended != 5) tb_error($sformatf("%0d requests counted as appended to a chain, expected 5", appended));
endtask

// a request of the victim line 0 to 11 cycles behind the miss that chose it
task automatic test_wait_recall_line();
  cmd_op_e cmds[3] = '{CMD_RD_SHARED, CMD_RD_UNIQUE, CMD_RD_ONCE};
  logic [1:0] after_recall[3] = '{`BZ_GRANT_E, `BZ_GRANT_E, `BZ_GRANT_COPY};
  logic [1:0] from_owner[3] = '{`BZ_GRANT_S, `BZ_GRANT_M, `BZ_GRANT_COPY};
  longint total;
  int recalled_count;
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();
  count_event(1, 8'h1a);
  total = 0;
  recalled_count = 0;
  for (int gap = 0; gap < 12; gap++) begin
    int set;
    int requester;
    logic [39:0] victim;
    logic [511:0] value;
    longint waits_before;
    longint waits_after;
    longint answered;
    bit recalled;
    int mark;
    string what;
    result_t r;
    set       = 32'h580 + gap;
    requester = 2 + gap % 3;
    victim    = line_in_set(set, 0);
    what      = $sformatf("%s of the victim %0d cycles behind the miss", cmd_name(cmds[gap % 3]), gap);
    io_own_modified(0, victim, value);
    fill_set_shared(set, 1, 15, 16);
    read_count(1, waits_before);

    snoop_delay_extra[0] = 150;
    mark = proto_snoops.size();
    push(1, CMD_RD_SHARED, line_in_set(set, 16));
    push(requester, CMD_WAIT, victim, gap);
    push(requester, cmds[gap % 3], victim);
    wait_idle(100000);
    snoop_delay_extra[0] = 0;
    read_count(1, waits_after);

    r = last_result(requester);
    recalled = proto_targets(victim, `BZ_SNP_RECALL, mark) != '0;
    expect_value(requester, value, what);
    expect_grant(1, `BZ_GRANT_E, {what, ", miss"});
    if (recalled) begin
      recalled_count++;
      answered = proto_last_answer(victim, `BZ_SNP_RECALL, mark);
      expect_grant(requester, after_recall[gap % 3], what);
      expect_memory(victim, value, what);
      if (r.done <= answered)
        tb_error($sformatf("%s: done at %0d, before the recall was answered at %0d", what, r.done, answered));
    end else begin
      expect_grant(requester, from_owner[gap % 3], what);
      if (gap > 1) tb_error($sformatf("%s: line not recalled", what));
    end
    total += waits_after - waits_before;
    $display("%s: line %0s, %0d tracker waits for a recall", what, recalled ? "recalled" : "met its owner",
             waits_after - waits_before);
  end
  $display("waits for the line's recall at lookup: %0d in 12 gaps, %0d lines recalled", total, recalled_count);
  if (total == 0) tb_error("no request waited at lookup for its own line's recall");
endtask
