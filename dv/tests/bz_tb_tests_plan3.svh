localparam longint PLAN3_BASE = 64'h3_c000;

// first AR of each line, counted from arvalid
longint plan3_ar_first[logic [39:0]];
int     plan3_ar_count[logic [39:0]];
bit     plan3_ar_open = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    plan3_ar_open <= 1'b0;
  end else begin
    if (m_axi_arvalid && !plan3_ar_open) begin
      logic [39:0] la;
      la = m_axi_araddr[`BZ_PA_W-1:`BZ_OFF_W];
      if (!plan3_ar_first.exists(la)) plan3_ar_first[la] = cycle;
      plan3_ar_count[la] = plan3_ar_count.exists(la) ? plan3_ar_count[la] + 1 : 1;
    end
    plan3_ar_open <= m_axi_arvalid && !m_axi_arready;
  end
end

// SnpRecalls of one line sent since mark, with the last answer among them
function automatic int plan3_recalls(logic [39:0] la, int mark, output longint last_answer, output int open);
  int count;
  count = 0;
  open = 0;
  last_answer = -1;
  for (int i = mark; i < proto_snoops.size(); i++) begin
    if (proto_snoops[i].la != la || proto_snoops[i].op != int'(`BZ_SNP_RECALL)) continue;
    count++;
    if (proto_snoops[i].answered < 0) open++;
    else if (proto_snoops[i].answered > last_answer) last_answer = proto_snoops[i].answered;
  end
  return count;
endfunction

// An atomic on a line held by several agents, every snooped agent answering late and the
// slowest one possibly a non-holder. The memory read may only start after the last answer.
task automatic atomic_late_case(logic [39:0] la, int requester, int holders[$], int snoops, int delays[int],
                                bit dirty, string what);
  logic [511:0] prior;
  logic [511:0] updated;
  logic [63:0] old;
  logic [63:0] operand;
  longint last_answer;
  int open;
  int sent;
  int mark;
  if (dirty) begin
    op(holders[0], CMD_RD_UNIQUE, la);
    op(holders[0], CMD_STORE, la);
  end else begin
    foreach (holders[i]) op(holders[i], CMD_RD_SHARED, la);
  end
  prior = last_value.exists(la) ? last_value[la] : mem_line(la);
  operand = 64'h0000_0010_0000_0003;
  old = get_bytes(prior, 24, 8);
  updated = put_bytes(prior, 24, 8, old + operand);

  foreach (delays[a]) snoop_delay_extra[a] = delays[a];
  plan3_ar_first.delete(la);
  plan3_ar_count.delete(la);
  mark = proto_snoops.size();
  push_atomic(requester, la, 0, 1, 24, operand);
  wait_idle(100000);
  foreach (snoop_delay_extra[a]) snoop_delay_extra[a] = 0;

  sent = plan3_recalls(la, mark, last_answer, open);
  $display("%s: %0d SnpRecall, last answer at cycle %0d, first memory read at %0d, %0d read(s)", what, sent,
           last_answer, plan3_ar_first.exists(la) ? plan3_ar_first[la] : -1,
           plan3_ar_count.exists(la) ? plan3_ar_count[la] : 0);
  if (sent != snoops) tb_error($sformatf("%s: %0d SnpRecall sent, expected %0d", what, sent, snoops));
  if (open != 0) tb_error($sformatf("%s: %0d SnpRecall never answered", what, open));
  if (dirty) begin
    if (plan3_ar_count.exists(la))
      tb_error($sformatf("%s: %0d memory read(s) of the line after dirty data", what, plan3_ar_count[la]));
  end else if (!plan3_ar_count.exists(la) || plan3_ar_count[la] != 1) begin
    tb_error($sformatf("%s: %0d memory reads of the line, expected 1", what,
                       plan3_ar_count.exists(la) ? plan3_ar_count[la] : 0));
  end else if (plan3_ar_first[la] <= last_answer) begin
    tb_error($sformatf("%s: memory read at cycle %0d, the last SnpResp arrived at cycle %0d", what,
                       plan3_ar_first[la], last_answer));
  end
  expect_atomic(requester, la, old, what);
  expect_line(la, updated, what);
  expect_state(requester, la, ST_I, what);
  expect_states(holders, la, ST_I, what);
endtask

task automatic test_atomic_late_snoop_answers();
  int delays[int];
  mesh_fixed = 1;
  mem_fixed = 1;
  mem_latency = 20;
  wait_home_ready();

  delays.delete();
  delays[0] = 150;
  delays[1] = 420;
  atomic_late_case(line_of_slice(PLAN3_BASE), 2, '{0, 1}, 2, delays, 0, "atomic on SharedPtr {P, Q}, late answers");

  delays.delete();
  delays[0] = 90;
  delays[2] = 380;
  atomic_late_case(line_of_slice(PLAN3_BASE + 1), 2, '{0, 2}, 2, delays, 0,
                   "atomic on SharedPtr {P, R}, the requester answers last");

  delays.delete();
  delays[0] = 360;
  delays[3] = 40;
  atomic_late_case(line_of_slice(PLAN3_BASE + 2), 3, '{0, 3}, 2, delays, 0,
                   "atomic on SharedPtr {P, R}, the other holder answers last");

  // a non-holder of a marked group answers last
  delays.delete();
  for (int a = 0; a < 12; a++) delays[a] = 30 + 23 * a;
  delays[10] = 520;
  atomic_late_case(line_of_slice(PLAN3_BASE + 3), 13, '{0, 5, 9}, 12, delays, 0,
                   "atomic on SharedCoarse, a non-holder answers last");

  delays.delete();
  for (int a = 4; a < 16; a++) delays[a] = 400 - 20 * (a - 4);
  atomic_late_case(line_of_slice(PLAN3_BASE + 4), 9, '{4, 9, 14}, 12, delays, 0,
                   "atomic on SharedCoarse held by the requester, late answers");

  delays.delete();
  delays[0] = 450;
  atomic_late_case(line_of_slice(PLAN3_BASE + 5), 1, '{0}, 1, delays, 0, "atomic on Unique O in E, late answer");

  // with dirty data announced late the atomic reads nothing
  delays.delete();
  delays[0] = 400;
  atomic_late_case(line_of_slice(PLAN3_BASE + 6), 1, '{0}, 1, delays, 1, "atomic on Unique O in M, late answer");
  mem_fixed = 0;
endtask

// Lookups of transactions whose owner answers from its write-back buffer. Each round counts
// its own transactions only, and the snoop answer is checked to have come with wbb = 1.
task automatic lookup_round(int kind, bit crossing, int round, string what);
  logic [7:0] codes[8];
  longint counts[8];
  logic [39:0] la;
  logic [511:0] value;
  int owner;
  int requester;
  int hits;
  int misses;
  int mark;
  bz_tb_io_pkg::bz_tb_io_txn t;
  owner = 20 + round;
  requester = 44 + round;
  la = line_of_slice(PLAN3_BASE + 16 + round);
  io_own_modified(owner, la, value);

  codes = '{8'h0F, 8'h10, 8'h14, 8'h0D, 8'h12, 8'h13, 8'h16, 8'h17};
  counters_arm(codes);
  port_events_clear();
  port_event_on = 1;
  mark = proto_snoops.size();
  if (crossing) begin
    req_delay_extra[owner] = 80;
    push(owner, CMD_WRITEBACK, la);
    repeat (2) @(posedge clk);
  end
  case (kind)
    0: push(requester, CMD_RD_SHARED, la);
    1: push(requester, CMD_RD_ONCE, la);
    default: t = io_read(round % 4, la);
  endcase
  if (kind == 2) io_wait_all(20000);
  wait_idle(100000);
  req_delay_extra[owner] = 0;
  port_event_on = 0;
  counters_read(counts);

  // RS, RO or I/O read hit on Unique O; a crossing adds the second lookup, a hit, and the
  // WriteBack's lookup, a hit on SharedPtr {R} after a ReadShared and a miss otherwise
  hits = 1 + (crossing ? 1 : 0) + (crossing && kind == 0 ? 1 : 0);
  misses = crossing && kind != 0 ? 1 : 0;
  if (proto_wbb_answers(la, kind == 0 ? `BZ_SNP_FWD_SHARED : kind == 1 ? `BZ_SNP_FWD_ONCE : `BZ_SNP_COPY, mark) !=
      (crossing ? 1 : 0))
    tb_error($sformatf("%s: %0d answers from the write-back buffer, the round needs %0d", what,
                       proto_wbb_answers(la, kind == 0 ? `BZ_SNP_FWD_SHARED : kind == 1 ? `BZ_SNP_FWD_ONCE : `BZ_SNP_COPY,
                                         mark), crossing ? 1 : 0));
  count_expect(8'h0F, counts[0], hits, hits, what);
  count_expect(8'h10, counts[1], misses, misses, what);
  count_expect(8'h14, counts[2], crossing ? 1 : 0, crossing ? 1 : 0, what);
  count_expect(8'h0D, counts[3], crossing ? 2 : 1, crossing ? 2 : 1, what);
  for (int n = 4; n < 8; n++) count_expect(codes[n], counts[n], port_event[codes[n][5:0]], port_event[codes[n][5:0]], what);
  if (kind == 2) expect_io_read(t, value, what);
  else expect_value(requester, value, what);
  if (crossing) expect_no_data(owner, 0, {what, ", WriteBack"});
endtask

task automatic test_lookup_count_wbb();
  mesh_fixed = 1;
  wait_home_ready();
  lookup_round(0, 0, 0, "forward of a modified line");
  lookup_round(0, 1, 1, "SnpFwdShared answered from the write-back buffer");
  lookup_round(1, 0, 2, "SnpFwdOnce of a modified line");
  lookup_round(1, 1, 3, "SnpFwdOnce answered from the write-back buffer");
  lookup_round(2, 0, 4, "SnpCopy of a modified line");
  lookup_round(2, 1, 5, "SnpCopy answered from the write-back buffer");
  counters_stop();
endtask

// cause 7 logs no agent and no HID, only the line of the burst's start address
task automatic perr_io_expect(logic [39:0] la, bit overflow, string what);
  logic [31:0] data;
  logic [31:0] expected;
  expected = perr_value(7, 0, 0);
  expected[30] = overflow;
  apb_rd(12'h030, data);
  if (data != expected)
    tb_error($sformatf("%s: PERR_LOG reads %h (cause %0d agent %0d HID %0d), expected %h", what, data, data[3:0],
                       data[9:4], data[22:16], expected));
  expect_reg(12'h034, la[31:0], {what, ", PERR_ADDR_LO"});
  expect_reg(12'h038, {24'd0, la[39:32]}, {what, ", PERR_ADDR_HI"});
  apb_rd(12'h040, data);
  if (!data[5]) tb_error($sformatf("%s: INT_STATUS %h without IO_ERR", what, data));
  apb_wr(12'h030, 32'h0);
  apb_wr(12'h040, 32'hFFFF_FFFF);
  expect_reg(12'h030, 32'h0, {what, ", PERR_LOG after its clear"});
endtask

task automatic test_err_io_perr_fields();
  logic [39:0] busy[4];
  logic [39:0] la;
  bz_tb_io_pkg::bz_tb_io_txn t;
  bz_tb_io_pkg::bz_tb_io_txn good[$];
  wait_home_ready();
  apb_wr(12'h030, 32'h0);
  apb_wr(12'h040, 32'hFFFF_FFFF);

  // trackers and I/O slots past the first are in use when the bad bursts arrive
  foreach (busy[i]) busy[i] = line_of_slice(PLAN3_BASE + 40 + i);
  for (int a = 0; a < 12; a++) push(a, CMD_RD_UNIQUE, line_of_slice(PLAN3_BASE + 48 + a));
  good.push_back(io_write(9, busy[0], io_pattern(busy[0], 1)));
  good.push_back(io_write(9, busy[1], io_pattern(busy[1], 2)));
  good.push_back(io_read(6, busy[2]));

  // bad write from ID 13, line with upper address bits set
  la = line_of_slice(64'h3_1000_0000 + PLAN3_BASE);
  t = u_io.write_burst(4'd13, {la, 6'd32}, 1, 5, bz_tb_io_pkg::BURST_INCR, io_pattern(la, 3), '1);
  io_wait_all();
  wait_idle();
  expect_io_resp(t, `BZ_AXI_RESP_SLVERR, "write crossing a line");
  perr_io_expect(la, 0, "write crossing a line from ID 13");

  // bad read from ID 11, FIXED, with the upper address bits set
  good.push_back(io_read(4, busy[3]));
  la = line_of_slice(64'h5_2000_0000 + PLAN3_BASE);
  t = u_io.read_burst(4'd11, {la, 6'd0}, 3, 3, bz_tb_io_pkg::BURST_FIXED);
  io_wait_all();
  expect_io_resp(t, `BZ_AXI_RESP_SLVERR, "FIXED read");
  perr_io_expect(la, 0, "FIXED read from ID 11");

  // a read for another slice, then a second bad burst, which sets OVERFLOW only
  la = line_other_slice(64'h7_3000_0000 + PLAN3_BASE);
  t = u_io.read_burst(4'd14, {la, 6'd0}, 1, 5, bz_tb_io_pkg::BURST_INCR);
  io_wait_all();
  expect_io_resp(t, `BZ_AXI_RESP_SLVERR, "read for another slice");
  t = u_io.write_burst(4'd12, {line_of_slice(PLAN3_BASE + 60), 6'd0}, 0, 6, bz_tb_io_pkg::BURST_INCR,
                       io_pattern(la, 4), '1);
  io_wait_all();
  expect_io_resp(t, `BZ_AXI_RESP_SLVERR, "write beat of 64 bytes");
  perr_io_expect(la, 1, "read for another slice from ID 14, then a second bad burst");

  foreach (good[i]) expect_io_resp(good[i], `BZ_AXI_RESP_OKAY, "good burst beside bad ones");
endtask

// AtomicData arrivals and atomic results at the home's ports, by agent
longint       plan3_adata_cycle[int];
longint       plan3_result_cycle[int];
bit           plan3_result_err[int];
logic [255:0] plan3_result_data[int];
longint       plan3_aw_first[logic [39:0]];

always @(posedge clk) begin
  if (rst_n && s_dat_valid && s_dat_flit[`BZ_DAT_OP] == `BZ_DAT_ATOMIC_DATA)
    plan3_adata_cycle[int'(s_dat_flit[`BZ_DAT_NODE])] = cycle;
  if (rst_n && m_dat_valid && m_dat_flit[`BZ_DAT_OP] == `BZ_DAT_COMP_DATA && m_dat_flit[`BZ_DAT_LAST]) begin
    plan3_result_cycle[int'(m_dat_flit[`BZ_DAT_NODE])] = cycle;
    plan3_result_err[int'(m_dat_flit[`BZ_DAT_NODE])]   = m_dat_flit[`BZ_DAT_ERR];
    plan3_result_data[int'(m_dat_flit[`BZ_DAT_NODE])]  = m_dat_flit[`BZ_DAT_DATA];
  end
  if (rst_n && m_axi_awvalid && !plan3_aw_first.exists(m_axi_awaddr[`BZ_PA_W-1:`BZ_OFF_W]))
    plan3_aw_first[m_axi_awaddr[`BZ_PA_W-1:`BZ_OFF_W]] = cycle;
end

function automatic longint plan3_at(longint cycles[int], int key);
  return cycles.exists(key) ? cycles[key] : -1;
endfunction

// Agent A's AtomicData is held back long after its memory read has ended, with or without
// an error. Agent B's atomic on another line, sent meanwhile, must not wait for it.
task automatic atomic_late_data_case(bit fail, string what);
  int a;
  int b;
  logic [39:0] line_a;
  logic [39:0] line_b;
  logic [511:0] value_a;
  logic [511:0] value_b;
  logic [63:0] old_a;
  logic [63:0] old_b;
  logic [63:0] operand_a;
  logic [63:0] operand_b;
  longint data_a;
  longint result_a;
  longint result_b;
  a = 3;
  b = 7;
  line_a = line_of_slice(PLAN3_BASE + 80 + (fail ? 2 : 0));
  line_b = line_of_slice(PLAN3_BASE + 81 + (fail ? 2 : 0));
  value_a = mem_line(line_a);
  value_b = mem_line(line_b);
  operand_a = 64'h0000_0003_0000_0005;
  operand_b = 64'h0000_0100_0000_0007;
  old_a = get_bytes(value_a, 8, 8);
  old_b = get_bytes(value_b, 16, 8);
  mesh_fixed = 1;
  mem_fixed = 1;
  mem_latency = 20;
  if (fail) err_line[line_a] = 1;
  plan3_adata_cycle.delete();
  plan3_result_cycle.delete();
  plan3_aw_first.delete(line_a);
  plan3_aw_first.delete(line_b);
  bz_tb_agent_pkg::models[a].atomic_data_hold = 400;
  push_atomic(a, line_a, 0, 1, 8, operand_a);
  repeat (60) @(posedge clk);
  push_atomic(b, line_b, 0, 1, 16, operand_b);
  wait_idle(100000);
  bz_tb_agent_pkg::models[a].atomic_data_hold = 0;
  err_line.delete(line_a);
  mesh_fixed = 0;
  mem_fixed = 0;

  data_a   = plan3_at(plan3_adata_cycle, a);
  result_a = plan3_at(plan3_result_cycle, a);
  result_b = plan3_at(plan3_result_cycle, b);
  $display("%s: AtomicData of agent %0d at cycle %0d, its result at %0d, result of agent %0d at %0d, memory write of its line at %0d",
           what, a, data_a, result_a, b, result_b, plan3_aw_first.exists(line_b) ? plan3_aw_first[line_b] : -1);
  if (data_a < 0 || result_a < 0 || result_b < 0) begin
    tb_error($sformatf("%s: AtomicData or a result was not seen", what));
    return;
  end
  if (result_b >= data_a)
    tb_error($sformatf("%s: result of agent %0d at cycle %0d waited for the AtomicData of agent %0d at %0d", what, b,
                       result_b, a, data_a));
  if (!plan3_aw_first.exists(line_b) || plan3_aw_first[line_b] >= data_a)
    tb_error($sformatf("%s: memory write of agent %0d's line not issued before the AtomicData of agent %0d", what, b, a));
  if (result_a <= data_a)
    tb_error($sformatf("%s: result of agent %0d at cycle %0d, before its AtomicData at %0d", what, a, result_a, data_a));
  expect_atomic(b, line_b, old_b, what);
  expect_line(line_b, put_bytes(value_b, 16, 8, old_b + operand_b), what);
  if (fail) begin
    if (!plan3_result_err[a] || plan3_result_data[a] != '0)
      tb_error($sformatf("%s: result of agent %0d with err %0d data %h, expected err 1 and zero data", what, a,
                         plan3_result_err[a], plan3_result_data[a][63:0]));
    if (plan3_aw_first.exists(line_a)) tb_error($sformatf("%s: line of the failed read was written", what));
    expect_line(line_a, value_a, what);
  end else begin
    expect_atomic(a, line_a, old_a, what);
    expect_line(line_a, put_bytes(value_a, 8, 8, old_a + operand_a), what);
  end
endtask

task automatic test_atomic_late_data_other_line();
  wait_home_ready();
  atomic_late_data_case(0, "atomic behind a late AtomicData after a good read");
endtask

task automatic test_atomic_late_data_fail_other_line();
  errors_expected = 1;
  wait_home_ready();
  atomic_late_data_case(1, "atomic behind a late AtomicData after a failed read");
endtask

task automatic run_test_plan3(string name, output bit found);
  found = 1;
  case (name)
    "atomic_late_snoop_answers": test_atomic_late_snoop_answers();
    "lookup_count_wbb": test_lookup_count_wbb();
    "err_io_perr_fields": test_err_io_perr_fields();
    "atomic_late_data_other_line": test_atomic_late_data_other_line();
    "atomic_late_data_fail_other_line": test_atomic_late_data_fail_other_line();
    default: found = 0;
  endcase
endtask
