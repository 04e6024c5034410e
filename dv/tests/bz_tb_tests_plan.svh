// lines of this group start here
localparam longint PLAN_BASE = 64'h3_0000;

// first credit pulse sampled at edge 258 of the latest reset
task automatic expect_credit_edge(string what);
  wait_home_ready();
  $display("%s: first inbound credit sampled at edge %0d", what, first_credit_cycle - edge0_cycle);
  if (first_credit_cycle - edge0_cycle != 258)
    tb_error($sformatf("%s: first inbound credit sampled at edge %0d, expected 258", what,
                       first_credit_cycle - edge0_cycle));
endtask

// CONFIG read back to back until the walk has ended
task automatic poll_config_through_init(string what);
  logic [31:0] data;
  bit err;
  int reads;
  reads = 0;
  while (init_edge < 262 && reads < 400) begin
    apb_access(0, 12'h004, 32'h0, data, err);
    if (err) tb_error($sformatf("%s: CONFIG read answered with PSLVERR", what));
    reads++;
  end
  if (data != config_reset(1)) tb_error($sformatf("%s: CONFIG reads %h after the walk", what, data));
endtask

// snoops sent since the last reset
int snoops_since_reset = 0;
always @(posedge clk) begin
  if (!rst_n) snoops_since_reset = 0;
  else if (m_snp_valid) snoops_since_reset++;
end

// an idle slice with cached lines and set registers taken through a one-cycle reset
task automatic test_reset_idle_pulse();
  reg_desc_t regs[$];
  logic [39:0] held;
  logic [39:0] shared_line;
  logic [39:0] fresh;
  logic [31:0] data;
  bit err;
  longint first;
  longint value;
  int snoops;
  errors_expected = 1;
  mesh_fixed = 1;
  check_reset_outputs = 1;
  wait_home_ready();
  reset_output_check = 1;
  init_done_check = 1;

  // lines held, a logged error with irq high, registers away from reset values
  held = line_of_slice(PLAN_BASE);
  shared_line = line_of_slice(PLAN_BASE + 1);
  fresh = line_of_slice(PLAN_BASE + 2);
  op(0, CMD_RD_UNIQUE, held);
  op(0, CMD_STORE, held);
  op(1, CMD_RD_SHARED, shared_line);
  op(2, CMD_RD_SHARED, shared_line);
  op(3, CMD_RAW, line_of_slice(PLAN_BASE + 3), 13);
  apb_wr(12'h010, 32'h0000_0003);
  apb_wr(12'h028, 32'h0000_0005);
  apb_wr(12'h044, 32'h0000_00F1);
  for (int n = 0; n < 8; n++) begin
    apb_wr(12'h100 + 12'(16 * n), 32'h01);
    counter_set(n, 48'h0ABC_0000_0000 + 48'(n));
  end
  apb_wr(12'h050, 32'h0020_0001);
  repeat (400) @(posedge clk);
  apb_rd(12'h054, data);
  if (data == 32'h0) tb_error("scrub made no progress before the reset");
  irq_expect(1, "REQ_ERR before the reset");
  if (!all_idle()) tb_error("agents busy before the idle reset");

  // one reset edge, then a read whose setup phase is sampled at edge 0
  reset_domain(1);
  apb_access(0, 12'h004, 32'h0, data, err);
  $display("first CONFIG read after the reset ended at edge %0d and read %h", init_edge, data);
  if (err || data != config_reset(0))
    tb_error($sformatf("CONFIG reads %h with PSLVERR %0d in the first cycle after reset", data, err));
  if (irq) tb_error("irq high after the reset");

  // reset values during the walk, then writes that must hold across its end
  reg_map(0, regs);
  check_reg_values(regs, "during initialization after a one-cycle reset");
  apb_wr(12'h044, 32'h0);
  apb_wr(12'h028, 32'h8000_0002);
  first = cycle;
  apb_wr(12'h100, 32'h01);
  apb_wr(12'h110, 32'h02);
  apb_wr(12'h120, 32'h10);
  apb_wr(12'h130, 32'h0F);
  $display("register writes during initialization done at edge %0d", init_edge);
  if (home_ready) tb_error("initialization ended before the register checks finished");
  poll_config_through_init("one-cycle reset");
  expect_credit_edge("one-cycle reset");
  counter_get(0, value);
  $display("cycle counter started in initialization reads %0d after %0d cycles", value, cycle - first);
  if (value > cycle - first || value < cycle - first - 16)
    tb_error($sformatf("cycle counter started in initialization reads %0d after %0d cycles", value, cycle - first));
  expect_reg(12'h028, 32'h8000_0002, "ECC_INJ armed during initialization");
  expect_reg(12'h044, 32'h0, "INT_MASK written during initialization");
  irq_expect(0, "no status set after the reset");

  // the injection lands on the first allocation, way 0 of an empty set
  snoops = snoops_since_reset;
  op(5, CMD_RD_SHARED, fresh);
  expect_grant(5, `BZ_GRANT_E, "first ReadShared after a one-cycle reset");
  expect_reg(12'h028, 32'h0000_0002, "ECC_INJ after the first allocation");
  op(6, CMD_RD_SHARED, fresh);
  expect_grant(6, `BZ_GRANT_S, "ReadShared of the injected entry");
  expect_reg(12'h020, 32'h0000_0001, "ECC_COUNT after the injected entry was read");
  expect_reg(12'h024, {1'b1, 6'd0, 1'b0, 4'd0, 4'd0, 4'd0, set_of(fresh)}, "ECC_LAST of the injected entry");
  expect_reg(12'h040, 32'h0000_0001, "INT_STATUS after the corrected error");
  irq_expect(1, "ECC_SBE under the mask written during initialization");

  // lines held before the reset are Invalid in the filter
  op(7, CMD_RD_SHARED, held);
  expect_grant(7, `BZ_GRANT_E, "ReadShared of a line modified before the reset");
  expect_value(7, mem_line(held), "ReadShared of a line modified before the reset");
  op(1, CMD_RD_UNIQUE, shared_line);
  expect_grant(1, `BZ_GRANT_E, "ReadUnique of a line shared before the reset");
  snoops = snoops_since_reset - snoops;
  if (snoops != 1) tb_error($sformatf("%0d snoops after the reset, expected the one forward to agent 5", snoops));

  // events counted from the writes during initialization
  counter_get(1, value);
  count_expect(8'h02, value, 4, 4, "requests after a one-cycle reset");
  counter_get(2, value);
  count_expect(8'h10, value, 3, 3, "lookup misses after a one-cycle reset");
  counter_get(3, value);
  count_expect(8'h0F, value, 1, 1, "lookup hits after a one-cycle reset");
  for (int n = 4; n < 8; n++) begin
    counter_get(n, value);
    if (value != 0) tb_error($sformatf("counter %0d reads %0d after the reset, EVSEL was reset", n, value));
  end
  expect_reg(12'h030, 32'h0, "PERR_LOG after the reset");
  expect_reg(12'h054, 32'h0, "SCRUB_STATUS, scrub not enabled since the reset");
  counters_stop();
  apb_wr(12'h040, 32'hFFFF_FFFF);
  apb_wr(12'h044, 32'h0000_0001);
  apb_wr(12'h020, 32'h0);
  apb_wr(12'h024, 32'h0);
  reset_output_check = 0;
  init_done_check = 0;
  $display("%0d CONFIG reads checked against the walk", init_done_reads);
endtask

// resets during the walk, at the first credit pulse and with the first mesh flit
task automatic test_reset_during_init();
  logic [39:0] la;
  logic [31:0] data;
  longint first;
  errors_expected = 0;
  mesh_fixed = 1;
  check_reset_outputs = 1;
  wait_home_ready();
  reset_output_check = 1;
  init_done_check = 1;
  la = line_of_slice(PLAN_BASE + 16);
  op(0, CMD_RD_UNIQUE, la);
  op(0, CMD_STORE, la);

  // a reset edge at edge 100 of the walk restarts it
  reset_domain(2);
  repeat (100) @(posedge clk);
  reset_domain(1);
  poll_config_through_init("reset at edge 100 of the walk");
  expect_credit_edge("reset at edge 100 of the walk");

  // a reset sampled at edge 257, where the credits would rise
  reset_domain(1);
  repeat (257) @(posedge clk);
  if (s_req_credit) tb_error("inbound credit high before edge 257");
  reset_domain(1);
  expect_credit_edge("reset at the first credit pulse");

  // a reset sampled together with the first request flit
  reset_domain(1);
  push(1, CMD_RD_UNIQUE, la);
  @(posedge clk);
  wait (home_ready);
  wait (s_req_valid);
  $display("first request flit after the walk at edge %0d, reset sampled with it", init_edge + 1);
  rst_n <= 1'b0;
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  accept_cycle.delete();
  push(2, CMD_RD_SHARED, la);
  push(3, CMD_RD_SHARED, line_of_slice(PLAN_BASE + 17));
  expect_credit_edge("reset with the first request flit");
  wait_idle();
  if (result_q[1].size() != 0)
    tb_error($sformatf("agent 1 completed %0d requests, its only one was reset away", result_q[1].size()));
  expect_grant(2, `BZ_GRANT_E, "ReadShared sent on the first credit");
  expect_grant(3, `BZ_GRANT_E, "second ReadShared sent on the first credit");
  expect_value(2, mem_line(la), "ReadShared of a line modified before the resets");
  first = -1;
  foreach (accept_cycle[key]) if (first < 0 || accept_cycle[key] < first) first = accept_cycle[key];
  $display("first credit at cycle %0d, first request at the home port at cycle %0d", first_credit_cycle, first);
  if (first != first_credit_cycle + 1) tb_error("request after the resets did not use the first credited cycle");
  apb_rd(12'h004, data);
  if (data != config_reset(1)) tb_error($sformatf("CONFIG reads %h after the resets", data));
  reset_output_check = 0;
  init_done_check = 0;
endtask

// a one-cycle reset with agent, I/O and memory traffic in flight, then an access of each port at once
task automatic test_reset_pulse_mid_traffic();
  bz_tb_io_pkg::bz_tb_io_txn t;
  logic [31:0] data;
  bit err;
  bit ok;
  check_reset_outputs = 1;
  random_traffic(24, 400, 10, 0, PLAN_BASE + 64);
  wait_home_ready();
  reset_output_check = 1;
  init_done_check = 1;
  u_io.w_gap_pct = 30;
  for (int i = 0; i < 32; i++) begin
    logic [39:0] la;
    la = line_of_slice(PLAN_BASE + 64 + (i % 16));
    if (i % 3 == 0) void'(io_read(i % 4, la));
    else void'(io_write(i % 4, la, io_pattern(la, i), i % 2 == 0 ? io_bytes(5, 20) : '1));
  end
  apb_wr(12'h050, 32'h0000_0001);
  apb_wr(12'h100, 32'h01);
  repeat (700) @(posedge clk);
  if (u_io.idle()) tb_error("I/O traffic ended before the reset");
  if (all_idle()) tb_error("agent traffic ended before the reset");
  for (int a = 0; a < N; a++) ops_left[a] = 0;

  reset_domain(1);
  u_io.w_gap_pct = 0;
  t = io_read(5, line_of_slice(PLAN_BASE + 64));
  apb_access(1, 12'h044, 32'h0000_0003, data, err);
  if (err) tb_error("INT_MASK write in the first cycle after reset answered with PSLVERR");
  random_traffic(24, 10, 10, 0, PLAN_BASE + 64);
  expect_reg(12'h050, 32'h0, "SCRUB_CTRL after a one-cycle reset");
  expect_reg(12'h100, 32'h0, "EVSEL0 after a one-cycle reset");
  expect_reg(12'h044, 32'h0000_0003, "INT_MASK written in the first cycle after reset");
  expect_credit_edge("one-cycle reset in mid-traffic");
  u_io.wait_txn(t, ok, 5000);
  expect_io_resp(t, `BZ_AXI_RESP_OKAY, "I/O read offered in the first cycle after a one-cycle reset");
  for (int i = 0; i < 16; i++) begin
    logic [39:0] la;
    la = line_of_slice(PLAN_BASE + 64 + i);
    if (i % 2 == 0) void'(io_write(i % 4, la, io_pattern(la, 2000 + i)));
    else void'(io_read(i % 4, la));
  end
  io_wait_all(40000);
  wait_idle(300000);
  for (int a = 0; a < N; a++) mode[a] = MODE_DIRECTED;
  op(60, CMD_RD_SHARED, line_of_slice(PLAN_BASE + 100));
  expect_grant(60, `BZ_GRANT_E, "ReadShared after a one-cycle reset in mid-traffic");
  apb_wr(12'h044, 32'h0000_0001);
  reset_output_check = 0;
  init_done_check = 0;
endtask

// ENABLE written in the first cycle after reset is kept, and the scrub starts as INIT_DONE rises
task automatic test_scrub_enable_in_init();
  logic [31:0] data;
  bit err;
  int first_progress;
  int limit;
  longint start;
  errors_expected = 0;
  mesh_fixed = 1;
  wait_home_ready();
  reset_output_check = 1;
  init_done_check = 1;

  reset_domain(2);
  apb_access(1, 12'h050, 32'h0000_0001, data, err);
  if (err) tb_error("SCRUB_CTRL write in the first cycle after reset answered with PSLVERR");
  expect_reg(12'h050, 32'h0000_0001, "SCRUB_CTRL read back during initialization");

  // SCRUB_STATUS read back to back across the end of the walk
  apb_reads.delete();
  apb_read_log_on = 1;
  while (init_edge < 320) apb_rd(12'h054, data);
  apb_read_log_on = 0;
  first_progress = -1;
  foreach (apb_reads[i]) begin
    if (apb_reads[i].addr != 12'h054 || apb_reads[i].data == 32'h0) continue;
    if (apb_reads[i].setup_edge <= 256)
      tb_error($sformatf("SCRUB_STATUS reads %h with its setup phase sampled at edge %0d, inside initialization",
                         apb_reads[i].data, apb_reads[i].setup_edge));
    if (first_progress < 0) first_progress = apb_reads[i].setup_edge;
  end

  // The read is due in the cycle that starts at edge 255 and starts by the one at edge 275, and
  // SET moves in the cycle after, so the first read whose setup phase is sampled at edge 277 or
  // later must show it.
  limit = -1;
  foreach (apb_reads[i]) begin
    if (apb_reads[i].addr == 12'h054 && apb_reads[i].setup_edge >= 255 + int'(BACKGROUND_WAIT) + 2) begin
      limit = apb_reads[i].setup_edge;
      break;
    end
  end
  $display("%0d SCRUB_STATUS reads, first progress seen by the read sampled at edge %0d (limit %0d)",
           apb_reads.size(), first_progress, limit);
  if (limit < 0) tb_error($sformatf("no SCRUB_STATUS read sampled at edge %0d or later", 255 + BACKGROUND_WAIT + 2));
  if (first_progress < 0) tb_error("scrub enabled during initialization made no progress by edge 320");
  else if (first_progress > limit)
    tb_error($sformatf("scrub enabled during initialization first seen at edge %0d, limit %0d", first_progress, limit));

  // a whole pass at INTERVAL 0
  start = cycle;
  data = 32'h0;
  while (data[31:16] == 16'd0 && cycle - start < 40 * (longint'(1) << `BZ_SET_BITS)) begin
    repeat (64) @(posedge clk);
    apb_rd(12'h054, data);
  end
  $display("first scrub pass after initialization ended %0d cycles after it was polled", cycle - start);
  if (data[31:16] == 16'd0) tb_error("scrub enabled during initialization finished no pass");
  expect_reg(12'h050, 32'h0000_0001, "SCRUB_CTRL after the pass");
  expect_reg(12'h020, 32'h0, "ECC_COUNT after a pass over an initialized filter");
  apb_wr(12'h050, 32'h0);
  op(4, CMD_RD_SHARED, line_of_slice(PLAN_BASE + 200));
  expect_grant(4, `BZ_GRANT_E, "ReadShared after the scrub pass");
  reset_output_check = 0;
  init_done_check = 0;
endtask

// each test in its own process, as in the register group
string plan_test_name;
event  plan_test_go;
bit    plan_test_busy;

initial begin
  @(plan_test_go);
  if (plan_test_name == "reset_idle_pulse") begin
    test_reset_idle_pulse();
    plan_test_busy = 0;
  end
end

initial begin
  @(plan_test_go);
  if (plan_test_name == "reset_during_init") begin
    test_reset_during_init();
    plan_test_busy = 0;
  end
end

initial begin
  @(plan_test_go);
  if (plan_test_name == "reset_pulse_mid_traffic") begin
    test_reset_pulse_mid_traffic();
    plan_test_busy = 0;
  end
end

initial begin
  @(plan_test_go);
  if (plan_test_name == "scrub_enable_in_init") begin
    test_scrub_enable_in_init();
    plan_test_busy = 0;
  end
end

task automatic run_test_plan(string name, output bit found);
  found = name inside {"reset_idle_pulse", "reset_during_init", "reset_pulse_mid_traffic", "scrub_enable_in_init"};
  if (!found) return;
  plan_test_name = name;
  plan_test_busy = 1;
  -> plan_test_go;
  wait (!plan_test_busy);
endtask
