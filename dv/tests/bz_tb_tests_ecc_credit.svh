// filter code of the interface specification
function automatic int data_position(int index);
  int position;
  position = 2;
  for (int i = 0; i <= index; i++) begin
    while ((position & (position - 1)) == 0) position++;
    if (i < index) position++;
  end
  return position;
endfunction

function automatic logic [6:0] entry_check_bits(logic [`BZ_ENT_DATA_W-1:0] d);
  logic [6:0] check;
  check = '0;
  for (int i = 0; i < `BZ_ENT_DATA_W; i++) begin
    int position;
    position = data_position(i);
    for (int b = 0; b < 6; b++) if (position[b]) check[b] ^= d[i];
  end
  check[6] = ^{d, check[5:0]};
  return check;
endfunction

// An odd number of flipped check bits whose positions add up to the position of d[index] reads
// as a single-bit error there, so the correction flips that data bit.
function automatic logic [6:0] data_bit_mask(int index);
  logic [6:0] mask;
  int position;
  position = data_position(index);
  mask = {1'b0, position[5:0]};
  if ($countones(mask) % 2 == 0) mask[6] = 1'b1;
  return mask;
endfunction

// ways of a set whose stored check bits differ from the code of their data
function automatic int row_errors(int unsigned set);
  logic [`BZ_ROW_W-1:0] row;
  int errors;
  row = filter_row(set);
  errors = 0;
  for (int way = 0; way < `BZ_SF_WAYS; way++) begin
    logic [`BZ_ENT_DATA_W-1:0] d;
    logic [`BZ_ECC_W-1:0] check;
    d     = row[`BZ_ENT_W*way+:`BZ_ENT_DATA_W];
    check = row[`BZ_ENT_W*way+`BZ_ENT_DATA_W+:`BZ_ECC_W];
    if (check != entry_check_bits(d)) errors++;
  end
  return errors;
endfunction

// one corrected error in the given set and way, then the logs cleared
task automatic expect_one_single(logic [39:0] la, int way, string what);
  logic [31:0] data;
  expect_reg(12'h020, 32'h0000_0001, {what, ", ECC_COUNT"});
  expect_reg(12'h024, {1'b1, 6'd0, 1'b0, 4'd0, 4'(way), 4'd0, set_of(la)}, {what, ", ECC_LAST"});
  apb_rd(12'h040, data);
  if (data[1:0] != 2'b01) tb_error($sformatf("%s: INT_STATUS %h, expected ECC_SBE alone of the ECC bits", what, data));
  apb_wr(12'h020, 32'h0);
  apb_wr(12'h024, 32'h0);
  apb_wr(12'h040, 32'h0000_0003);
endtask

function automatic logic [31:0] arm_value(logic [6:0] mask);
  return {1'b1, 24'd0, mask};
endfunction

// miscorrected SharedPtr {8, 9}
localparam longint MISCORRECT_BASE = 64'h5_1000;
localparam int MISCORRECT_WAIT = 5000;
localparam int MISCORRECT_OWNER = 8;
localparam int MISCORRECT_SHARER = 9;
localparam int MISCORRECT_REQUESTER = 40;

// Agent 8 owns the line and agent 9's ReadShared writes SharedPtr {8, 9} with the check bits of
// d[6] flipped, bit 0 of the second pointer, so the next read corrects the entry to SharedPtr {8, 8}.
task automatic miscorrect_pair(logic [39:0] la, string what, output int way);
  logic [6:0] mask;
  mask = data_bit_mask(6);
  plru_op(MISCORRECT_OWNER, CMD_RD_SHARED, la);
  expect_grant(MISCORRECT_OWNER, `BZ_GRANT_E, {what, ", first ReadShared"});
  apb_wr(12'h028, arm_value(mask));
  plru_op(MISCORRECT_SHARER, CMD_RD_SHARED, la);
  expect_grant(MISCORRECT_SHARER, `BZ_GRANT_S, {what, ", second ReadShared"});
  expect_reg(12'h028, {25'd0, mask}, {what, ", ECC_INJ after the injection"});
  expect_reg(12'h020, 32'h0, {what, ", ECC_COUNT before the next read of the set"});
  way = plru_find(plru_set(la), la);

  // The corrected entry no longer names agent 9, so agent 9 drops its copy to keep the line
  // coherent, and the model takes the entry the correction gives.
  op(MISCORRECT_SHARER, CMD_DROP, la);
  u_refmodel.model.filter_set(la, u_refmodel.model.make_ptr(MISCORRECT_OWNER, MISCORRECT_OWNER, 1));
  $display("%s: mask %h on SharedPtr {%0d, %0d} of line %h, set %h way %0d", what, mask, MISCORRECT_OWNER,
           MISCORRECT_SHARER, la, set_of(la), way);
endtask

task automatic miscorrect_read_again(logic [39:0] la, logic [1:0] grant, string what);
  push(MISCORRECT_REQUESTER + 1, CMD_RD_SHARED, la);
  wait_idle(MISCORRECT_WAIT);
  expect_grant(MISCORRECT_REQUESTER + 1, grant, {what, ", ReadShared afterwards"});
endtask

task automatic test_miscorrect_read_unique();
  logic [39:0] la;
  int way;
  string what;
  what = "ReadUnique of a miscorrected SharedPtr {8, 8}";
  mesh_fixed = 1;
  wait_home_ready();
  la = line_of_slice(MISCORRECT_BASE);
  miscorrect_pair(la, what, way);

  push(MISCORRECT_REQUESTER, CMD_RD_UNIQUE, la);
  wait_idle(MISCORRECT_WAIT);
  expect_grant(MISCORRECT_REQUESTER, `BZ_GRANT_E, what);
  expect_value(MISCORRECT_REQUESTER, mem_line(la), what);
  expect_state(MISCORRECT_OWNER, la, ST_I, what);
  expect_one_single(la, way, what);
  miscorrect_read_again(la, `BZ_GRANT_S, what);
endtask

task automatic test_miscorrect_drain();
  logic [39:0] la;
  int way;
  string what;
  what = "drain of a miscorrected SharedPtr {8, 8}";
  mesh_fixed = 1;
  wait_home_ready();
  la = line_of_slice(MISCORRECT_BASE + 1);
  miscorrect_pair(la, what, way);

  // cluster 2 holds agents 8 to 11, and the walk read makes the correction
  drain_limit = 20000;
  drain_all(16'h0004, what);
  expect_state(MISCORRECT_OWNER, la, ST_I, what);
  expect_one_single(la, way, what);
  miscorrect_read_again(la, `BZ_GRANT_E, what);
endtask

task automatic test_miscorrect_atomic();
  logic [39:0] la;
  int way;
  string what;
  what = "atomic on a miscorrected SharedPtr {8, 8}";
  mesh_fixed = 1;
  wait_home_ready();
  la = line_of_slice(MISCORRECT_BASE + 2);
  miscorrect_pair(la, what, way);

  push_atomic(MISCORRECT_REQUESTER, la, 0, 1, 8, 64'h1);
  wait_idle(MISCORRECT_WAIT);
  if (last_result(MISCORRECT_REQUESTER).op != CMD_ATOMIC || last_result(MISCORRECT_REQUESTER).err)
    tb_error($sformatf("%s: the atomic did not complete without error", what));
  expect_state(MISCORRECT_OWNER, la, ST_I, what);
  expect_one_single(la, way, what);
  miscorrect_read_again(la, `BZ_GRANT_E, what);
endtask

// the miscorrected line is the victim of a miss in its full set
task automatic test_miscorrect_recall();
  logic [39:0] la;
  logic [39:0] fresh;
  logic [39:0] victim;
  bit evicts;
  int set;
  int way;
  string what;
  what = "victim recall of a miscorrected SharedPtr {8, 8}";
  mesh_fixed = 1;
  wait_home_ready();
  set = 32'h2A7 % SETS;
  la = line_in_set(set, 0);
  miscorrect_pair(la, what, way);

  // fifteen lines held by two agents each fill the set, and the tree is turned to the line
  for (int k = 1; k < 16; k++) begin
    plru_op(15 + k, CMD_RD_SHARED, line_in_set(set, k));
    plru_op(47 + k, CMD_RD_SHARED, line_in_set(set, k));
  end
  plru_steer(set, way, 63);
  fresh = line_in_set(set, 16);
  void'(plru_lookup(fresh, 1, victim, evicts));
  if (!evicts || victim != la) begin
    tb_error($sformatf("%s: test setup: the miss would evict %h, not %h", what, victim, la));
    return;
  end

  push(MISCORRECT_REQUESTER, CMD_RD_SHARED, fresh);
  wait_idle(MISCORRECT_WAIT);
  expect_grant(MISCORRECT_REQUESTER, `BZ_GRANT_E, {what, ", miss of the full set"});
  expect_recalls(la, 1, what);
  expect_state(MISCORRECT_OWNER, la, ST_I, what);
  expect_one_single(la, way, what);

  // a request for the victim line waits for the end of its recall
  miscorrect_read_again(la, `BZ_GRANT_E, what);
endtask

// d[16], a sharer bit that no state uses, set by the correction
localparam longint UNUSED_BIT_BASE = 64'h5_1100;

task automatic unused_bit_form(int form, string what);
  logic [39:0] la;
  logic [6:0] mask;
  int holders[$];
  int writer;
  int reader;
  mask = data_bit_mask(16);
  la = line_of_slice(UNUSED_BIT_BASE + longint'(form));
  case (form)
    0: holders = '{12};
    1: holders = '{12, 13};
    default: holders = '{12, 13, 20};
  endcase
  writer = 21 + form;
  reader = 24 + form;

  // the lookup of the last holder makes the injection
  foreach (holders[i]) begin
    if (i == holders.size() - 1) apb_wr(12'h028, arm_value(mask));
    plru_op(holders[i], CMD_RD_SHARED, la);
  end
  expect_reg(12'h028, {25'd0, mask}, {what, ", ECC_INJ after the injection"});
  $display("%s: mask %h on line %h, set %h, predicted entry %0d holding %h", what, mask, la, set_of(la),
           u_refmodel.predicted_state(la), u_refmodel.predicted_holders(la));

  plru_op(writer, CMD_RD_UNIQUE, la);
  expect_grant(writer, `BZ_GRANT_E, {what, ", ReadUnique"});
  expect_value(writer, mem_line(la), {what, ", ReadUnique"});
  expect_states(holders, la, ST_I, {what, ", ReadUnique"});
  plru_op(reader, CMD_RD_SHARED, la);
  expect_grant(reader, `BZ_GRANT_S, {what, ", ReadShared"});
  expect_one_single(la, plru_find(plru_set(la), la), what);
endtask

task automatic test_miscorrect_unused_bit();
  mesh_fixed = 1;
  wait_home_ready();
  unused_bit_form(0, "sharer bit 16 corrected into a Unique entry");
  unused_bit_form(1, "sharer bit 16 corrected into a SharedPtr entry");
  unused_bit_form(2, "sharer bit 16 corrected into a SharedCoarse entry");
endtask

// lookups of one set back to back behind an injection
localparam int BURST_LINES = 8;
localparam int BURST_REQUESTER = 16;
localparam int BURST_WAIT = 5000;

bit          burst_watch = 0;
logic [39:0] burst_lines[BURST_LINES];
longint      burst_cycles[$];
logic [39:0] burst_order[$];

always @(posedge clk) begin
  if (burst_watch && rst_n && s_req_valid)
    foreach (burst_lines[k])
      if (s_req_flit[`BZ_REQ_LA] == burst_lines[k] && s_req_flit[`BZ_REQ_OP] == `BZ_OP_RD_SHARED &&
          int'(s_req_flit[`BZ_REQ_SRC]) >= BURST_REQUESTER) begin
        burst_cycles.push_back(cycle);
        burst_order.push_back(burst_lines[k]);
      end
end

// eight lines of the set in S by two agents each
task automatic burst_setup(int set);
  for (int k = 0; k < BURST_LINES; k++) begin
    burst_lines[k] = line_in_set(set, k);
    plru_op(2 * k, CMD_RD_SHARED, burst_lines[k]);
    plru_op(2 * k + 1, CMD_RD_SHARED, burst_lines[k]);
  end
  count_event(0, 8'h1E);
  apb_wr(12'h020, 32'h0);
  apb_wr(12'h024, 32'h0);
  apb_wr(12'h040, 32'h0000_0003);
endtask

// ReadShared of the first lines from other agents, all pushed in one cycle
task automatic burst_push(int lookups);
  burst_cycles.delete();
  burst_order.delete();
  burst_watch = 1;
  for (int k = 0; k < lookups; k++) push(BURST_REQUESTER + k, CMD_RD_SHARED, burst_lines[k]);
endtask

// One error, counted once and written back corrected. A lookup that starts within two cycles of
// the injecting one may miss the error, so right after the burst the count may still be zero, and
// the later lookup of the set must find it if the burst did not. data_bit >= 0 names the data bit
// that the mask makes the correction flip.
task automatic burst_check(int set, int lookups, int data_bit, string what);
  logic [39:0] injected;
  logic [39:0] victim;
  logic [31:0] data;
  longint count;
  bit evicts;
  int way;
  burst_watch = 0;
  if (burst_cycles.size() != lookups) begin
    tb_error($sformatf("%s: test setup: %0d of %0d requests seen at the port", what, burst_cycles.size(), lookups));
    return;
  end
  for (int k = 1; k < lookups; k++)
    if (burst_cycles[k] != burst_cycles[0] + k)
      tb_error($sformatf("%s: test setup: requests at the port in cycles %p, not back to back", what, burst_cycles));
  foreach (burst_order[k]) void'(plru_lookup(burst_order[k], 1, victim, evicts));
  injected = burst_order[0];
  way = plru_find(set, injected);

  // at most one error counted by the burst
  read_count(0, count);
  apb_rd(12'h020, data);
  $display("%s: requests at the port from cycle %0d, injection in line %h way %0d, %0d counted by the burst", what,
           burst_cycles[0], injected, way, count);
  if (count > 1) tb_error($sformatf("%s: event 0x1E counts %0d after the burst, expected at most 1", what, count));
  if (data > 32'h0000_0001) tb_error($sformatf("%s: ECC_COUNT reads %h after the burst, expected at most 1", what, data));

  // the miscorrected entry gains the group of the flipped bit
  if (data_bit >= 0) begin
    logic [`BZ_ST_W+`BZ_SHARERS_W-1:0] entry;
    entry = u_refmodel.model.filter_get(injected);
    entry[data_bit] = ~entry[data_bit];
    u_refmodel.model.filter_set(injected, entry);
  end

  // a later lookup of the set leaves exactly one error counted and every way clean
  op(BURST_REQUESTER + BURST_LINES, CMD_RD_ONCE, burst_lines[BURST_LINES-1]);
  read_count(0, count);
  if (count != 1) tb_error($sformatf("%s: event 0x1E counts %0d, expected 1", what, count));
  expect_reg(12'h020, 32'h0000_0001, {what, ", ECC_COUNT"});
  expect_reg(12'h024, {1'b1, 6'd0, 1'b0, 4'd0, 4'(way), 4'd0, set_of(injected)}, {what, ", ECC_LAST"});
  apb_rd(12'h040, data);
  if (data[1:0] != 2'b01) tb_error($sformatf("%s: INT_STATUS %h, expected ECC_SBE alone of the ECC bits", what, data));
  if (row_errors(set) != 0)
    tb_error($sformatf("%s: %0d ways of set %h hold check bits that do not match their data", what, row_errors(set), set));
  if (data_bit >= 0) op(BURST_REQUESTER + BURST_LINES + 1, CMD_RD_UNIQUE, injected);
  apb_wr(12'h020, 32'h0);
  apb_wr(12'h024, 32'h0);
  apb_wr(12'h040, 32'h0000_0003);
endtask

task automatic burst_run(int set, int lookups, logic [6:0] mask, int data_bit);
  string what;
  what = $sformatf("%0d lookups of set %h behind mask %h", lookups, set, mask);
  burst_setup(set);
  apb_wr(12'h028, arm_value(mask));
  burst_push(lookups);
  wait_idle(BURST_WAIT);
  burst_check(set, lookups, data_bit, what);
endtask

task automatic test_single_error_back_to_back();
  int set;
  mesh_fixed = 1;
  mem_fixed = 1;
  mem_latency = 60;
  wait_home_ready();
  set = 40;
  for (int lookups = 3; lookups <= BURST_LINES; lookups++) begin
    burst_run(set, lookups, 7'h01, -1);
    set += 3;
  end
  for (int b = 1; b < 7; b++) begin
    burst_run(set, 4, 7'(1 << b), -1);
    set += 3;
  end
  for (int index = 9; index <= 10; index++) begin
    burst_run(set, 4, data_bit_mask(index), index);
    set += 3;
    burst_run(set, BURST_LINES, data_bit_mask(index), index);
    set += 3;
  end
endtask

// the scrub read of the set placed around the burst
longint scrub_seen_cycle;
logic [11:0] scrub_seen_set;

always @(posedge clk)
  if (rst_n && s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite && s_apb_paddr == 12'h054) begin
    scrub_seen_cycle = cycle;
    scrub_seen_set   = s_apb_prdata[11:0];
  end

function automatic int scrub_distance(int from, int to);
  return (to - from + SETS) % SETS;
endfunction

task automatic scrub_behind_run(int gap, ref bit used[int]);
  logic [31:0] data;
  longint read_from;
  longint read_to;
  int set;
  string what;
  apb_rd(12'h054, data);
  set = (int'(data[11:0]) + 64) % SETS;
  while (used.exists(set)) set = (set + 16) % SETS;
  used[set] = 1;
  what = $sformatf("4 lookups of set %h with the scrub %0d sets short of it", set, gap);
  burst_setup(set);
  apb_wr(12'h028, arm_value(7'h01));

  // scrub every idle slot until it is gap sets short of the set
  apb_wr(12'h050, 32'h0000_0001);
  for (int n = 0; n < 2000 && scrub_distance(int'(data[11:0]), set) > gap; n++) apb_rd(12'h054, data);
  burst_push(4);

  // the scrub read of the set starts between the last read showing it and the first showing a later set
  read_from = scrub_seen_cycle;
  for (int n = 0; n < 2000 && scrub_distance(int'(scrub_seen_set), set) < SETS / 2; n++) begin
    read_from = scrub_seen_cycle;
    apb_rd(12'h054, data);
  end
  if (scrub_distance(int'(scrub_seen_set), set) < SETS / 2)
    tb_error($sformatf("%s: the scrub did not pass the set", what));
  read_to = scrub_seen_cycle;
  apb_wr(12'h050, 32'h0);
  wait_idle(BURST_WAIT);
  $display("%s: scrub read of the set between cycles %0d and %0d", what, read_from, read_to);
  burst_check(set, 4, -1, what);
endtask

task automatic test_single_error_scrub_behind();
  bit used[int];
  mesh_fixed = 1;
  mem_fixed = 1;
  mem_latency = 60;
  wait_home_ready();
  for (int gap = 0; gap <= 30; gap += 2) scrub_behind_run(gap, used);
endtask

// shared-credit round robin after the pool has been full
localparam int GRANT_AGENTS = 12;
localparam int GRANT_READS = 8;
localparam int GRANT_ROUNDS = 3;
localparam int GRANT_TAKE = 16;
localparam int GRANT_FREE = 32;
localparam int GRANT_SEND = 64;
localparam int GRANT_PRINTS = 10;
localparam longint GRANT_BASE = 64'h5_2000;

bit     grant_watch = 0;
longint grant_start;
longint grant_end;
longint grant_at[N][$];
longint grant_return_at[N][$];
int     grant_return_count[N][$];
longint grant_request_at[N][$];
bit     grant_request_more[N][$];
longint grant_done_at[N][$];
bit     grant_open[N][16];

always @(posedge clk) begin
  if (grant_watch && rst_n) begin
    if (s_req_valid) begin
      int a;
      a = int'(s_req_flit[`BZ_REQ_SRC]);
      grant_request_at[a].push_back(cycle);
      grant_request_more[a].push_back(s_req_flit[`BZ_REQ_MORE]);
      grant_open[a][s_req_flit[`BZ_REQ_TXN]] = s_req_flit[`BZ_REQ_SHARED];
    end
    if (s_rsp_valid) begin
      int a;
      a = int'(s_rsp_flit[`BZ_RSP_NODE]);
      if (s_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_CREDIT_RET) begin
        grant_return_at[a].push_back(cycle);
        grant_return_count[a].push_back(int'(s_rsp_flit[`BZ_RSP_COUNT]));
      end
      if (s_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP_ACK && grant_open[a][s_rsp_flit[`BZ_RSP_TXN]]) begin
        grant_open[a][s_rsp_flit[`BZ_RSP_TXN]] = 0;
        grant_done_at[a].push_back(cycle);
      end
    end
    if (m_rsp_valid) begin
      int a;
      a = int'(m_rsp_flit[`BZ_RSP_NODE]);
      if (m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_CREDIT && m_rsp_flit[`BZ_RSP_GRANT]) grant_at[a].push_back(cycle);
      if (m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_COMP && grant_open[a][m_rsp_flit[`BZ_RSP_TXN]]) begin
        grant_open[a][m_rsp_flit[`BZ_RSP_TXN]] = 0;
        grant_done_at[a].push_back(cycle);
      end
    end
  end
end

// Eligible for a grant in cycle t whatever the delays inside the home: the last request taken had
// more = 1, no CreditReturn can have been taken since it, and fewer than four shared credits held
// even if every return and completion is taken late.
function automatic bit grant_eligible(int a, longint t);
  int last;
  int held;
  last = -1;
  foreach (grant_request_at[a][i]) begin
    if (grant_request_at[a][i] <= t - GRANT_TAKE) last = i;
    else if (grant_request_at[a][i] <= t && !grant_request_more[a][i]) return 0;
  end
  if (last < 0 || !grant_request_more[a][last]) return 0;
  foreach (grant_return_at[a][i])
    if (grant_return_at[a][i] >= grant_request_at[a][last] - GRANT_TAKE && grant_return_at[a][i] <= t) return 0;
  held = 0;
  foreach (grant_at[a][i]) if (grant_at[a][i] <= t) held++;
  foreach (grant_return_at[a][i]) if (grant_return_at[a][i] <= t - GRANT_FREE) held -= grant_return_count[a][i];
  foreach (grant_done_at[a][i]) if (grant_done_at[a][i] <= t - GRANT_FREE) held--;
  return held < `BZ_SH_MAX_PER_AGENT;
endfunction

function automatic bit granted_within(int a, longint window_open, longint window_close);
  foreach (grant_at[a][i]) if (grant_at[a][i] > window_open && grant_at[a][i] < window_close) return 1;
  return 0;
endfunction

// Between two grants to one agent, every agent eligible throughout gets a grant. A grant leaves
// the port up to GRANT_SEND cycles after it is made, so the window is widened by that much.
task automatic grant_check(int agents[GRANT_AGENTS]);
  int ineligible[N][$];
  int open_index;
  int close_index;
  int span;
  int errors;
  int pairs;
  span = int'(grant_end - grant_start) + 1;
  foreach (agents[i]) begin
    int count;
    count = 0;
    for (longint t = grant_start; t <= grant_end; t++) begin
      if (!grant_eligible(agents[i], t)) count++;
      ineligible[agents[i]].push_back(count);
    end
  end
  errors = 0;
  pairs  = 0;
  foreach (agents[i]) begin
    int a;
    a = agents[i];
    for (int g = 1; g < grant_at[a].size(); g++) begin
      longint window_open;
      longint window_close;
      window_open = grant_at[a][g-1] - GRANT_SEND;
      window_close  = grant_at[a][g];
      pairs++;
      if (window_open < grant_start) continue;
      foreach (agents[j]) begin
        int b;
        b = agents[j];
        if (b == a || granted_within(b, window_open, window_close + GRANT_SEND)) continue;
        open_index  = int'(window_open - grant_start);
        close_index = int'(window_close - grant_start);
        if (ineligible[b][close_index] != ineligible[b][open_index] || !grant_eligible(b, window_open)) continue;
        errors++;
        if (errors <= GRANT_PRINTS)
          tb_error($sformatf("agent %0d granted in cycles %0d and %0d, agent %0d eligible throughout and not granted",
                             a, grant_at[a][g-1], window_close, b));
      end
    end
  end
  $display("round robin: %0d pairs of grants checked over %0d cycles, %0d agents passed over", pairs, span, errors);
endtask

// Each round moves the twelve agents by five and uses lines of its own.
task automatic grant_round(int round);
  int agents[GRANT_AGENTS] = '{3, 8, 11, 16, 19, 24, 27, 32, 40, 45, 51, 58};
  foreach (agents[i]) agents[i] = (agents[i] + 5 * round) % N;
  for (int a = 0; a < N; a++) begin
    grant_at[a].delete();
    grant_return_at[a].delete();
    grant_return_count[a].delete();
    grant_request_at[a].delete();
    grant_request_more[a].delete();
    grant_done_at[a].delete();
    for (int t = 0; t < 16; t++) grant_open[a][t] = 0;
  end
  grant_start = cycle;
  grant_watch = 1;
  foreach (agents[i])
    for (int k = 0; k < GRANT_READS; k++)
      push(agents[i], CMD_RD_SHARED,
           line_of_slice(GRANT_BASE + longint'((round * N + agents[i]) * GRANT_READS + k)));
  wait_idle(60000);
  grant_watch = 0;
  grant_end = cycle;
  foreach (agents[i]) begin
    string text;
    text = "";
    foreach (grant_at[agents[i]][g]) text = {text, $sformatf(" %0d", grant_at[agents[i]][g] - grant_start)};
    $display("round %0d: agent %0d grants at%s", round, agents[i], text);
  end
  grant_check(agents);
endtask

task automatic test_grant_round_robin();
  mem_fixed = 1;
  mem_latency = 2500;
  max_outstanding = 16;
  wait_home_ready();
  for (int round = 0; round < GRANT_ROUNDS; round++) grant_round(round);
endtask

// background reads under lookups of one hot set
localparam int HOT_LINES = 50;
localparam int HOT_SET = 32'h1C3;
localparam int HOT_CYCLES = 30000;
localparam int HOT_INJECT = 700;
localparam int HOT_BOUND = 20;

task automatic test_scrub_bound_hot_set();
  logic [31:0] data;
  longint started;
  longint next_inject;
  longint first_seen;
  longint last_seen;
  longint longest;
  int last_set;
  int injections;
  int bit_index;
  mesh_bp_pct = 0;
  mem_bp_pct = 0;
  snoop_delay_max = 2;
  mem_lat_min = 10;
  mem_lat_max = 20;
  issue_pct = 100;
  max_outstanding = 16;
  wait_home_ready();
  footprint.delete();
  for (int k = 0; k < HOT_LINES; k++) footprint.push_back(line_in_set(HOT_SET % SETS, k));
  apb_wr(12'h050, 32'h0000_0001);
  for (int a = 0; a < N; a++) begin
    mode[a]     = MODE_RANDOM;
    ops_left[a] = 1000000;
  end

  // SCRUB_STATUS read back to back, and a single-bit injection every HOT_INJECT cycles
  started     = cycle;
  next_inject = cycle + HOT_INJECT;
  injections  = 0;
  bit_index   = 0;
  last_set    = -1;
  first_seen  = -1;
  last_seen   = -1;
  longest     = 0;
  while (cycle - started < HOT_CYCLES) begin
    if (cycle >= next_inject) begin
      apb_rd(12'h028, data);
      if (!data[31]) begin
        apb_wr(12'h028, arm_value(7'(1 << bit_index)));
        injections++;
        bit_index = (bit_index + 1) % 7;
      end
      next_inject = cycle + HOT_INJECT;
    end
    apb_rd(12'h054, data);
    if (int'(data[11:0]) != last_set) begin
      if (last_seen - first_seen > longest) longest = last_seen - first_seen;
      last_set   = int'(data[11:0]);
      first_seen = scrub_seen_cycle;
    end
    last_seen = scrub_seen_cycle;
  end
  for (int a = 0; a < N; a++) ops_left[a] = 0;
  wait_idle(100000);

  // a full pass of the idle scrub finds any error left in the set
  repeat (SETS + 100) @(posedge clk);
  apb_wr(12'h050, 32'h0);
  $display("hot set: %0d injections, longest run of one SCRUB_STATUS.SET value %0d cycles", injections, longest);
  if (longest > HOT_BOUND)
    tb_error($sformatf("SCRUB_STATUS.SET held one value for %0d cycles, a scrub read started more than %0d cycles after it was due",
                       longest, HOT_BOUND));
  apb_rd(12'h028, data);
  if (data[31]) tb_error("ECC_INJ still armed after the traffic");
  apb_rd(12'h020, data);
  $display("hot set: ECC_COUNT %h", data);
  if (data[31:16] != 16'd0 || int'(data[15:0]) > injections || data[15:0] == 16'd0)
    tb_error($sformatf("ECC_COUNT %h after %0d single-bit injections", data, injections));
endtask

task automatic run_test_ecc_credit(string name, output bit found);
  found = 1;
  case (name)
    "ecc_miscorrect_pointer_pair_read_unique": test_miscorrect_read_unique();
    "ecc_miscorrect_pointer_pair_drain": test_miscorrect_drain();
    "ecc_miscorrect_pointer_pair_atomic": test_miscorrect_atomic();
    "ecc_miscorrect_pointer_pair_recall": test_miscorrect_recall();
    "ecc_miscorrect_unused_sharer_bit": test_miscorrect_unused_bit();
    "ecc_single_error_back_to_back": test_single_error_back_to_back();
    "ecc_single_error_scrub_behind": test_single_error_scrub_behind();
    "credit_grant_round_robin_after_full": test_grant_round_robin();
    "scrub_bound_hot_set": test_scrub_bound_hot_set();
    default: found = 0;
  endcase
endtask
