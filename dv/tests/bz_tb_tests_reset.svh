// lines of this group start here
localparam longint RESET_BASE = 64'h3_C000;

// port events a reset is aimed at
typedef enum int {
  RESET_AT_DAT_IN,
  RESET_AT_SNOOP_OUT,
  RESET_AT_MEM_READ,
  RESET_AT_IO_W,
  RESET_AT_IO_B_STALL,
  RESET_AT_IO_R_STALL,
  RESET_AT_EVENTS
} reset_event_e;

function automatic string reset_event_name(reset_event_e ev);
  case (ev)
    RESET_AT_DAT_IN:     return "a data flit into the home";
    RESET_AT_SNOOP_OUT:  return "a snoop flit leaving the home";
    RESET_AT_MEM_READ:   return "an AR on the memory port";
    RESET_AT_IO_W:       return "a W beat on the I/O port";
    RESET_AT_IO_B_STALL: return "a B response waiting on BREADY";
    default:             return "R data waiting on RREADY";
  endcase
endfunction

function automatic bit reset_event_now(reset_event_e ev);
  case (ev)
    RESET_AT_DAT_IN:     return s_dat_valid;
    RESET_AT_SNOOP_OUT:  return m_snp_valid;
    RESET_AT_MEM_READ:   return m_axi_arvalid;
    RESET_AT_IO_W:       return s_axi_wvalid;
    RESET_AT_IO_B_STALL: return s_axi_bvalid && !s_axi_bready;
    default:             return s_axi_rvalid && !s_axi_rready;
  endcase
endfunction

// event sampled with rst_n high at one edge and rst_n low at the next, as the cover points count it
bit [RESET_AT_EVENTS-1:0] reset_events_before = '0;
bit                       reset_high_before = 1'b0;
int                       reset_event_hits[RESET_AT_EVENTS];

always @(posedge clk) begin
  for (int ev = 0; ev < RESET_AT_EVENTS; ev++) begin
    if (reset_high_before && reset_events_before[ev] && !rst_n) reset_event_hits[ev]++;
    reset_events_before[ev] = reset_event_now(reset_event_e'(ev));
  end
  reset_high_before = rst_n;
end

// WriteBack requests that reach the home while the model holds their line SharedCoarse
int wb_coarse_seen = 0;
always @(negedge clk) begin
  if (rst_n && !model_off && s_req_valid && s_req_flit[`BZ_REQ_OP] == `BZ_OP_WRITEBACK &&
      u_refmodel.predicted_state(s_req_flit[`BZ_REQ_LA]) == int'(`BZ_ST_COARSE))
    wb_coarse_seen++;
end

// Wait until the event is on the ports in the cycle before an edge, let that edge sample it with
// rst_n high and hold the reset from the next edge on.
int reset_hits_before;

task automatic reset_at_event(reset_event_e ev, int cycles, int limit = 20000);
  int waited;
  waited = 0;
  @(negedge clk);
  while (!reset_event_now(ev)) begin
    @(negedge clk);
    waited++;
    if (waited > limit) begin
      tb_error($sformatf("%s not seen within %0d cycles", reset_event_name(ev), limit));
      finish_test();
    end
  end
  $display("[%0d] %s seen, reset sampled from the next edge for %0d cycles", cycle, reset_event_name(ev),
           cycles);
  @(posedge clk);
  for (int a = 0; a < N; a++) ops_left[a] = 0;
  reset_hits_before = reset_event_hits[ev];
  reset_domain(cycles);
endtask

// read once the reset is over, because the count of its last edge may not be in yet
function automatic void expect_reset_met(reset_event_e ev);
  $display("reset met %s %0d times", reset_event_name(ev), reset_event_hits[ev] - reset_hits_before);
  if (reset_event_hits[ev] == reset_hits_before)
    tb_error($sformatf("the reset did not meet %s", reset_event_name(ev)));
endfunction

// Accesses offered from the first cycle after the reset, then the lines of the traffic before it
// read back through the filter, which the reset left empty.
task automatic reset_first_accesses(string what, longint base, int lines);
  bz_tb_io_pkg::bz_tb_io_txn t;
  logic [39:0] la_shared;
  logic [39:0] la_unique;
  logic [31:0] data;
  bit err;
  bit ok;
  longint first;

  // first cycle: an I/O read, an APB read and two agent requests
  accept_cycle.delete();
  clear_agents();
  for (int a = 0; a < N; a++) mode[a] = MODE_DIRECTED;
  u_io.w_gap_pct = 0;
  u_io.b_stall_until = 0;
  u_io.r_stall_until = 0;
  la_shared = line_of_slice(base);
  la_unique = line_of_slice(base + 1);
  t = io_read(5, line_of_slice(base + 2));
  push(0, CMD_RD_SHARED, la_shared);
  push(1, CMD_RD_UNIQUE, la_unique);
  apb_access(0, 12'h004, 32'h0, data, err);
  if (err || data != config_reset(0))
    tb_error($sformatf("%s: CONFIG reads %h with PSLVERR %0d in the first cycle after reset", what, data, err));
  if (irq) tb_error($sformatf("%s: irq high after the reset", what));
  expect_credit_edge(what);
  wait_idle();
  u_io.wait_txn(t, ok, 5000);
  expect_io_resp(t, `BZ_AXI_RESP_OKAY, {what, ": I/O read offered in the first cycle after reset"});
  expect_io_read(t, mem_line(line_of_slice(base + 2)), {what, ": I/O read offered in the first cycle after reset"});

  // the first request used the first credited cycle
  first = -1;
  foreach (accept_cycle[key]) if (first < 0 || accept_cycle[key] < first) first = accept_cycle[key];
  $display("%s: first credit at cycle %0d, first request at the home port at cycle %0d", what, first_credit_cycle,
           first);
  if (first != first_credit_cycle + 1) tb_error({what, ": request did not use the first credited cycle"});
  expect_grant(0, `BZ_GRANT_E, {what, ": ReadShared in the first cycle after reset"});
  expect_value(0, mem_line(la_shared), {what, ": ReadShared in the first cycle after reset"});
  expect_grant(1, `BZ_GRANT_E, {what, ": ReadUnique in the first cycle after reset"});
  expect_value(1, mem_line(la_unique), {what, ": ReadUnique in the first cycle after reset"});

  // every line of the traffic before the reset reads as Invalid
  for (int i = 2; i < lines; i++) begin
    op(2 + i % 40, CMD_RD_SHARED, line_of_slice(base + longint'(i)));
    expect_grant(2 + i % 40, `BZ_GRANT_E, $sformatf("%s: ReadShared of line %0d after reset", what, i));
    expect_value(2 + i % 40, mem_line(line_of_slice(base + longint'(i))),
                 $sformatf("%s: ReadShared of line %0d after reset", what, i));
  end

  // the slice carries traffic again
  random_traffic(lines, 10, 10, 0, base);
  wait_idle(300000);
endtask

// agent traffic of every kind, reset in the cycle after the event
task automatic test_reset_at_agent_event(reset_event_e ev, int cycles);
  longint base;
  base = RESET_BASE + 64 * longint'(ev);
  check_reset_outputs = 1;
  store_pct = 70;
  random_traffic(24, 400, 10, 0, base);
  wait_home_ready();
  reset_output_check = 1;
  init_done_check = 1;
  repeat (300) @(posedge clk);
  if (all_idle()) tb_error("traffic ended before the reset");
  reset_at_event(ev, cycles);
  reset_first_accesses($sformatf("reset at %s", reset_event_name(ev)), base, 24);
  expect_reset_met(ev);
  reset_output_check = 0;
  init_done_check = 0;
endtask

// I/O writes or reads with the master holding its ready low or pausing W, reset in the cycle after
// the event
task automatic test_reset_at_io_event(reset_event_e ev, int cycles);
  longint base;
  base = RESET_BASE + 64 * longint'(ev);
  check_reset_outputs = 1;
  random_traffic(16, 200, 10, 0, base);
  wait_home_ready();
  reset_output_check = 1;
  init_done_check = 1;
  case (ev)
    RESET_AT_IO_B_STALL: u_io.b_stall_until = cycle + 100000;
    RESET_AT_IO_R_STALL: u_io.r_stall_until = cycle + 100000;
    default: u_io.w_gap_pct = 50;
  endcase
  for (int i = 0; i < 24; i++) begin
    logic [39:0] la;
    la = line_of_slice(base + longint'(i % 16));
    if (ev == RESET_AT_IO_R_STALL || i % 4 == 3) void'(io_read(i % 4, la));
    else void'(io_write(i % 4, la, io_pattern(la, i), i % 2 == 0 ? io_bytes(7, 40) : '1));
  end
  repeat (100) @(posedge clk);
  if (u_io.idle()) tb_error("I/O traffic ended before the reset");
  reset_at_event(ev, cycles);
  reset_first_accesses($sformatf("reset at %s", reset_event_name(ev)), base, 16);
  expect_reset_met(ev);
  reset_output_check = 0;
  init_done_check = 0;
endtask

// A WriteBack held back in the mesh while the forward it crossed and two more ReadShared turn the
// line SharedCoarse. The surrendered buffer made the writer no longer owner, so the WriteBack ends
// with Comp and no data.
task automatic test_wb_on_coarse();
  logic [39:0] la;
  logic [511:0] value;
  mesh_fixed = 1;
  mem_fixed  = 1;
  wait_home_ready();
  la = line_of_slice(RESET_BASE + 512);
  op(0, CMD_RD_UNIQUE, la);
  op(0, CMD_STORE, la);
  value = last_value[la];
  req_delay_extra[0] = 1000;
  push(4, CMD_RD_SHARED, la);
  push(0, CMD_WAIT, la, 3);
  push(0, CMD_WRITEBACK, la);
  push(8, CMD_WAIT, la, 150);
  push(8, CMD_RD_SHARED, la);
  push(12, CMD_WAIT, la, 400);
  push(12, CMD_RD_SHARED, la);
  wait_idle();
  req_delay_extra[0] = 0;
  $display("WriteBack requests reaching the home on a SharedCoarse line: %0d", wb_coarse_seen);
  if (wb_coarse_seen == 0) tb_error("the WriteBack did not reach the home while its line was SharedCoarse");
  expect_no_data(0, 0, "WriteBack on a SharedCoarse line");
  expect_state(0, la, ST_I, "WriteBack on a SharedCoarse line");
  expect_grant(4, `BZ_GRANT_S, "forward from the write-back buffer");
  expect_values('{4, 8, 12}, value, "ReadShared around a held WriteBack");
  expect_states('{4, 8, 12}, la, ST_S, "ReadShared around a held WriteBack");
  expect_memory(la, value, "data surrendered from the write-back buffer");

  // the coarse entry still serves a reader and an invalidation
  op(20, CMD_RD_SHARED, la);
  expect_grant(20, `BZ_GRANT_S, "ReadShared after the WriteBack");
  expect_value(20, value, "ReadShared after the WriteBack");
  op(24, CMD_RD_UNIQUE, la);
  expect_grant(24, `BZ_GRANT_E, "ReadUnique after the WriteBack");
  expect_states('{4, 8, 12, 20}, la, ST_I, "ReadUnique after the WriteBack");
endtask

// each test in its own process, as in the register group
string reset_test_name;
event  reset_test_go;
bit    reset_test_busy;

initial begin
  @(reset_test_go);
  if (reset_test_name == "reset_at_dat_in") begin
    test_reset_at_agent_event(RESET_AT_DAT_IN, 3);
    reset_test_busy = 0;
  end
end

initial begin
  @(reset_test_go);
  if (reset_test_name == "reset_at_snoop_out") begin
    test_reset_at_agent_event(RESET_AT_SNOOP_OUT, 1);
    reset_test_busy = 0;
  end
end

initial begin
  @(reset_test_go);
  if (reset_test_name == "reset_at_mem_read") begin
    test_reset_at_agent_event(RESET_AT_MEM_READ, 2);
    reset_test_busy = 0;
  end
end

initial begin
  @(reset_test_go);
  if (reset_test_name == "reset_at_io_w") begin
    test_reset_at_io_event(RESET_AT_IO_W, 1);
    reset_test_busy = 0;
  end
end

initial begin
  @(reset_test_go);
  if (reset_test_name == "reset_at_io_b_stall") begin
    test_reset_at_io_event(RESET_AT_IO_B_STALL, 3);
    reset_test_busy = 0;
  end
end

initial begin
  @(reset_test_go);
  if (reset_test_name == "reset_at_io_r_stall") begin
    test_reset_at_io_event(RESET_AT_IO_R_STALL, 1);
    reset_test_busy = 0;
  end
end

initial begin
  @(reset_test_go);
  if (reset_test_name == "wb_on_coarse") begin
    test_wb_on_coarse();
    reset_test_busy = 0;
  end
end

task automatic run_test_reset(string name, output bit found);
  found = name inside {"reset_at_dat_in", "reset_at_snoop_out", "reset_at_mem_read", "reset_at_io_w",
                       "reset_at_io_b_stall", "reset_at_io_r_stall", "wb_on_coarse"};
  if (!found) return;
  reset_test_name = name;
  reset_test_busy = 1;
  -> reset_test_go;
  wait (!reset_test_busy);
endtask
