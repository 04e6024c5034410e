// helpers
function automatic result_t last_result(int a);
  result_t none;
  none.op = CMD_WAIT;
  none.la = '0;
  none.txn = -1;
  none.grant = '0;
  none.value = '0;
  none.data = 0;
  none.err = 0;
  none.sent = 0;
  none.done = 0;
  if (result_q[a].size() == 0) begin
    tb_error($sformatf("agent %0d has no completed request", a));
    return none;
  end
  return result_q[a][result_q[a].size()-1];
endfunction

function automatic void expect_state(int a, logic [39:0] la, int st, string what);
  if (state_of(a, la) != st)
    tb_error($sformatf("%s: agent %0d holds %h in state %0d, expected %0d", what, a, la,
                       state_of(a, la), st));
endfunction

function automatic void expect_states(int agents[$], logic [39:0] la, int st, string what);
  foreach (agents[i]) expect_state(agents[i], la, st, what);
endfunction

function automatic void expect_grant(int a, logic [1:0] grant, string what);
  result_t r;
  r = last_result(a);
  if (!r.data || r.grant != grant || r.err)
    tb_error($sformatf("%s: agent %0d got data %0d grant %0d err %0d, expected grant %0d", what, a,
                       r.data, r.grant, r.err, grant));
endfunction

function automatic void expect_value(int a, logic [511:0] value, string what);
  result_t r;
  r = last_result(a);
  if (r.value != value)
    tb_error($sformatf("%s: agent %0d read %h, expected %h", what, a, r.value[63:0], value[63:0]));
endfunction

function automatic void expect_values(int agents[$], logic [511:0] value, string what);
  foreach (agents[i]) expect_value(agents[i], value, what);
endfunction

function automatic void expect_no_data(int a, bit err, string what);
  result_t r;
  r = last_result(a);
  if (r.data || r.err != err)
    tb_error($sformatf("%s: agent %0d got data %0d err %0d, expected no data and err %0d", what, a,
                       r.data, r.err, err));
endfunction

function automatic void expect_memory(logic [39:0] la, logic [511:0] value, string what);
  if (mem_line(la) != value)
    tb_error($sformatf("%s: memory holds %h for %h, expected %h", what, mem_line(la)
                       [63:0], la, value[63:0]));
endfunction

task automatic op(int a, cmd_op_e cmd, logic [39:0] la, int arg = 0);
  push(a, cmd, la, arg);
  wait_idle();
endtask

task automatic random_traffic(int lines, int ops, int bp, bit few_sets, longint base);
  footprint.delete();
  for (int i = 0; i < lines; i++) begin
    if (few_sets) footprint.push_back(line_in_set(32'h155 + SETS / 16 * (i % 2), i / 2 + int'(base)));
    else footprint.push_back(line_of_slice(base + longint'(i)));
  end
  mesh_bp_pct     = bp;
  mem_bp_pct      = bp;
  snoop_delay_max = 20;
  mem_lat_min     = 20;
  mem_lat_max     = 90;
  for (int a = 0; a < N; a++) begin
    mode[a]     = MODE_RANDOM;
    ops_left[a] = ops;
  end
endtask

// flows
task automatic test_rs_flows();
  logic [39:0] la;
  la = line_of_slice(16);
  wait_home_ready();
  op(0, CMD_RD_SHARED, la);
  expect_grant(0, `BZ_GRANT_E, "ReadShared on invalid");
  op(1, CMD_RD_SHARED, la);
  expect_grant(1, `BZ_GRANT_S, "ReadShared on unique");
  expect_state(0, la, ST_S, "ReadShared on unique");
  op(2, CMD_RD_SHARED, la);
  expect_grant(2, `BZ_GRANT_S, "ReadShared on pointer form");
  op(7, CMD_RD_SHARED, la);
  expect_grant(7, `BZ_GRANT_S, "ReadShared on coarse form");
  expect_states('{0, 1, 2, 7}, la, ST_S, "ReadShared flows");
endtask

task automatic test_ru_flows();
  logic [39:0] la;
  wait_home_ready();
  la = line_of_slice(32);
  op(0, CMD_RD_UNIQUE, la);
  expect_grant(0, `BZ_GRANT_E, "ReadUnique on invalid");
  op(1, CMD_RD_UNIQUE, la);
  expect_grant(1, `BZ_GRANT_E, "ReadUnique on clean unique");
  expect_state(0, la, ST_I, "ReadUnique on clean unique");
  op(1, CMD_STORE, la);
  op(2, CMD_RD_UNIQUE, la);
  expect_grant(2, `BZ_GRANT_M, "ReadUnique on modified unique");
  expect_value(2, last_value[la], "ReadUnique on modified unique");
  expect_state(1, la, ST_I, "ReadUnique on modified unique");

  la = line_of_slice(33);
  op(0, CMD_RD_SHARED, la);
  op(1, CMD_RD_SHARED, la);
  op(2, CMD_RD_UNIQUE, la);
  expect_grant(2, `BZ_GRANT_E, "ReadUnique on pointer form");
  expect_state(0, la, ST_I, "ReadUnique on pointer form");
  expect_state(1, la, ST_I, "ReadUnique on pointer form");

  la = line_of_slice(34);
  op(0, CMD_RD_SHARED, la);
  op(5, CMD_RD_SHARED, la);
  op(9, CMD_RD_SHARED, la);
  op(13, CMD_RD_UNIQUE, la);
  expect_grant(13, `BZ_GRANT_E, "ReadUnique on coarse form");
  expect_states('{0, 5, 9}, la, ST_I, "ReadUnique on coarse form");

  la = line_of_slice(35);
  op(0, CMD_RD_SHARED, la);
  op(4, CMD_RD_SHARED, la);
  op(8, CMD_RD_SHARED, la);
  op(4, CMD_RD_UNIQUE, la);
  expect_grant(4, `BZ_GRANT_E, "ReadUnique on coarse form by a sharer");
  expect_states('{0, 8}, la, ST_I, "ReadUnique on coarse form by a sharer");
endtask

task automatic test_wb_evict_flows();
  logic [39:0] la;
  wait_home_ready();
  la = line_of_slice(48);
  op(0, CMD_RD_UNIQUE, la);
  op(0, CMD_STORE, la);
  op(0, CMD_WRITEBACK, la);
  if (!last_result(0).data) tb_error("WriteBack of a unique line completed without SendData");
  expect_memory(la, last_value[la], "WriteBack on unique");
  op(1, CMD_RD_SHARED, la);
  expect_grant(1, `BZ_GRANT_E, "ReadShared after WriteBack");
  expect_value(1, last_value[la], "ReadShared after WriteBack");

  la = line_of_slice(49);
  op(0, CMD_RD_SHARED, la);
  op(0, CMD_EVICT, la);
  expect_no_data(0, 0, "Evict on unique");
  op(1, CMD_RD_SHARED, la);
  expect_grant(1, `BZ_GRANT_E, "ReadShared after Evict on unique");

  la = line_of_slice(50);
  op(0, CMD_RD_SHARED, la);
  op(1, CMD_RD_SHARED, la);
  op(0, CMD_EVICT, la);
  expect_no_data(0, 0, "Evict on pointer form");
  op(1, CMD_EVICT, la);
  op(2, CMD_RD_SHARED, la);
  expect_grant(2, `BZ_GRANT_E, "ReadShared after both pointers evicted");

  la = line_of_slice(51);
  op(0, CMD_RD_SHARED, la);
  op(5, CMD_RD_SHARED, la);
  op(9, CMD_RD_SHARED, la);
  op(0, CMD_EVICT, la);
  expect_no_data(0, 0, "Evict on coarse form");
  op(13, CMD_RD_SHARED, la);
  expect_grant(13, `BZ_GRANT_S, "ReadShared after Evict on coarse form");

  la = line_of_slice(52);
  mesh_fixed = 1;
  op(0, CMD_RD_SHARED, la);
  op(1, CMD_RD_SHARED, la);
  push(2, CMD_RD_UNIQUE, la);
  push(0, CMD_WAIT, la, 3);
  push(0, CMD_EVICT, la);
  wait_idle();
  expect_no_data(0, 0, "Evict meeting an invalidation");
  expect_grant(2, `BZ_GRANT_E, "ReadUnique meeting an Evict");
  op(3, CMD_RD_SHARED, la);
  expect_grant(3, `BZ_GRANT_S, "ReadShared of a line kept unique by a stale Evict");
  expect_state(2, la, ST_S, "ReadShared of a line kept unique by a stale Evict");
  mesh_fixed = 0;

  la = line_of_slice(53);
  op(0, CMD_RD_SHARED, la);
  op(1, CMD_RD_SHARED, la);
  op(0, CMD_EVICT, la);
  op(2, CMD_RD_UNIQUE, la);
  expect_grant(2, `BZ_GRANT_E, "ReadUnique after one pointer evicted");
  expect_state(1, la, ST_I, "ReadUnique after one pointer evicted");
endtask

task automatic test_fwd_copy_home();
  logic [39:0] la;
  wait_home_ready();
  la = line_of_slice(64);
  op(0, CMD_RD_UNIQUE, la);
  op(0, CMD_STORE, la);
  op(1, CMD_RD_SHARED, la);
  expect_grant(1, `BZ_GRANT_S, "ReadShared of a modified line");
  expect_value(1, last_value[la], "ReadShared of a modified line");
  expect_state(0, la, ST_S, "ReadShared of a modified line");
  expect_memory(la, last_value[la], "copy to home");
  op(2, CMD_RD_SHARED, la);
  expect_grant(2, `BZ_GRANT_S, "ReadShared after the copy");
  expect_value(2, last_value[la], "ReadShared after the copy");
endtask

// forward meets a write-back in flight
task automatic test_wb_crossing(cmd_op_e cmd);
  logic [39:0] la;
  logic [511:0] value;
  mesh_fixed = 1;
  wait_home_ready();
  la = line_of_slice(80 + longint'(cmd));
  op(0, CMD_RD_UNIQUE, la);
  op(0, CMD_STORE, la);
  value = last_value[la];
  push(4, cmd, la);
  push(0, CMD_WAIT, la, 3);
  push(0, CMD_WRITEBACK, la);
  wait_idle();
  expect_no_data(0, 0, "WriteBack crossed by a forward");
  expect_value(4, value, "forward from the write-back buffer");
  case (cmd)
    CMD_RD_SHARED: begin
      expect_grant(4, `BZ_GRANT_S, "ReadShared crossing a WriteBack");
      expect_memory(la, value, "ReadShared crossing a WriteBack");
      op(8, CMD_RD_SHARED, la);
      expect_grant(8, `BZ_GRANT_S, "ReadShared after the crossing");
    end
    CMD_RD_UNIQUE: begin
      expect_grant(4, `BZ_GRANT_M, "ReadUnique crossing a WriteBack");
      expect_state(4, la, ST_M, "ReadUnique crossing a WriteBack");
    end
    default: begin
      expect_grant(4, `BZ_GRANT_COPY, "ReadOnce crossing a WriteBack");
      expect_memory(la, value, "ReadOnce crossing a WriteBack");
      op(8, CMD_RD_SHARED, la);
      expect_grant(8, `BZ_GRANT_E, "ReadShared after the crossing");
    end
  endcase
  expect_state(0, la, ST_I, "WriteBack crossed by a forward");
endtask

task automatic test_fwd_clean_evict();
  logic [39:0] la;
  mesh_fixed = 1;
  wait_home_ready();
  la = line_of_slice(96);
  op(0, CMD_RD_SHARED, la);
  push(4, CMD_RD_SHARED, la);
  push(0, CMD_WAIT, la, 3);
  push(0, CMD_EVICT, la);
  wait_idle();
  expect_grant(4, `BZ_GRANT_S, "ReadShared forward meeting an Evict");
  expect_value(4, mem_line(la), "ReadShared forward meeting an Evict");
  op(8, CMD_RD_UNIQUE, la);
  expect_grant(8, `BZ_GRANT_E, "ReadUnique after the crossing");
  expect_state(4, la, ST_I, "ReadUnique after the crossing");

  la = line_of_slice(97);
  op(0, CMD_RD_SHARED, la);
  push(4, CMD_RD_UNIQUE, la);
  push(0, CMD_WAIT, la, 3);
  push(0, CMD_EVICT, la);
  wait_idle();
  expect_grant(4, `BZ_GRANT_E, "ReadUnique forward meeting an Evict");
  expect_value(4, mem_line(la), "ReadUnique forward meeting an Evict");
endtask

task automatic test_group_bcast();
  logic [39:0] la;
  wait_home_ready();
  la = line_of_slice(112);
  op(1, CMD_RD_SHARED, la);
  op(6, CMD_RD_SHARED, la);
  op(11, CMD_RD_SHARED, la);
  op(5, CMD_RD_UNIQUE, la);
  expect_grant(5, `BZ_GRANT_E, "group broadcast covering the requester");
  for (int a = 0; a < 16; a++)
  if (a != 5) expect_state(a, la, ST_I, "group broadcast covering the requester");

  la = line_of_slice(113);
  op(2, CMD_RD_SHARED, la);
  op(7, CMD_RD_SHARED, la);
  op(12, CMD_RD_SHARED, la);
  op(7, CMD_RD_UNIQUE, la);
  expect_grant(7, `BZ_GRANT_E, "group broadcast from a sharer");
  expect_states('{2, 12}, la, ST_I, "group broadcast from a sharer");
endtask

task automatic test_upgrade();
  logic [39:0] la;
  mesh_fixed = 1;
  wait_home_ready();
  la = line_of_slice(128);
  op(0, CMD_RD_SHARED, la);
  op(1, CMD_RD_SHARED, la);
  op(1, CMD_UPGRADE, la);
  expect_no_data(1, 0, "Upgrade on pointer form");
  expect_state(1, la, ST_E, "Upgrade on pointer form");
  expect_state(0, la, ST_I, "Upgrade on pointer form");

  la = line_of_slice(129);
  op(0, CMD_RD_SHARED, la);
  op(4, CMD_RD_SHARED, la);
  op(8, CMD_RD_SHARED, la);
  op(4, CMD_UPGRADE, la);
  expect_grant(4, `BZ_GRANT_E, "Upgrade on coarse form");
  expect_states('{0, 8}, la, ST_I, "Upgrade on coarse form");
endtask

task automatic test_upgrade_invalidated();
  logic [39:0] la;
  mesh_fixed = 1;
  wait_home_ready();
  la = line_of_slice(144);
  op(0, CMD_RD_SHARED, la);
  op(1, CMD_RD_SHARED, la);
  push(0, CMD_RD_UNIQUE, la);
  push(1, CMD_WAIT, la, 3);
  push(1, CMD_UPGRADE, la);
  wait_idle();
  expect_grant(0, `BZ_GRANT_E, "ReadUnique ahead of an Upgrade");
  expect_grant(1, `BZ_GRANT_E, "Upgrade whose copy was invalidated");
  expect_state(0, la, ST_I, "Upgrade whose copy was invalidated");
  expect_state(1, la, ST_E, "Upgrade whose copy was invalidated");
endtask

task automatic test_wbb_surrender();
  logic [39:0] la;
  logic [511:0] value;
  mesh_fixed = 1;
  wait_home_ready();
  la = line_of_slice(160);
  op(0, CMD_RD_UNIQUE, la);
  op(0, CMD_STORE, la);
  value = last_value[la];
  push(4, CMD_RD_SHARED, la);
  push(1, CMD_WAIT, la, 2);
  push(1, CMD_RD_UNIQUE, la);
  push(8, CMD_WAIT, la, 4);
  push(8, CMD_RD_SHARED, la);
  push(12, CMD_WAIT, la, 6);
  push(12, CMD_RD_SHARED, la);
  push(16, CMD_WAIT, la, 8);
  push(16, CMD_RD_UNIQUE, la);
  push(0, CMD_WAIT, la, 10);
  push(0, CMD_WRITEBACK, la);
  wait_idle();
  expect_no_data(0, 0, "surrendered WriteBack");
  expect_values('{4, 1, 8, 12, 16}, value, "chain behind a surrendered WBB");
  expect_grant(16, `BZ_GRANT_E, "last ReadUnique of the chain");
  expect_states('{0, 1, 4, 8, 12}, la, ST_I, "chain behind a surrendered WBB");
  expect_memory(la, value, "surrendered WriteBack");
endtask

task automatic test_random(int lines, int ops, int bp, bit few_sets);
  random_traffic(lines, ops, bp, few_sets, 4096);
  wait_home_ready();
  wait_idle(300000);
endtask

task automatic test_reset_mid_traffic();
  check_reset_outputs = 1;
  random_traffic(24, 400, 10, 0, 8192);
  wait_home_ready();
  repeat (2000) @(posedge clk);
  if (all_idle()) tb_error("traffic ended before the reset");
  for (int a = 0; a < N; a++) ops_left[a] = 0;
  reset_domain(3);
  if (home_ready) tb_error("home ready right after reset");
  random_traffic(24, 10, 10, 0, 12288);
  wait_home_ready();
  wait_idle(300000);
endtask

task automatic test_reset_first_cycle();
  logic [39:0] la;
  longint credit_cycle;
  la = line_of_slice(176);
  check_reset_outputs = 1;
  wait_home_ready();
  op(0, CMD_RD_UNIQUE, la);
  op(0, CMD_STORE, la);
  accept_cycle.delete();
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  push(0, CMD_RD_SHARED, line_of_slice(177));
  push(1, CMD_RD_UNIQUE, line_of_slice(178));
  rst_n <= 1'b1;
  wait_home_ready();
  credit_cycle = first_credit_cycle;
  wait_idle();
  expect_grant(0, `BZ_GRANT_E, "ReadShared in the first cycle after reset");
  expect_grant(1, `BZ_GRANT_E, "ReadUnique in the first cycle after reset");
  if (accept_cycle.size() == 0) tb_error("no request seen after reset");
  else begin
    longint first;
    first = -1;
    foreach (accept_cycle[key]) if (first < 0 || accept_cycle[key] < first) first = accept_cycle[key];
    $display("first credit at cycle %0d, first request at the home port at cycle %0d",
             credit_cycle, first);
    if (first != credit_cycle + 1) tb_error("request did not use the first credited cycle");
  end
  op(2, CMD_RD_SHARED, la);
  expect_grant(2, `BZ_GRANT_E, "line held before reset reads as invalid");
endtask

task automatic test_err_opcode();
  logic [39:0] la;
  errors_expected = 1;
  wait_home_ready();
  la = line_of_slice(192);
  for (int code = 7; code < 16; code += 4) begin
    op(0, CMD_RAW, la, code);
    expect_no_data(0, 1, $sformatf("unknown opcode %0d", code));
  end
  op(0, CMD_RD_SHARED, la);
  expect_grant(0, `BZ_GRANT_E, "ReadShared after unknown opcodes");
endtask

task automatic test_err_slice();
  logic [39:0] bad;
  errors_expected = 1;
  wait_home_ready();
  bad = line_other_slice(5);
  op(0, CMD_RD_SHARED, bad);
  expect_no_data(0, 1, "ReadShared to another slice");
  op(1, CMD_RD_UNIQUE, bad);
  expect_no_data(1, 1, "ReadUnique to another slice");
  op(2, CMD_RD_ONCE, bad);
  expect_no_data(2, 1, "ReadOnce to another slice");
  op(0, CMD_RD_SHARED, line_of_slice(5));
  expect_grant(0, `BZ_GRANT_E, "ReadShared after wrong-slice requests");
endtask

task automatic test_axi_read_error();
  logic [39:0] la;
  result_t r;
  errors_expected = 1;
  wait_home_ready();
  la = line_of_slice(208);
  err_line[la] = 1;
  op(0, CMD_RD_SHARED, la);
  r = last_result(0);
  if (!r.data || !r.err) tb_error("memory read error not marked in CompData");
  op(0, CMD_EVICT, la);
  op(1, CMD_RD_ONCE, la);
  r = last_result(1);
  if (!r.data || !r.err) tb_error("memory read error not marked in ReadOnce CompData");
  op(2, CMD_RD_SHARED, line_of_slice(209));
  expect_grant(2, `BZ_GRANT_E, "ReadShared after a read error");
endtask

task automatic test_all_trackers_same_line();
  logic [39:0] common;
  longint accepted[$];
  longint done[$];
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 400;
  common = line_of_slice(224);
  wait_home_ready();
  accept_cycle.delete();
  for (int a = 0; a < N; a++) begin
    push(a, CMD_RD_SHARED, line_of_slice(1024 + longint'(a)));
    push(a, CMD_RD_UNIQUE, common);
  end
  wait_idle(200000);
  for (int a = 0; a < N; a++) begin
    result_t r;
    r = last_result(a);
    if (r.la != common || !r.data) tb_error($sformatf("agent %0d did not finish its ReadUnique", a));
  end
endtask

task automatic test_latency();
  longint req_at;
  logic [39:0] la;
  int miss;
  int fwd;
  mesh_fixed = 1;
  mem_fixed  = 1;
  wait_home_ready();
  repeat (50) @(posedge clk);
  la = line_of_slice(240);
  watch_la = la;
  watch_clear();
  op(0, CMD_RD_SHARED, la);
  miss = watch_ar < 0 || watch_req < 0 ? -1 : int'(watch_ar - watch_req);
  watch_clear();
  op(1, CMD_RD_SHARED, la);
  fwd = watch_snp < 0 || watch_req < 0 ? -1 : int'(watch_snp - watch_req);
  $display("latency: miss %0d cycles to AR valid, forward %0d cycles to snoop valid (limit 7)",
           miss, fwd);
  if (miss > 7 || miss < 0) tb_error($sformatf("miss latency %0d", miss));
  if (fwd > 7 || fwd < 0) tb_error($sformatf("forward latency %0d", fwd));
endtask

task automatic test_throughput(bit jitter);
  int start;
  int lines;
  real rate;
  mesh_fixed = 1;
  mem_fixed  = !jitter;
  mem_latency = 100;
  mem_lat_min = 60;
  mem_lat_max = 140;
  max_outstanding = 5;
  stream_base = 64'h10000;
  wait_home_ready();
  for (int a = 0; a < N; a++) begin
    mode[a]     = MODE_STREAM;
    ops_left[a] = 1000000;
  end
  start = lines_delivered;
  repeat (20000) @(posedge clk);
  lines = lines_delivered - start;
  for (int a = 0; a < N; a++) ops_left[a] = 1;
  rate = real'(lines) / 20000.0;
  $display("throughput: %0d lines in 20000 cycles, %0.3f lines per cycle%s", lines, rate,
           jitter ? " (memory latency 60 to 140)" : " (limit 0.45)");
  if (!jitter && rate < 0.45) tb_error($sformatf("throughput %0.3f below 0.45", rate));
  wait_idle(100000);
endtask

// the same with the scrub enabled at its reset interval
task automatic test_throughput_scrub();
  wait_home_ready();
  apb_wr(12'h050, 32'h0000_0001);
  test_throughput(0);
endtask

task automatic test_fairness();
  logic [39:0] la;
  int order[$];
  longint max_wait;
  int worst;
  mesh_fixed = 1;
  mem_fixed  = 1;
  la = line_of_slice(256);
  wait_home_ready();
  accept_cycle.delete();
  for (int a = 0; a < N; a++) push(a, CMD_RD_UNIQUE, la);
  wait_idle(200000);
  for (int a = 0; a < N; a++) order.push_back(a);
  order.sort() with (accept_cycle[{6'(item), 4'(last_result(item).txn)}]);
  max_wait = 0;
  worst = 0;
  for (int i = 0; i < N; i++) begin
    result_t r;
    longint acc;
    longint wait_time;
    r = last_result(order[i]);
    acc = accept_cycle[{6'(order[i]), 4'(r.txn)}];
    wait_time = r.done - acc;
    if (wait_time > max_wait) begin
      max_wait = wait_time;
      worst = order[i];
    end
    if (i > 0 && r.done < last_result(order[i-1]).done)
      tb_error($sformatf("agent %0d accepted at %0d got its data before agent %0d accepted earlier",
                         order[i], acc, order[i-1]));
  end
  $display("fairness: maximum wait %0d cycles (agent %0d, served %0d requests ahead)", max_wait,
           worst, N - 1);
endtask

task automatic test_io_smoke();
  logic [39:0] la;
  logic [511:0] data;
  logic [511:0] back;
  logic [1:0] resp;
  bit ok;
  wait_home_ready();
  la = line_of_slice(272);
  data = {16{32'hc0de_0000 + la[31:0]}};
  u_io.write_line(4'd3, la, data, '1, resp, ok);
  if (ok && resp != `BZ_AXI_RESP_OKAY) tb_error("I/O write response not OKAY");
  if (ok) u_io.read_line(4'd3, la, back, resp, ok);
  if (ok && back != data) tb_error("I/O read did not return the I/O write");
  if (ok) expect_memory(la, data, "I/O write");
endtask

task automatic test_io_first_cycle();
  logic [511:0] back;
  logic [1:0] resp;
  bit ok;
  wait_home_ready();
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  u_io.read_line(4'd1, line_of_slice(288), back, resp, ok);
  if (ok && back != mem_line(line_of_slice(288))) tb_error("I/O read after reset returned wrong data");
endtask

task automatic test_apb_smoke();
  logic [31:0] data;
  bit err;
  bit ok;
  wait_home_ready();
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  u_apb.read(12'h004, data, err, ok);
  if (ok && (err || data[31] || data[3:0] != slice_id))
    tb_error($sformatf("CONFIG reads %h with error %0d during initialization", data, err));
  wait_home_ready();
  u_apb.read(12'h000, data, err, ok);
  if (ok && (err || data != 32'h425A_0101))
    tb_error($sformatf("ID reads %h with error %0d", data, err));
  u_apb.read(12'h004, data, err, ok);
  if (ok && (err || !data[31] || data[3:0] != slice_id || data[11:8] != `BZ_SET_BITS ||
             data[15:12] != `BZ_TRK_BITS))
    tb_error($sformatf("CONFIG reads %h with error %0d after initialization", data, err));
  u_apb.read(12'h00c, data, err, ok);
  if (ok && (!err || data != 0)) tb_error("unmapped APB address answered without PSLVERR");
endtask

// recall and memory probes
int     recall_snoops[logic [39:0]];
longint first_ar[logic [39:0]];

always @(posedge clk) begin
  if (rst_n && m_snp_valid && m_snp_flit[`BZ_SNP_OP] == `BZ_SNP_RECALL)
    recall_snoops[m_snp_flit[`BZ_SNP_LA]] = recall_snoops.exists(m_snp_flit[`BZ_SNP_LA]) ?
        recall_snoops[m_snp_flit[`BZ_SNP_LA]] + 1 : 1;
  if (rst_n && m_axi_arvalid && m_axi_arready &&
      !first_ar.exists(m_axi_araddr[`BZ_PA_W-1:`BZ_OFF_W]))
    first_ar[m_axi_araddr[`BZ_PA_W-1:`BZ_OFF_W]] = cycle;
end

function automatic int recalls_of(logic [39:0] la);
  return recall_snoops.exists(la) ? recall_snoops[la] : 0;
endfunction

function automatic logic [11:0] set_of(logic [39:0] la);
  return la[`BZ_SET_BITS+3:4];
endfunction

// fill a set with lines held by two agents each, so no way holds a single agent
task automatic fill_set_shared(int unsigned set, int first_k, int count, int agent_base);
  for (int k = first_k; k < first_k + count; k++) begin
    push((agent_base + 2 * k) % N, CMD_RD_SHARED, line_in_set(set, k));
    push((agent_base + 2 * k + 1) % N, CMD_RD_SHARED, line_in_set(set, k));
  end
  wait_idle(100000);
endtask

// requests of one line are served in acceptance order
function automatic void check_fairness(logic [39:0] la, int agents[$], string what);
  int order[$];
  longint max_wait;
  int worst;
  order = agents;
  order.sort() with (accept_cycle[{6'(item), 4'(last_result(item).txn)}]);
  max_wait = 0;
  worst = 0;
  foreach (order[i]) begin
    result_t r;
    longint acc;
    longint wait_time;
    r = last_result(order[i]);
    if (r.la != la || !r.data) tb_error($sformatf("%s: agent %0d did not finish its request", what, order[i]));
    acc = accept_cycle[{6'(order[i]), 4'(r.txn)}];
    wait_time = r.done - acc;
    if (wait_time > max_wait) begin
      max_wait = wait_time;
      worst = order[i];
    end
    if (i > 0 && r.done < last_result(order[i-1]).done)
      tb_error($sformatf("%s: agent %0d accepted at %0d got its data before agent %0d accepted earlier",
                         what, order[i], acc, order[i-1]));
  end
  $display("%s: maximum wait %0d cycles (agent %0d, %0d requests)", what, max_wait, worst,
           order.size());
endfunction

task automatic test_victim_in_flight();
  int unsigned sets[3] = '{32'h301, 32'h302, 32'h303};
  int gaps[3] = '{1, 3, 12};
  mesh_fixed = 1;
  wait_home_ready();
  foreach (sets[i]) begin
    logic [39:0] victim;
    logic [39:0] missing;
    logic [511:0] value;
    victim  = line_in_set(sets[i], 0);
    missing = line_in_set(sets[i], 16);
    op(0, CMD_RD_UNIQUE, victim);
    op(0, CMD_STORE, victim);
    value = last_value[victim];
    fill_set_shared(sets[i], 1, 15, 16);
    push(1, CMD_RD_SHARED, missing);
    push(2, CMD_WAIT, victim, gaps[i]);
    push(2, CMD_RD_UNIQUE, victim);
    wait_idle(100000);
    expect_grant(1, `BZ_GRANT_E, "miss needing a victim");
    expect_value(2, value, "ReadUnique of a victim line");
    expect_state(0, victim, ST_I, "owner of a victim line");

    // Requests of different lines may look up in either order, so the ReadUnique one cycle
    // behind the miss can still find the line held and keep it from being the victim.
    if (recalls_of(victim) > 0) begin
      expect_grant(2, `BZ_GRANT_E, "ReadUnique of a line under recall");
      expect_memory(victim, value, "recalled dirty line");
    end else if (gaps[i] > 1) begin
      tb_error($sformatf("set %h: line %h was not recalled", sets[i], victim));
    end else begin
      expect_grant(2, `BZ_GRANT_M, "ReadUnique looked up ahead of the miss");
      $display("set %h: the ReadUnique looked up first, so another way was the victim", sets[i]);
    end
  end
endtask

task automatic test_all_ways_busy();
  int unsigned set = 32'h320;
  logic [39:0] late;
  longint first_done;
  int lost;
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 600;
  late = line_in_set(set, 16);
  wait_home_ready();
  for (int a = 0; a < 16; a++) push(a, CMD_RD_SHARED, line_in_set(set, a));
  push(16, CMD_WAIT, late, 60);
  push(16, CMD_RD_SHARED, late);
  wait_idle(100000);
  first_done = -1;
  lost = 0;
  for (int a = 0; a < 16; a++) begin
    result_t r;
    r = last_result(a);
    if (r.la != line_in_set(set, a) || !r.data || r.grant != `BZ_GRANT_E)
      tb_error($sformatf("agent %0d did not get line %0d of the set in E", a, a));
    if (first_done < 0 || r.done < first_done) first_done = r.done;
    if (state_of(a, line_in_set(set, a)) == ST_I) begin
      lost++;
      if (recalls_of(line_in_set(set, a)) == 0)
        tb_error($sformatf("agent %0d lost line %0d without a recall", a, a));
    end
  end
  if (last_result(16).sent > first_done)
    tb_error("seventeenth line sent after a way was already free");
  expect_grant(16, `BZ_GRANT_E, "seventeenth line of a busy set");
  expect_value(16, mem_line(late), "seventeenth line of a busy set");
  if (lost != 1) tb_error($sformatf("%0d lines of the set recalled, expected 1", lost));
  if (!first_ar.exists(late)) tb_error("seventeenth line never read from memory");
  else if (first_ar[late] < first_done)
    tb_error($sformatf("seventeenth line read at %0d, before any way was free (%0d)",
                       first_ar[late], first_done));
endtask

task automatic test_recall_entries_busy();
  logic [39:0] late[12];
  int recalled;
  wait_home_ready();
  for (int s = 0; s < 12; s++) begin
    for (int k = 0; k < 16; k++) push((s * 16 + k) % N, CMD_RD_SHARED, line_in_set(32'h340 + s, k));
  end
  wait_idle(100000);
  snoop_delay_max = 400;
  mesh_fixed = 1;
  for (int s = 0; s < 12; s++) begin
    late[s] = line_in_set(32'h340 + s, 16);
    push((s * 5 + 3) % N, CMD_RD_SHARED, late[s]);
  end
  wait_idle(100000);
  for (int s = 0; s < 12; s++) begin
    result_t r;
    r = last_result((s * 5 + 3) % N);
    if (r.la != late[s] || !r.data || r.grant != `BZ_GRANT_E || r.value != mem_line(late[s]))
      tb_error($sformatf("miss in set %h did not complete with the memory line in E", 32'h340 + s));
  end
  recalled = 0;
  for (int s = 0; s < 12; s++)
  for (int k = 0; k < 16; k++) if (recalls_of(line_in_set(32'h340 + s, k)) > 0) recalled++;
  $display("recall entries: %0d lines recalled for 12 misses", recalled);
  if (recalled != 12) tb_error($sformatf("%0d lines recalled, expected 12", recalled));
endtask

task automatic test_fairness_recall();
  int unsigned set = 32'h360;
  logic [39:0] victim;
  int agents[$];
  int waited;
  longint gone;
  longint first;
  mesh_fixed = 1;
  mem_fixed  = 1;
  victim = line_in_set(set, 0);
  wait_home_ready();
  op(0, CMD_RD_UNIQUE, victim);
  op(0, CMD_STORE, victim);
  fill_set_shared(set, 1, 15, 0);
  accept_cycle.delete();
  push(40, CMD_RD_SHARED, line_in_set(set, 16));
  for (int a = 1; a < N; a++) begin
    push(a, CMD_WAIT, victim, 2);
    push(a, CMD_RD_UNIQUE, victim);
    agents.push_back(a);
  end
  // the owner asks again only once the recall has taken its copy
  waited = 0;
  while (state_of(0, victim) != ST_I && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  gone = cycle;
  push(0, CMD_RD_UNIQUE, victim);
  agents.push_back(0);
  wait_idle(200000);
  if (recalls_of(victim) == 0) tb_error("line was not under recall");
  first = -1;
  for (int a = 1; a < N; a++) begin
    longint acc;
    acc = accept_cycle[{6'(a), 4'(last_result(a).txn)}];
    if (first < 0 || acc < first) first = acc;
  end
  if (first > gone)
    tb_error($sformatf("first ReadUnique accepted at %0d, after the owner lost its copy at %0d", first, gone));
  check_fairness(victim, agents, "fairness under recall");
endtask

task automatic test_read_behind_writeback();
  logic [39:0] la;
  logic [511:0] value;
  mesh_fixed = 1;
  wait_home_ready();
  la = line_of_slice(300);
  op(0, CMD_RD_UNIQUE, la);
  op(0, CMD_STORE, la);
  value = last_value[la];
  req_delay_extra[0] = 40;
  push(0, CMD_WRITEBACK, la);
  push(0, CMD_RD_SHARED, la);
  push(4, CMD_WAIT, la, 3);
  push(4, CMD_RD_SHARED, la);
  wait_idle();
  req_delay_extra[0] = 0;
  if (result_q[0].size() < 2 || result_q[0][result_q[0].size()-2].op != CMD_WRITEBACK)
    tb_error("WriteBack result missing");
  else if (result_q[0][result_q[0].size()-2].data)
    tb_error("WriteBack overtaken by a forward still sent its data");
  if (result_q[0].size() >= 2 &&
      result_q[0][result_q[0].size()-1].sent < result_q[0][result_q[0].size()-2].done)
    tb_error("second request of the line sent before the WriteBack completed");
  expect_grant(4, `BZ_GRANT_S, "ReadShared overtaking a WriteBack");
  expect_value(4, value, "ReadShared overtaking a WriteBack");
  expect_grant(0, `BZ_GRANT_S, "ReadShared after the own WriteBack");
  expect_value(0, value, "ReadShared after the own WriteBack");
  expect_memory(la, value, "WriteBack crossed by a forward");
  expect_states('{0, 4}, la, ST_S, "read behind a WriteBack");
endtask

// apb helpers
task automatic apb_rd(logic [11:0] addr, output logic [31:0] data);
  bit err;
  bit ok;
  u_apb.read(addr, data, err, ok);
  if (!ok || err) tb_error($sformatf("APB read of %h failed (error %0d)", addr, err));
endtask

task automatic apb_wr(logic [11:0] addr, logic [31:0] data);
  bit err;
  bit ok;
  u_apb.write(addr, data, err, ok);
  if (!ok || err) tb_error($sformatf("APB write of %h failed (error %0d)", addr, err));
endtask

task automatic expect_reg(logic [11:0] addr, logic [31:0] value, string what);
  logic [31:0] data;
  apb_rd(addr, data);
  if (data != value) tb_error($sformatf("%s: register %h reads %h, expected %h", what, addr, data, value));
endtask

task automatic test_ctrl_regs();
  logic [31:0] config_value;
  logic [31:0] low;
  logic [31:0] high;
  longint count;
  wait_home_ready();
  config_value = {1'b1, 14'd0, 1'b0, 4'(`BZ_TRK_BITS), 4'(`BZ_SET_BITS), 4'd0, slice_id};
`ifdef BZ_SIZE_LAYOUT
  config_value[16] = 1'b1;
`endif
  expect_reg(12'h000, 32'h425A_0101, "ID");
  expect_reg(12'h004, config_value, "CONFIG");
  expect_reg(12'h044, 32'h0000_0001, "INT_MASK after reset");
  expect_reg(12'h104, 32'h0, "counter 0 after reset");
  apb_wr(12'h100, 32'h03);
  apb_wr(12'h110, 32'h02);
  foreach (sent_count[i]) sent_count[i] = 0;
  random_traffic(32, 40, 10, 0, 20480);
  wait_idle(300000);
  apb_rd(12'h104, low);
  apb_rd(12'h108, high);
  count = longint'({high[15:0], low});
  $display("ReadShared sent %0d, counted %0d", sent_count[`BZ_OP_RD_SHARED], count);
  if (count != longint'(sent_count[`BZ_OP_RD_SHARED]))
    tb_error($sformatf("ReadShared counter %0d, agents sent %0d", count, sent_count[`BZ_OP_RD_SHARED]));
  apb_rd(12'h114, low);
  apb_rd(12'h118, high);
  count = longint'({high[15:0], low});
  if (count != longint'(requests_sent))
    tb_error($sformatf("request counter %0d, agents sent %0d", count, requests_sent));
endtask

task automatic test_ecc_inject();
  logic [39:0] la;
  logic [39:0] lb;
  logic [31:0] data;
  mesh_fixed = 1;
  wait_home_ready();
  la = line_of_slice(320);
  lb = line_of_slice(336);

  // single-bit error, corrected
  apb_wr(12'h028, 32'h8000_0001);
  op(0, CMD_RD_SHARED, la);
  expect_reg(12'h028, 32'h0000_0001, "ECC_INJ after the injection");
  expect_reg(12'h020, 32'h0, "ECC_COUNT before the second lookup");
  op(1, CMD_RD_SHARED, la);
  expect_grant(1, `BZ_GRANT_S, "lookup of a corrected entry");
  expect_value(1, mem_line(la), "lookup of a corrected entry");
  expect_states('{0, 1}, la, ST_S, "lookup of a corrected entry");
  expect_reg(12'h020, 32'h0000_0001, "ECC_COUNT after a single-bit error");
  expect_reg(12'h024, {1'b1, 6'd0, 1'b0, 4'd0, 4'd0, 4'd0, set_of(la)}, "ECC_LAST after a single-bit error");
  expect_reg(12'h040, 32'h0000_0001, "INT_STATUS after a single-bit error");
  if (irq) tb_error("irq raised by a masked single-bit error");
  op(2, CMD_RD_UNIQUE, la);
  expect_grant(2, `BZ_GRANT_E, "ReadUnique after a corrected error");
  expect_states('{0, 1}, la, ST_I, "ReadUnique after a corrected error");

  // double-bit error, the entry is lost and the owner's Evict finds nothing
  apb_wr(12'h028, 32'h8000_0003);
  op(3, CMD_RD_SHARED, lb);
  op(3, CMD_EVICT, lb);
  expect_no_data(3, 0, "Evict of a double-bit entry");
  expect_reg(12'h020, 32'h0001_0001, "ECC_COUNT after a double-bit error");
  expect_reg(12'h024, {1'b1, 6'd0, 1'b1, 4'd0, 4'd0, 4'd0, set_of(lb)}, "ECC_LAST after a double-bit error");
  apb_rd(12'h040, data);
  if (data[1:0] != 2'b11) tb_error($sformatf("INT_STATUS %h after a double-bit error", data));
  if (!irq) tb_error("irq low after an unmasked double-bit error");
  op(4, CMD_RD_SHARED, lb);
  expect_grant(4, `BZ_GRANT_E, "ReadShared after a double-bit error");
  expect_value(4, mem_line(lb), "ReadShared after a double-bit error");
  apb_wr(12'h040, 32'h0000_0003);
  repeat (2) @(posedge clk);
  if (irq) tb_error("irq still high after INT_STATUS was cleared");
  apb_wr(12'h020, 32'h0);
  expect_reg(12'h020, 32'h0, "ECC_COUNT after a clear");
endtask

// one agent done with its commands while others may still be busy
task automatic agent_op(int a, cmd_op_e cmd, logic [39:0] la);
  int quiet;
  int waited;
  push(a, cmd, la);
  quiet  = 0;
  waited = 0;
  while (quiet < 50) begin
    @(posedge clk);
    waited++;
    if (agent_idle[a] && cmd_q[a].size() == 0) quiet++;
    else quiet = 0;
    if (waited > 20000) begin
      tb_error($sformatf("agent %0d not idle after 20000 cycles", a));
      return;
    end
  end
endtask

task automatic test_drain_copy_error();
  logic [39:0] dirty;
  logic [39:0] clean;
  logic [39:0] fresh;
  logic [39:0] held;
  logic [511:0] value;
  logic [31:0] data;
  errors_expected = 1;
  mesh_fixed = 1;
  repeat (4) @(posedge clk);
  wait_home_ready();
  dirty = line_of_slice(352);
  clean = line_of_slice(353);
  fresh = line_of_slice(354);
  held  = line_of_slice(355);
  op(9, CMD_RD_UNIQUE, dirty);
  op(9, CMD_STORE, dirty);
  value = last_value[dirty];
  op(9, CMD_RD_SHARED, clean);

  // The walk starts only once the requests live at START have completed, so a ReadUnique
  // held on a slow snoop keeps the walk from recalling the lines of agent 9 before its
  // own WriteBack and Evict, whatever the set count.
  op(20, CMD_RD_UNIQUE, held);
  snoop_delay_extra[20] = 3000;
  push(21, CMD_RD_UNIQUE, held);
  repeat (40) @(posedge clk);

  apb_wr(12'h010, 32'h0000_0004);
  expect_reg(12'h010, 32'h0000_0004, "DRAIN_MASK");
  apb_wr(12'h014, 32'h0000_0001);
  apb_rd(12'h018, data);
  if (!data[0]) tb_error($sformatf("DRAIN_STATUS %h after START", data));

  agent_op(9, CMD_RD_SHARED, fresh);
  expect_no_data(9, 1, "ReadShared from a drained agent");
  expect_state(9, fresh, ST_I, "ReadShared from a drained agent");
  agent_op(9, CMD_WRITEBACK, dirty);
  if (!last_result(9).data || last_result(9).err) tb_error("WriteBack from a drained agent not served");
  expect_memory(dirty, value, "WriteBack from a drained agent");
  agent_op(9, CMD_EVICT, clean);
  expect_no_data(9, 0, "Evict from a drained agent");
  apb_rd(12'h018, data);
  if (data[1] || data[2])
    tb_error($sformatf("DRAIN_STATUS %h while a request live at START is still running", data));
  snoop_delay_extra[20] = 0;
  wait_idle();
  if (!last_result(21).data || last_result(21).err) tb_error("ReadUnique live at START not served");
  op(4, CMD_RD_SHARED, fresh);
  expect_grant(4, `BZ_GRANT_E, "ReadShared outside the drain after a refused one");
  expect_value(4, mem_line(fresh), "ReadShared outside the drain");
  op(5, CMD_RD_SHARED, dirty);
  expect_grant(5, `BZ_GRANT_E, "ReadShared of a written-back line");
  expect_value(5, value, "ReadShared of a written-back line");
  op(6, CMD_RD_SHARED, clean);
  expect_grant(6, `BZ_GRANT_E, "ReadShared of an evicted line");
endtask

// latency probes
logic [39:0] watch_la;
longint watch_req;
longint watch_ar;
longint watch_snp;

function automatic void watch_clear();
  watch_req = -1;
  watch_ar  = -1;
  watch_snp = -1;
endfunction

always @(posedge clk) begin
  if (rst_n && s_req_valid && s_req_flit[`BZ_REQ_LA] == watch_la && watch_req < 0)
    watch_req = cycle;
  if (rst_n && m_axi_arvalid && m_axi_araddr[`BZ_PA_W-1:`BZ_OFF_W] == watch_la && watch_ar < 0)
    watch_ar = cycle;
  if (rst_n && m_snp_valid && m_snp_flit[`BZ_SNP_LA] == watch_la && watch_snp < 0)
    watch_snp = cycle;
end

`include "bz_tb_tests_io.svh"
`include "bz_tb_tests_io_more.svh"
`include "bz_tb_tests_atomic.svh"
`include "bz_tb_tests_drain.svh"
`include "bz_tb_tests_proto.svh"
`include "bz_tb_tests_regs.svh"
`include "bz_tb_tests_plan.svh"
`include "bz_tb_tests_plan2.svh"
`include "bz_tb_tests_reset.svh"
`include "bz_tb_tests_mutant.svh"
`include "bz_tb_tests_plan3.svh"
`include "bz_tb_tests_wrap.svh"
`include "bz_tb_tests_checks.svh"
`include "bz_tb_tests_drain_race.svh"
`include "bz_tb_tests_sync_err.svh"
`include "bz_tb_tests_ecc_race.svh"
`include "bz_tb_tests_ecc_credit.svh"
`include "bz_tb_tests_io_order.svh"
`include "bz_tb_tests_data_path.svh"
`include "bz_tb_tests_victim.svh"
`include "bz_tb_tests_sync_flow.svh"
`include "bz_tb_tests_sync_more.svh"
`include "bz_tb_tests_sync_sweep.svh"
`include "bz_tb_tests_rsp_err.svh"
`include "bz_tb_tests_ecc_tag.svh"
`include "bz_tb_tests_scrub_toggle.svh"
`include "bz_tb_tests_ecc_order.svh"
`include "bz_tb_tests_wbb_record.svh"
`include "bz_tb_tests_wbb_stale.svh"
`include "bz_tb_tests_wbb_mutant.svh"

// Each group of tests runs from an initial block of its own, so the simulator
// compiles every group as a separate function. One function holding every
// test took the C++ compiler over half an hour.
bit tests_go = 0;
int groups_declined = 0;
int groups_total = 0;

// A row named after a test and its own seed, such as rand_small_5007 with seed 5007, runs that test.
function automatic string test_base(string name);
  int seed_value;
  string suffix;
  if (!$value$plusargs("SEED=%d", seed_value)) return name;
  suffix = $sformatf("_%0d", seed_value);
  if (name.len() > suffix.len() && name.substr(name.len() - suffix.len(), name.len() - 1) == suffix)
    return name.substr(0, name.len() - suffix.len() - 1);
  return name;
endfunction

`define BZ_TEST_GROUP(RUN) \
  initial begin \
    bit found; \
    groups_total++; \
    wait (tests_go); \
    RUN(test_base(test_name), found); \
    if (found) finish_test(); \
    else groups_declined++; \
  end

`BZ_TEST_GROUP(run_test_io)
`BZ_TEST_GROUP(run_test_io_more)
`BZ_TEST_GROUP(run_test_atomic)
`BZ_TEST_GROUP(run_test_drain)
`BZ_TEST_GROUP(run_test_proto)
`BZ_TEST_GROUP(run_test_regs)
`BZ_TEST_GROUP(run_test_plan)
`BZ_TEST_GROUP(run_test_plan2)
`BZ_TEST_GROUP(run_test_reset)
`BZ_TEST_GROUP(run_test_mutant)
`BZ_TEST_GROUP(run_test_plan3)
`BZ_TEST_GROUP(run_test_wrap)
`BZ_TEST_GROUP(run_test_checks)
`BZ_TEST_GROUP(run_test_drain_race)
`BZ_TEST_GROUP(run_test_sync_err)
`BZ_TEST_GROUP(run_test_ecc_race)
`BZ_TEST_GROUP(run_test_ecc_credit)
`BZ_TEST_GROUP(run_test_sync_flow)
`BZ_TEST_GROUP(run_test_sync_more)
`BZ_TEST_GROUP(run_test_sync_sweep)
`BZ_TEST_GROUP(run_test_rsp_err)
`BZ_TEST_GROUP(run_test_ecc_tag)
`BZ_TEST_GROUP(run_test_scrub_toggle)
`BZ_TEST_GROUP(run_test_ecc_order)
`BZ_TEST_GROUP(run_test_wbb_record)
`BZ_TEST_GROUP(run_test_wbb_stale)
`BZ_TEST_GROUP(run_test_wbb_mutant)

task automatic run_test(string name);
  bit found;
  found = 1;
  case (test_base(name))
    "rs_flows": test_rs_flows();
    "ru_flows": test_ru_flows();
    "wb_evict_flows": test_wb_evict_flows();
    "fwd_copy_home": test_fwd_copy_home();
    "dr06_wb_crossing_rs": test_wb_crossing(CMD_RD_SHARED);
    "dr06_wb_crossing_ru": test_wb_crossing(CMD_RD_UNIQUE);
    "dr06_wb_crossing_ro": test_wb_crossing(CMD_RD_ONCE);
    "fwd_clean_evict": test_fwd_clean_evict();
    "group_bcast_ru": test_group_bcast();
    "upgrade_flows": test_upgrade();
    "upgrade_invalidated": test_upgrade_invalidated();
    "dr13_wbb_surrender": test_wbb_surrender();
    "rand_small": test_random(16, 48, 20, 0);
    "rand_large": test_random(1024, 60, 10, 0);
    "dr05_rand_few_sets": test_random(48, 48, 10, 1);
    "dr08_reset_mid_traffic": test_reset_mid_traffic();
    "dr08_reset_first_cycle": test_reset_first_cycle();
    "dr08_io_first_cycle": test_io_first_cycle();
    "err_opcode": test_err_opcode();
    "err_slice": test_err_slice();
    "err_axi_read": test_axi_read_error();
    "dr02_all_trackers_same_line": test_all_trackers_same_line();
    "tgt_latency": test_latency();
    "tgt_throughput": test_throughput(0);
    "tgt_throughput_jitter": test_throughput(1);
    "tgt_throughput_scrub": test_throughput_scrub();
    "tgt_fairness": test_fairness();
    "io_smoke": test_io_smoke();
    "apb_smoke": test_apb_smoke();
    "dr01_victim_in_flight": test_victim_in_flight();
    "dr04_all_ways_busy": test_all_ways_busy();
    "dr04_recall_entries_busy": test_recall_entries_busy();
    "tgt_fairness_recall": test_fairness_recall();
    "read_behind_writeback": test_read_behind_writeback();
    "ctrl_regs": test_ctrl_regs();
    "ecc_inject": test_ecc_inject();
    "drain_copy_error": test_drain_copy_error();
    "rand_small_101": test_random(16, 48, 20, 0);
    "rand_large_102": test_random(1024, 60, 10, 0);
    "dr05_rand_few_sets_103": test_random(48, 48, 10, 1);
    "rand_long": test_random(256, 220, 10, 0);
    "io_order_same_line": run_io_order("io_order_same_line");
    "io_order_same_id": run_io_order("io_order_same_id");
    "io_order_drain": run_io_order("io_order_drain");
    "io_order_recall": run_io_order("io_order_recall");
    "io_order_entries_full": run_io_order("io_order_entries_full");
    "rnd_io_order_full": run_io_order("rnd_io_order_full");
    "io_order_first_cycle": run_io_order("io_order_first_cycle");
    "io_order_latency": run_io_order("io_order_latency");
    "rnd_io_order_mix": run_io_order("rnd_io_order_mix");
    "io_order_entry_turns": run_io_order("io_order_entry_turns");
    "data_writeback_read_shared": test_data_writeback_read(int'(CMD_RD_SHARED), 8400, "WriteBack then ReadShared");
    "data_writeback_read_unique": test_data_writeback_read(int'(CMD_RD_UNIQUE), 8500, "WriteBack then ReadUnique");
    "data_writeback_read_once": test_data_writeback_read(int'(CMD_RD_ONCE), 8600, "WriteBack then ReadOnce");
    "data_writeback_io_read": test_data_writeback_read(-1, 8700, "WriteBack then I/O read");
    "data_copy_home_io_partial": test_data_copy_home_io_partial();
    "data_copy_home_next_reader": test_data_copy_home_next(0, 9300);
    "data_copy_home_io_read": test_data_copy_home_next(1, 9500);
    "data_io_partial_strobes": test_data_io_partial_strobes();
    "data_back_to_back_lines": test_data_back_to_back(0);
    "data_interleaved_beats": test_data_back_to_back(1);
    "data_atomic_writeback_same_line": test_data_atomic_writeback_same_line();
    "data_atomic_writeback_other_lines": test_data_atomic_writeback_other_lines();
    "data_atomic_operand_late": test_data_atomic_operand_late();
    "data_io_read_snoop_copy": test_data_io_read_snoop_copy();
    "data_buffer_full": test_data_buffer_full();
    "data_random_dense": test_data_random_dense();
    "sf_victim_b2b": run_victim_test("sf_victim_b2b");
    "sf_victim_bypass": run_victim_test("sf_victim_bypass");
    "sf_victim_low_bits": run_victim_test("sf_victim_low_bits");
    "sf_victim_all_busy": run_victim_test("sf_victim_all_busy");
    "sf_victim_random": run_victim_test("sf_victim_random");
    "sf_drain_groups": run_victim_test("sf_drain_groups");
    "sf_drain_first_cycle": run_victim_test("sf_drain_first_cycle");
    "sf_drain_random": run_victim_test("sf_drain_random");
    "sf_victim_evict_class": run_victim_test("sf_victim_evict_class");
    default: found = 0;
  endcase
  if (!found) begin
    tests_go = 1;
    wait (groups_declined == groups_total);
    tb_error($sformatf("unknown test %s", name));
  end
endtask
