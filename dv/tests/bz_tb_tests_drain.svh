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

task automatic run_test_drain(string name, output bit found);
  found = 1;
  case (name)
    "dr16_wait_cause_change": test_wait_cause_change();
    "dr18_can_allocate": test_can_allocate();
    default: found = 0;
  endcase
endtask
