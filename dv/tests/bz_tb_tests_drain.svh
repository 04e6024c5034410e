// event counters
task automatic count_event(int counter, logic [7:0] code);
  apb_wr(12'h100 + 12'(16 * counter), {24'd0, code});
  apb_wr(12'h104 + 12'(16 * counter), 32'h0);
  apb_wr(12'h108 + 12'(16 * counter), 32'h0);
endtask

task automatic read_count(int counter, output longint count);
  logic [31:0] low;
  logic [31:0] high;
  apb_rd(12'h104 + 12'(16 * counter), low);
  apb_rd(12'h108 + 12'(16 * counter), high);
  count = longint'({high[15:0], low});
endtask

// fill a set with lines held by two agents each, the agents taken from a range of sixteen
task automatic fill_set_pairs(int unsigned set, int agent_base);
  for (int k = 0; k < 16; k++) begin
    push(agent_base + k, CMD_RD_SHARED, line_in_set(set, k));
    push(agent_base + (k + 1) % 16, CMD_RD_SHARED, line_in_set(set, k));
  end
  wait_idle(100000);
endtask

// A miss sees one candidate way in a full set while a younger request for that way's line
// follows it by a few cycles.
task automatic test_can_allocate();
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();
  for (int gap = 0; gap < 8; gap++) begin
    int unsigned set;
    logic [39:0] miss;
    logic [39:0] held;
    set  = 32'h3a0 + gap;
    miss = line_in_set(set, 16);
    held = line_in_set(set, 0);
    mem_latency = 100;
    fill_set_pairs(set, 16 * (gap % 2));

    // fifteen ways held by running reads, the way of line 0 is the only candidate
    mem_latency = 500;
    for (int k = 1; k < 16; k++) push(32 + k, CMD_RD_SHARED, line_in_set(set, k));
    push(48, CMD_WAIT, miss, 40);
    push(48, CMD_RD_SHARED, miss);
    push(49, CMD_WAIT, held, 40 + gap);
    push(49, CMD_RD_SHARED, held);
    wait_idle(100000);
    expect_grant(48, `BZ_GRANT_E, $sformatf("miss with one candidate way, gap %0d", gap));
    expect_value(48, mem_line(miss), $sformatf("miss with one candidate way, gap %0d", gap));
    expect_value(49, mem_line(held), $sformatf("younger request of the candidate line, gap %0d", gap));
    $display("gap %0d: younger request of the candidate line granted %0d, line %0s recalled", gap,
             last_result(49).grant, recalls_of(held) > 0 ? "was" : "was not");
  end
endtask

// The oldest way waiter finds the way gone to a recall-entry wait, and the next waiter must
// still be woken. A miss of another set with a free way never waits behind them.
task automatic test_wait_cause_change();
  int unsigned set = 32'h3c0;
  int unsigned fresh_set = 32'h3d0;
  int waiters[3] = '{56, 57, 58};
  longint start;
  longint way_waits;
  longint recall_waits;
  result_t r;
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();
  fill_set_pairs(set, 16);
  for (int s = 0; s < 8; s++) fill_set_pairs(set + 1 + s, 32);
  count_event(6, 8'h19);
  count_event(7, 8'h1a);

  // sixteen ways busy on slow reads, eight recall entries busy on slow snoops
  mem_latency = 600;
  for (int a = 32; a < 48; a++) snoop_delay_extra[a] = 1500;
  start = cycle;
  for (int k = 0; k < 16; k++) push(k, CMD_RD_UNIQUE, line_in_set(set, k));
  for (int s = 0; s < 8; s++) begin
    push(48 + s, CMD_WAIT, '0, 20);
    push(48 + s, CMD_RD_SHARED, line_in_set(set + 1 + s, 16));
  end
  foreach (waiters[i]) begin
    push(waiters[i], CMD_WAIT, '0, 60 + 4 * i);
    push(waiters[i], CMD_RD_SHARED, line_in_set(set, 16 + i));
  end
  push(59, CMD_WAIT, '0, 80);
  push(59, CMD_RD_SHARED, line_in_set(fresh_set, 0));
  wait_idle(100000);
  for (int a = 32; a < 48; a++) snoop_delay_extra[a] = 0;

  foreach (waiters[i]) begin
    expect_grant(waiters[i], `BZ_GRANT_E, $sformatf("way waiter %0d", i));
    expect_value(waiters[i], mem_line(line_in_set(set, 16 + i)), $sformatf("way waiter %0d", i));
    if (i > 0 && last_result(waiters[i]).done < last_result(waiters[i-1]).done)
      tb_error($sformatf("way waiter %0d served before the older waiter %0d", i, i - 1));
  end
  r = last_result(59);
  expect_grant(59, `BZ_GRANT_E, "miss of a set with free ways");
  $display("miss of a set with free ways took %0d cycles, way waiters done at %0d, %0d, %0d (start %0d)",
           r.done - r.sent, last_result(56).done, last_result(57).done, last_result(58).done, start);
  if (r.done - r.sent > 1000)
    tb_error($sformatf("miss of a set with free ways took %0d cycles, held behind the waiters of another set",
                       r.done - r.sent));
  read_count(6, way_waits);
  read_count(7, recall_waits);
  $display("way waits %0d, recall waits %0d", way_waits, recall_waits);
  if (way_waits < 3 || recall_waits < 3)
    tb_error($sformatf("scenario not reached: %0d way waits, %0d recall waits, expected 3 of each",
                       way_waits, recall_waits));
endtask

// filter back door: rows are read from the storage of the filter RAM wrappers, never written
function automatic logic [`BZ_ROW_W-1:0] filter_row(int unsigned set);
`ifdef BZ_GATE_NETLIST
  // the synthesized netlist keeps no RAM wrapper to read from
  tb_error("no filter back door in the gate-level build");
  return '0;
`elsif BZ_SIZE_LAYOUT
  return u_dut.u_sf_pipe.u_bank.g_one.u_ram.peek_row(set);
`else
  int unsigned a = set >> `BZ_BANK_BITS;
  case (set % 16)
    0: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[0].u_ram.peek_row(a);
    1: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[1].u_ram.peek_row(a);
    2: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[2].u_ram.peek_row(a);
    3: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[3].u_ram.peek_row(a);
    4: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[4].u_ram.peek_row(a);
    5: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[5].u_ram.peek_row(a);
    6: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[6].u_ram.peek_row(a);
    7: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[7].u_ram.peek_row(a);
    8: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[8].u_ram.peek_row(a);
    9: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[9].u_ram.peek_row(a);
    10: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[10].u_ram.peek_row(a);
    11: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[11].u_ram.peek_row(a);
    12: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[12].u_ram.peek_row(a);
    13: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[13].u_ram.peek_row(a);
    14: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[14].u_ram.peek_row(a);
    default: return u_dut.u_sf_pipe.u_bank.g_multi.g_bank[15].u_ram.peek_row(a);
  endcase
`endif
endfunction

// holders named by a {state, sharers} entry
function automatic logic [N-1:0] entry_holders(logic [`BZ_ST_W+`BZ_SHARERS_W-1:0] entry);
  logic [N-1:0] set;
  logic [`BZ_SHARERS_W-1:0] sharers;
  set = '0;
  sharers = entry[`BZ_SHARERS_W-1:0];
  case (entry[`BZ_SHARERS_W+:`BZ_ST_W])
    `BZ_ST_UNIQUE: set[sharers[`BZ_SHARERS_PTR0]] = 1'b1;
    `BZ_ST_PTR: begin
      set[sharers[`BZ_SHARERS_PTR0]] = 1'b1;
      if (sharers[`BZ_SHARERS_PTR1_V]) set[sharers[`BZ_SHARERS_PTR1]] = 1'b1;
    end
    `BZ_ST_COARSE: for (int g = 0; g < `BZ_GROUPS; g++) if (sharers[g]) set[4*g+:4] = 4'hf;
    default: ;
  endcase
  return set;
endfunction

function automatic logic [N-1:0] cluster_agents(logic [15:0] mask);
  logic [N-1:0] set;
  set = '0;
  for (int g = 0; g < 16; g++) if (mask[g]) set[4*g+:4] = 4'hf;
  return set;
endfunction

// Every valid filter entry must name no masked agent and hold the holders the model predicts.
// Run only with the slice idle.
function automatic void check_filter_rows(logic [15:0] mask, string what);
  int entries;
  int named;
  int differ;
  logic [N-1:0] masked;
  masked  = cluster_agents(mask);
  entries = 0;
  named   = 0;
  differ  = 0;
  for (int unsigned set = 0; set < (1 << `BZ_SET_BITS); set++) begin
    logic [`BZ_ROW_W-1:0] row;
    row = filter_row(set);
    for (int way = 0; way < `BZ_SF_WAYS; way++) begin
      logic [`BZ_ENT_DATA_W-1:0] d;
      logic [39:0] la;
      logic [N-1:0] rtl;
      logic [N-1:0] model;
      d = row[`BZ_ENT_W*way+:`BZ_ENT_DATA_W];
      if (d[`BZ_SHARERS_W+:`BZ_ST_W] == `BZ_ST_INV) continue;
      entries++;
      la = line_from_upper({d[`BZ_ENT_DATA_W-1:`BZ_SHARERS_W+`BZ_ST_W], set[`BZ_SET_BITS-1:0]}, slice_id);
      rtl = entry_holders(d[`BZ_SHARERS_W+`BZ_ST_W-1:0]);
      model = u_refmodel.predicted_holders(la);
      if ((rtl & masked) != '0) begin
        named++;
        if (named <= 8)
          tb_error($sformatf("%s: filter set %h way %0d (line %h) names masked agents %h", what, set, way, la,
                             rtl & masked));
      end
      if (!model_off && (rtl != model || int'(d[`BZ_SHARERS_W+:`BZ_ST_W]) != u_refmodel.predicted_state(la))) begin
        differ++;
        if (differ <= 8)
          tb_error($sformatf("%s: filter set %h way %0d line %h state %0d holders %h, model state %0d holders %h",
                             what, set, way, la, d[`BZ_SHARERS_W+:`BZ_ST_W], rtl, u_refmodel.predicted_state(la),
                             model));
      end
    end
  end
  if (!model_off && entries != u_refmodel.predicted_lines())
    tb_error($sformatf("%s: filter holds %0d entries, model %0d", what, entries, u_refmodel.predicted_lines()));
  if (!model_off && u_refmodel.predicted_named_lines(masked) != 0)
    tb_error($sformatf("%s: model still names masked agents in %0d lines", what,
                       u_refmodel.predicted_named_lines(masked)));
  $display("%s: %0d filter entries read by the back door, %0d name masked agents, %0d differ from the model",
           what, entries, named, differ);
endfunction

// drain control
longint drain_started;
longint drain_limit = 100000;
longint walk_first_seen;
longint walk_last_seen;

task automatic drain_start(logic [15:0] mask);
  apb_wr(12'h010, {16'd0, mask});
  apb_wr(12'h014, 32'h0000_0001);
  drain_started = cycle;
endtask

function automatic int masked_lines_held(logic [15:0] mask);
  int count;
  logic [N-1:0] masked;
  masked = cluster_agents(mask);
  count  = 0;
  foreach (bz_tb_sb_pkg::sb_line_state[la]) begin
    for (int a = 0; a < N; a++)
    if (masked[a] && bz_tb_sb_pkg::sb_line_state[la][2*a+:2] != 2'd0) count++;
  end
  return count;
endfunction

// DONE within the limit, and then no masked agent holds a line
task automatic drain_wait_done(logic [15:0] mask, string what, output longint took);
  logic [31:0] status;
  status = '0;
  took   = -1;
  walk_first_seen = -1;
  walk_last_seen = -1;
  while (cycle - drain_started < drain_limit) begin
    apb_rd(12'h018, status);
    if (status[1] && walk_first_seen < 0) walk_first_seen = cycle;
    if (status[1]) walk_last_seen = cycle;
    if (status[2]) break;
    repeat (8) @(posedge clk);
  end
  if (!status[2]) begin
    tb_error($sformatf("%s: DONE not set %0d cycles after START (status %h)", what, drain_limit, status));
    return;
  end
  took = cycle - drain_started;
  $display("%s: DONE %0d cycles after START", what, took);
  if (!status[0]) tb_error($sformatf("%s: DONE without ACTIVE (status %h)", what, status));
  if (masked_lines_held(mask) != 0)
    tb_error($sformatf("%s: masked agents hold %0d lines at DONE", what, masked_lines_held(mask)));
  apb_rd(12'h040, status);
  if (!status[6]) tb_error($sformatf("%s: INT_STATUS %h without DRAIN_DONE", what, status));
endtask

task automatic drain_stop(string what);
  logic [31:0] status;
  apb_wr(12'h014, 32'h0000_0002);
  apb_rd(12'h018, status);
  if (status[2:0] != 3'b000) tb_error($sformatf("%s: DRAIN_STATUS %h after STOP", what, status));
  apb_wr(12'h040, 32'h0000_0040);
endtask

task automatic drain_all(logic [15:0] mask, string what);
  longint took;
  drain_start(mask);
  drain_wait_done(mask, what, took);
  wait_idle(200000);
  check_filter_rows(mask, what);
  drain_stop(what);
endtask

function automatic void expect_recalls(logic [39:0] la, int count, string what);
  if (recalls_of(la) != count)
    tb_error($sformatf("%s: %0d SnpRecall for line %h, expected %0d", what, recalls_of(la), la, count));
endfunction

// every entry form of one cluster
task automatic test_drain_one_cluster();
  logic [39:0] line[8];
  logic [511:0] value;
  errors_expected = 1;
  mesh_fixed = 1;
  wait_home_ready();
  foreach (line[i]) line[i] = line_of_slice(400 + i);
  op(8, CMD_RD_SHARED, line[0]);
  op(20, CMD_RD_SHARED, line[0]);
  op(9, CMD_RD_SHARED, line[1]);
  op(10, CMD_RD_SHARED, line[1]);
  op(8, CMD_RD_SHARED, line[2]);
  op(20, CMD_RD_SHARED, line[2]);
  op(40, CMD_RD_SHARED, line[2]);
  op(8, CMD_RD_SHARED, line[3]);
  op(9, CMD_RD_SHARED, line[3]);
  op(11, CMD_RD_SHARED, line[3]);
  op(10, CMD_RD_UNIQUE, line[4]);
  op(11, CMD_RD_UNIQUE, line[5]);
  op(11, CMD_STORE, line[5]);
  value = last_value[line[5]];
  op(30, CMD_RD_SHARED, line[6]);
  op(11, CMD_RD_SHARED, line[7]);
  op(11, CMD_EVICT, line[7]);
  recall_snoops.delete();

  drain_all(16'h0004, "drain of one cluster");
  expect_recalls(line[0], 1, "pointer form with one masked agent");
  expect_recalls(line[1], 2, "pointer form of masked agents");
  expect_recalls(line[2], 4, "coarse form with a masked group");
  expect_recalls(line[3], 4, "coarse form of one masked group");
  expect_recalls(line[4], 1, "unique clean");
  expect_recalls(line[5], 1, "unique modified");
  expect_recalls(line[6], 0, "line of unmasked agents");
  expect_recalls(line[7], 0, "line evicted before the drain");
  expect_memory(line[5], value, "modified line drained");

  // the unmasked holders stay named
  op(21, CMD_RD_UNIQUE, line[0]);
  expect_grant(21, `BZ_GRANT_E, "ReadUnique of a drained pointer line");
  expect_state(20, line[0], ST_I, "ReadUnique of a drained pointer line");
  op(22, CMD_RD_UNIQUE, line[2]);
  expect_grant(22, `BZ_GRANT_E, "ReadUnique of a drained coarse line");
  expect_states('{20, 40}, line[2], ST_I, "ReadUnique of a drained coarse line");
  op(9, CMD_RD_SHARED, line[5]);
  expect_grant(9, `BZ_GRANT_E, "copy request after STOP");
  expect_value(9, value, "copy request after STOP");
endtask

// several clusters, lines from random traffic
task automatic test_drain_several();
  logic [15:0] mask = 16'h8422;
  errors_expected = 1;
  random_traffic(96, 30, 0, 0, 26000);
  wait_home_ready();
  wait_idle(300000);
  clear_agents();
  for (int a = 0; a < N; a++) mode[a] = MODE_DIRECTED;
  $display("masked agents hold %0d lines before the drain", masked_lines_held(mask));
  if (masked_lines_held(mask) == 0) tb_error("no masked line to drain");
  drain_all(mask, "drain of four clusters");
  random_traffic(96, 10, 0, 0, 26000);
  wait_idle(300000);
endtask

// a victim recall of a masked line still running at the end of the walk
task automatic test_drain_under_recall();
  int unsigned set = 32'h011;
  logic [39:0] victim;
  logic [511:0] value;
  longint took;
  errors_expected = 1;
  mesh_fixed = 1;
  wait_home_ready();
  victim = line_in_set(set, 0);
  op(8, CMD_RD_UNIQUE, victim);
  op(8, CMD_STORE, victim);
  value = last_value[victim];
  for (int k = 1; k < 16; k++) begin
    push(32 + k, CMD_RD_SHARED, line_in_set(set, k));
    push(48 + k, CMD_RD_SHARED, line_in_set(set, k));
  end
  wait_idle();
  recall_snoops.delete();
  snoop_delay_extra[8] = 3000;
  push(40, CMD_RD_SHARED, line_in_set(set, 16));
  repeat (100) @(posedge clk);
  if (recalls_of(victim) != 1) tb_error("the masked line is not under recall at START");
  drain_start(16'h0004);
  drain_wait_done(16'h0004, "drain with a recall running", took);
  if (took >= 0 && took < 2500) tb_error($sformatf("DONE %0d cycles after START, before the recall could end", took));
  snoop_delay_extra[8] = 0;
  wait_idle();
  expect_recalls(victim, 1, "line under recall");
  expect_memory(victim, value, "line under recall");
  check_filter_rows(16'h0004, "drain with a recall running");
  drain_stop("drain with a recall running");
endtask

// The drain recall meets a masked agent's write-back held in the mesh, or the write-back is
// live at START and completes before the walk.
task automatic test_drain_wb_crossing();
  int delays[2] = '{600, 0};
  errors_expected = 1;
  mesh_fixed = 1;
  wait_home_ready();
  foreach (delays[i]) begin
    logic [39:0] la;
    logic [511:0] value;
    longint took;
    la = line_in_set(32'h002 + i, 1);
    op(9, CMD_RD_UNIQUE, la);
    op(9, CMD_STORE, la);
    value = last_value[la];
    recall_snoops.delete();
    req_delay_extra[9] = delays[i];
    push(9, CMD_WRITEBACK, la);
    repeat (delays[i] > 0 ? 5 : 40) @(posedge clk);
    drain_start(16'h0004);
    drain_wait_done(16'h0004, "drain crossing a write-back", took);
    wait_idle();
    req_delay_extra[9] = 0;
    $display("write-back delayed %0d: %0s its data, %0d SnpRecall", delays[i],
             last_result(9).data ? "sent" : "surrendered", recalls_of(la));
    if (last_result(9).data == (recalls_of(la) != 0))
      tb_error("write-back and drain recall both or neither took the data");
    if (delays[i] == 0 && !last_result(9).data)
      tb_error("write-back live at START did not complete before the walk");
    expect_memory(la, value, "drain crossing a write-back");
    check_filter_rows(16'h0004, "drain crossing a write-back");
    drain_stop("drain crossing a write-back");
    op(1, CMD_RD_SHARED, la);
    expect_value(1, value, "read after the crossing");
  end
endtask

// copy requests of masked agents accepted before START wait in a chain
task automatic test_drain_chain();
  logic [39:0] la;
  logic [39:0] other;
  longint took;
  errors_expected = 1;
  mesh_fixed = 1;
  mem_fixed = 1;
  wait_home_ready();
  la = line_of_slice(420);
  other = line_of_slice(421);
  op(11, CMD_RD_SHARED, other);
  mem_latency = 1500;
  push(40, CMD_RD_UNIQUE, la);
  push(8, CMD_WAIT, la, 3);
  push(8, CMD_RD_SHARED, la);
  push(9, CMD_WAIT, la, 4);
  push(9, CMD_RD_UNIQUE, la);
  push(10, CMD_WAIT, la, 5);
  push(10, CMD_RD_ONCE, la);
  push(11, CMD_WAIT, la, 6);
  push(11, CMD_EVICT, other);
  push(41, CMD_WAIT, la, 7);
  push(41, CMD_RD_SHARED, la);
  repeat (60) @(posedge clk);
  drain_start(16'h0004);
  drain_wait_done(16'h0004, "drain with masked requests in a chain", took);
  mem_latency = 100;
  wait_idle();
  for (int a = 8; a < 10; a++)
    $display("agent %0d: %0s", a, last_result(a).err ? "refused" : "served");
  expect_grant(10, `BZ_GRANT_COPY, "ReadOnce of a masked agent");
  expect_no_data(11, 0, "Evict of a masked agent");
  check_filter_rows(16'h0004, "drain with masked requests in a chain");
  drain_stop("drain with masked requests in a chain");
endtask

// STOP before DONE is ignored, a second drain after STOP
task automatic test_drain_stop_restart();
  logic [31:0] status;
  longint took;
  errors_expected = 1;
  mesh_fixed = 1;
  wait_home_ready();
  for (int a = 12; a < 20; a++) op(a, CMD_RD_SHARED, line_of_slice(440 + a));
  drain_start(16'h0008);
  apb_wr(12'h014, 32'h0000_0002);
  apb_rd(12'h018, status);
  if (!status[0]) tb_error($sformatf("STOP before DONE ended the drain (status %h)", status));
  drain_wait_done(16'h0008, "first drain", took);
  wait_idle();
  check_filter_rows(16'h0008, "first drain");
  drain_stop("first drain");

  for (int a = 12; a < 16; a++) begin
    op(a, CMD_RD_SHARED, line_of_slice(440 + a));
    expect_grant(a, `BZ_GRANT_E, "copy request between two drains");
  end
  drain_all(16'h0018, "second drain");
  for (int a = 12; a < 20; a++)
    expect_recalls(line_of_slice(440 + a), a < 16 ? 2 : 1, "lines of the second drain");
endtask

// START ignored before the end of initialization, with a zero mask and while active
task automatic test_drain_start_ignored();
  logic [31:0] status;
  longint took;
  errors_expected = 1;
  mesh_fixed = 1;
  wait_home_ready();
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  repeat (4) @(posedge clk);
  apb_wr(12'h010, 32'h0000_0001);
  apb_wr(12'h014, 32'h0000_0001);
  wait_home_ready();
  expect_reg(12'h018, 32'h0, "START during initialization");
  expect_reg(12'h010, 32'h0000_0001, "DRAIN_MASK written during initialization");
  op(0, CMD_RD_SHARED, line_of_slice(460));
  expect_grant(0, `BZ_GRANT_E, "copy request after an ignored START");

  apb_wr(12'h010, 32'h0);
  apb_wr(12'h014, 32'h0000_0001);
  expect_reg(12'h018, 32'h0, "START with a zero mask");

  op(5, CMD_RD_SHARED, line_of_slice(461));
  drain_start(16'h0002);
  apb_wr(12'h010, 32'h0000_0004);
  expect_reg(12'h010, 32'h0000_0002, "DRAIN_MASK written while active");
  apb_wr(12'h014, 32'h0000_0001);
  apb_rd(12'h018, status);
  if (!status[0]) tb_error($sformatf("second START ended the drain (status %h)", status));
  op(8, CMD_RD_SHARED, line_of_slice(462));
  expect_grant(8, `BZ_GRANT_E, "copy request of a cluster named by an ignored mask write");
  op(4, CMD_RD_SHARED, line_of_slice(463));
  expect_no_data(4, 1, "copy request of a masked agent");
  drain_wait_done(16'h0002, "drain after ignored writes", took);
  wait_idle();
  check_filter_rows(16'h0002, "drain after ignored writes");
  drain_stop("drain after ignored writes");
endtask

// reset in the middle of a drain
task automatic test_drain_reset();
  longint took;
  errors_expected = 1;
  check_reset_outputs = 1;
  mesh_fixed = 1;
  wait_home_ready();
  for (int a = 24; a < 28; a++) op(a, CMD_RD_UNIQUE, line_in_set(32'h800 + a, 0));
  drain_start(16'h0040);
  repeat (300) @(posedge clk);
  reset_domain(3);
  wait_home_ready();
  expect_reg(12'h018, 32'h0, "DRAIN_STATUS after a reset in a drain");
  expect_reg(12'h010, 32'h0, "DRAIN_MASK after a reset in a drain");
  op(24, CMD_RD_SHARED, line_in_set(32'h800 + 24, 0));
  expect_grant(24, `BZ_GRANT_E, "copy request after a reset in a drain");
  for (int a = 25; a < 28; a++) op(a, CMD_RD_UNIQUE, line_in_set(32'h800 + a, 1));
  drain_all(16'h0040, "drain after a reset");
endtask

// the masked clusters keep issuing during the walk
task automatic test_drain_masked_traffic();
  logic [15:0] mask = 16'h0003;
  longint took;
  errors_expected = 1;
  random_traffic(64, 120, 10, 0, 27000);
  wait_home_ready();
  repeat (1500) @(posedge clk);
  drain_start(mask);
  drain_wait_done(mask, "drain under traffic", took);
  wait_idle(300000);
  if (masked_lines_held(mask) != 0) tb_error("masked agents gained lines after DONE");
  check_filter_rows(mask, "drain under traffic");
  drain_stop("drain under traffic");
endtask

// idle agents give their shared credits back, so a drain under load still enters requests
task automatic test_idle_credit_return();
  longint grants;
  longint drains;
  longint took;
  errors_expected = 1;
  max_outstanding = 8;
  wait_home_ready();
  for (int a = 16; a < 40; a++)
    for (int i = 0; i < 8; i++) push(a, CMD_RD_SHARED, line_of_slice(30000 + 64 * i + a));
  wait_idle(100000);
  for (int a = 0; a < 4; a++) op(a, CMD_RD_SHARED, line_of_slice(30600 + a));

  count_event(6, 8'h1b);
  count_event(7, 8'h20);
  random_traffic(128, 80, 0, 0, 31000);
  for (int a = 0; a < 16; a++) ops_left[a] = 0;
  for (int a = 36; a < N; a++) ops_left[a] = 0;
  repeat (200) @(posedge clk);
  drain_start(16'h0001);
  drain_wait_done(16'h0001, "drain with the pool in use", took);
  wait_idle(300000);
  read_count(6, grants);
  read_count(7, drains);
  $display("shared credits granted %0d, drain requests entered %0d", grants, drains);
  if (grants == 0) tb_error("no shared credit granted after the idle agents returned theirs");
  if (drains < 4) tb_error($sformatf("%0d drain requests entered, expected at least 4", drains));
  check_filter_rows(16'h0001, "drain with the pool in use");
  drain_stop("drain with the pool in use");
endtask

// A tracker that finishes at its decision (Evict, WriteBack of a line no longer owned, error)
// with the next request of its line, or of its set, a few cycles behind.
task automatic test_b2b_finish_at_decision();
  errors_expected = 1;
  mesh_fixed = 1;
  wait_home_ready();
  for (int gap = 0; gap < 8; gap++) begin
    logic [39:0] la;
    logic [39:0] near;
    la   = line_in_set(32'h420 + gap, 0);
    near = line_in_set(32'h420 + gap, 1);
    op(0, CMD_RD_SHARED, la);
    op(1, CMD_RD_SHARED, la);
    op(2, CMD_RD_SHARED, near);

    // Evict, then a ReadUnique of the line and a ReadShared of the set
    push(0, CMD_EVICT, la);
    push(3, CMD_WAIT, la, gap);
    push(3, CMD_RD_UNIQUE, la);
    push(4, CMD_WAIT, la, gap + 1);
    push(4, CMD_RD_SHARED, near);
    wait_idle();
    expect_grant(3, `BZ_GRANT_E, $sformatf("ReadUnique behind an Evict, gap %0d", gap));
    expect_states('{0, 1}, la, ST_I, $sformatf("ReadUnique behind an Evict, gap %0d", gap));
    expect_grant(4, `BZ_GRANT_S, $sformatf("ReadShared behind an Evict of the set, gap %0d", gap));

    // an error and a WriteBack that finds its line gone, each followed by a read
    op(3, CMD_STORE, la);
    push(5, CMD_RD_UNIQUE, la);
    push(3, CMD_WAIT, la, 2);
    push(3, CMD_WRITEBACK, la);
    push(6, CMD_RAW, la, 4'd13);
    push(7, CMD_WAIT, la, gap);
    push(7, CMD_RD_SHARED, la);
    wait_idle();
    expect_no_data(6, 1, $sformatf("unknown opcode ahead of a read, gap %0d", gap));
    expect_value(7, last_value[la], $sformatf("read behind a WriteBack and an error, gap %0d", gap));
  end
endtask

// The requester's CompAck and the owner's SnpResp of a forward arrive at spacings around zero,
// with a third request of the line waiting behind.
task automatic test_b2b_ack_with_snoop_response();
  mesh_fixed = 1;
  wait_home_ready();
  for (int delay = 0; delay < 24; delay++) begin
    for (int kind = 0; kind < 3; kind++) begin
      logic [39:0] la;
      int owner;
      int requester;
      int next;
      logic [511:0] value;
      la        = line_of_slice(520 + 3 * delay + kind);
      owner     = (3 * delay + kind) % 20;
      requester = 20 + (3 * delay + kind) % 20;
      next      = 40 + (3 * delay + kind) % 20;
      op(owner, CMD_RD_UNIQUE, la);
      if (kind != 0) op(owner, CMD_STORE, la);
      value = kind != 0 ? last_value[la] : mem_line(la);
      rsp_delay_extra[owner] = delay;
      push(requester, kind == 2 ? CMD_RD_UNIQUE : CMD_RD_SHARED, la);
      push(next, CMD_WAIT, la, 2);
      push(next, CMD_RD_SHARED, la);
      wait_idle();
      rsp_delay_extra[owner] = 0;
      expect_value(requester, value, $sformatf("forward with SnpResp delayed %0d, kind %0d", delay, kind));
      expect_value(next, value, $sformatf("read behind a forward, SnpResp delayed %0d, kind %0d", delay, kind));
      if (kind == 1) expect_memory(la, value, $sformatf("copy to home, SnpResp delayed %0d", delay));
    end
  end
endtask

// Chains of requests that finish at their decision, dispatched one after the other
task automatic test_b2b_chain_dispatch();
  errors_expected = 1;
  mesh_fixed = 1;
  wait_home_ready();
  for (int round = 0; round < 6; round++) begin
    logic [39:0] la;
    la = line_of_slice(600 + round);
    for (int a = 0; a < 4; a++) op(8 * round + a, CMD_RD_SHARED, la);
    for (int a = 0; a < 4; a++) begin
      push(8 * round + a, CMD_WAIT, la, round % 3);
      push(8 * round + a, CMD_EVICT, la);
    end
    push(8 * round + 4, CMD_WAIT, la, round);
    push(8 * round + 4, CMD_RD_UNIQUE, la);
    push(8 * round + 5, CMD_WAIT, la, round + 1);
    push(8 * round + 5, CMD_RD_SHARED, la);
    push(8 * round + 6, CMD_WAIT, la, round + 1);
    push(8 * round + 6, CMD_RD_ONCE, la);
    push(8 * round + 7, CMD_WAIT, la, round + 2);
    push(8 * round + 7, CMD_RAW, la, 4'd7);
    wait_idle();
    for (int a = 0; a < 4; a++) expect_no_data(8 * round + a, 0, $sformatf("Evict in a chain, round %0d", round));
    expect_value(8 * round + 4, mem_line(la), $sformatf("ReadUnique behind Evicts, round %0d", round));
    expect_value(8 * round + 5, mem_line(la), $sformatf("ReadShared behind Evicts, round %0d", round));
    expect_no_data(8 * round + 7, 1, $sformatf("unknown opcode in a chain, round %0d", round));
  end
endtask

// Every tracker busy with slow reads and requests waiting for dispatch, so a freed tracker is
// taken in the next cycle.
task automatic test_b2b_tracker_reuse();
  longint full;
  longint allocated;
  errors_expected = 1;
  mesh_fixed = 1;
  mem_fixed = 1;
  max_outstanding = 3;
  wait_home_ready();
  for (int a = 0; a < N; a++) op(a, CMD_RD_SHARED, line_of_slice(40000 + a));
  count_event(6, 8'h0e);
  count_event(7, 8'h0d);
  mem_latency = 300;
  for (int a = 0; a < N; a++) begin
    push(a, CMD_RD_SHARED, line_of_slice(40100 + a));
    push(a, CMD_EVICT, line_of_slice(40000 + a));
    push(a, CMD_RD_UNIQUE, line_of_slice(40200 + a));
    push(a, CMD_RAW, line_of_slice(40300 + a), 4'd12);
    push(a, CMD_RD_ONCE, line_of_slice(40100 + (a + 1) % N));
  end
  wait_idle(200000);
  read_count(6, full);
  read_count(7, allocated);
  $display("cycles with every tracker busy %0d, trackers allocated %0d", full, allocated);
  if (full == 0) tb_error("scenario not reached: the trackers were never all busy");
  for (int a = 0; a < N; a++) begin
    bit found;
    found = 0;
    foreach (result_q[a][i]) begin
      if (result_q[a][i].op != CMD_RD_ONCE) continue;
      found = 1;
      if (!result_q[a][i].data || result_q[a][i].grant != `BZ_GRANT_COPY ||
          result_q[a][i].value != mem_line(line_of_slice(40100 + (a + 1) % N)))
        tb_error($sformatf("agent %0d ReadOnce got data %0d grant %0d value %h", a, result_q[a][i].data,
                           result_q[a][i].grant, result_q[a][i].value[63:0]));
    end
    if (!found) tb_error($sformatf("agent %0d ReadOnce did not complete", a));
  end
endtask

// background-read bound of the snoop filter, scrub or walk alone
localparam longint BACKGROUND_WAIT = 20;

function automatic int lines_in_window(logic [N-1:0] agents, longint first, longint last);
  int count;
  count = 0;
  for (int a = 0; a < N; a++) begin
    if (!agents[a]) continue;
    foreach (result_q[a][i])
    if (result_q[a][i].data && result_q[a][i].done >= first && result_q[a][i].done < last) count++;
  end
  return count;
endfunction

task automatic stream_start();
  mesh_fixed = 1;
  mem_fixed = 1;
  mem_latency = 100;
  max_outstanding = 5;
  stream_base = 64'h10000;
  for (int a = 0; a < N; a++) begin
    mode[a]     = MODE_STREAM;
    ops_left[a] = 1000000;
  end
endtask

task automatic stream_stop();
  for (int a = 0; a < N; a++) if (ops_left[a] > 0) ops_left[a] = 1;
  wait_idle(200000);
endtask

// a drain of one cluster while all agents run the throughput stream
task automatic test_drain_stream();
  logic [15:0] mask = 16'h0001;
  logic [N-1:0] unmasked;
  longint first;
  longint took;
  longint found;
  longint walk;
  longint bound;
  int lines;
  real rate;
  errors_expected = 1;
  unmasked = ~cluster_agents(mask);
  wait_home_ready();
  count_event(7, 8'h20);
  stream_start();
  first = cycle;
  repeat (3000) @(posedge clk);
  for (int a = 0; a < N; a++) if (!unmasked[a]) ops_left[a] = 0;
  repeat (100) @(posedge clk);
  drain_limit = 200000;
  drain_start(mask);
  drain_wait_done(mask, "drain under the throughput stream", took);
  while (cycle < first + 20000) @(posedge clk);
  lines = lines_in_window(unmasked, first, first + 20000);
  rate = real'(lines) / 20000.0;
  read_count(7, found);

  // The walk is timed by polling WALK every 11 cycles, which can lengthen it by one poll.
  // Found entries seldom wait for one of the four drain request slots here, because the
  // masked lines sit in four sets out of every 64, and such waits are not excluded.
  walk  = walk_first_seen < 0 ? -1 : walk_last_seen - walk_first_seen;
  bound = BACKGROUND_WAIT * ((longint'(1) << `BZ_SET_BITS) + 3 * found) + 8;
  $display("drain under load: DONE after %0d cycles, walk %0d cycles for %0d entries found (bound %0d); unmasked agents %0.3f lines per cycle (limit %0.3f)",
           took, walk, found, bound, rate, 0.45 * 60.0 / 64.0);
  if (walk < 0) tb_error("WALK never read 1");
  else if (walk > bound + 11) tb_error($sformatf("walk took %0d cycles, bound %0d", walk, bound));
  if (rate < 0.45 * 60.0 / 64.0) tb_error($sformatf("unmasked agents %0.3f lines per cycle during the drain", rate));
  stream_stop();
  check_filter_rows(mask, "drain under the throughput stream");
  drain_stop("drain under the throughput stream");
endtask

// the scrub under the same load, meeting an injected single-bit error
task automatic test_scrub_stream();
  logic [31:0] status;
  logic [31:0] count;
  logic [31:0] last;
  longint first;
  longint pass_start;
  longint pass_cycles;
  longint limit;
  longint bound;
  int lines;
  real rate;
  wait_home_ready();
  stream_start();
  first = cycle;
  repeat (200) @(posedge clk);
  apb_wr(12'h028, 32'h8000_0004);
  apb_wr(12'h050, 32'h0000_0001);

  // a whole pass, from the first set back to the first set
  pass_start = -1;
  pass_cycles = -1;
  limit = 3 * (longint'(1) << `BZ_SET_BITS) * (BACKGROUND_WAIT + 1);
  while (cycle < first + limit) begin
    repeat (8) @(posedge clk);
    apb_rd(12'h054, status);
    if (pass_start < 0 && status[31:16] == 16'd1) pass_start = cycle;
    if (pass_start >= 0 && status[31:16] == 16'd2) begin
      pass_cycles = cycle - pass_start;
      break;
    end
  end
  while (cycle < first + 20000) @(posedge clk);
  lines = lines_in_window('1, first, first + 20000);
  rate = real'(lines) / 20000.0;
  apb_rd(12'h020, count);
  apb_rd(12'h024, last);
  // INTERVAL 0: a read is due one cycle after the previous one started, the row with the
  // error takes three more reads, and polling adds up to one poll of 11 cycles
  bound = (BACKGROUND_WAIT + 1) * ((longint'(1) << `BZ_SET_BITS) + 3) + 11;
  $display("scrub under load: pass of %0d cycles (bound %0d), %0d corrected, last %h; %0.3f lines per cycle (limit 0.45)",
           pass_cycles, bound, count[15:0], last, rate);
  if (pass_cycles < 0) tb_error("scrub completed no pass under load");
  else if (pass_cycles > bound) tb_error($sformatf("scrub pass took %0d cycles, bound %0d", pass_cycles, bound));
  if (count[15:0] != 16'd1 || count[31:16] != 16'd0)
    tb_error($sformatf("ECC_COUNT %h after one injected single-bit error", count));
  if (!last[31] || last[24]) tb_error($sformatf("ECC_LAST %h after one injected single-bit error", last));
  if (rate < 0.45) tb_error($sformatf("throughput %0.3f with the scrub running", rate));
  apb_wr(12'h050, 32'h0);
  stream_stop();
  check_filter_rows(16'h0, "scrub under load");
endtask

// Each drain test runs in its own process, so that the test bodies are not all inlined into
// the process of the main dispatch, whose C++ function would grow past what the compiler
// handles.
string drain_test_name;
event  drain_test_go;
bit    drain_test_busy;

initial begin
  @(drain_test_go);
  if (drain_test_name == "dr16_wait_cause_change") begin
    test_wait_cause_change();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "dr18_can_allocate") begin
    test_can_allocate();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "drain_one_cluster") begin
    test_drain_one_cluster();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "drain_several") begin
    test_drain_several();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "drain_under_recall") begin
    test_drain_under_recall();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "drain_wb_crossing") begin
    test_drain_wb_crossing();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "drain_chain") begin
    test_drain_chain();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "drain_stop_restart") begin
    test_drain_stop_restart();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "drain_start_ignored") begin
    test_drain_start_ignored();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "drain_reset") begin
    test_drain_reset();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "dr07_drain_masked_traffic") begin
    test_drain_masked_traffic();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "dr17_idle_credit_return") begin
    test_idle_credit_return();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "b2b_finish_at_decision") begin
    test_b2b_finish_at_decision();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "drain_stream") begin
    test_drain_stream();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "scrub_stream") begin
    test_scrub_stream();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "b2b_ack_with_snoop_response") begin
    test_b2b_ack_with_snoop_response();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "b2b_chain_dispatch") begin
    test_b2b_chain_dispatch();
    drain_test_busy = 0;
  end
end

initial begin
  @(drain_test_go);
  if (drain_test_name == "b2b_tracker_reuse") begin
    test_b2b_tracker_reuse();
    drain_test_busy = 0;
  end
end

task automatic run_test_drain(string name, output bit found);
  found = name inside {"dr16_wait_cause_change", "dr18_can_allocate", "drain_one_cluster",
                       "drain_several", "drain_under_recall", "drain_wb_crossing", "drain_chain",
                       "drain_stop_restart", "drain_start_ignored", "drain_reset",
                       "dr07_drain_masked_traffic", "dr17_idle_credit_return",
                       "b2b_finish_at_decision", "drain_stream", "scrub_stream",
                       "b2b_ack_with_snoop_response", "b2b_chain_dispatch", "b2b_tracker_reuse"};
  if (!found) return;
  drain_test_name = name;
  drain_test_busy = 1;
  -> drain_test_go;
  wait (!drain_test_busy);
endtask
