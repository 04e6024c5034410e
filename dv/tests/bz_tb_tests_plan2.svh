localparam longint PLAN2_BASE = 64'h3_8000;

// memory reads, AtomicData and CompData of one watched line
logic [39:0]          watch_line = '1;
logic [`BZ_MHID_W-1:0] watch_hid;
int                   watch_reads;
longint               watch_fail_cycle;
longint               watch_atomic_data_cycle;
longint               watch_comp_cycle;
bit                   watch_comp_err;
logic [255:0]         watch_comp_data;

function automatic void watch_line_start(logic [39:0] la);
  watch_line = la;
  watch_reads = 0;
  watch_fail_cycle = -1;
  watch_atomic_data_cycle = -1;
  watch_comp_cycle = -1;
  watch_comp_err = 0;
  watch_comp_data = '0;
endfunction

always @(posedge clk) begin
  if (rst_n && m_axi_arvalid && m_axi_arready && m_axi_araddr[`BZ_PA_W-1:`BZ_OFF_W] == watch_line) begin
    watch_reads++;
    watch_hid = m_axi_arid;
  end
  if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == watch_hid && watch_reads > 0 &&
      watch_fail_cycle < 0 && m_axi_rresp != `BZ_AXI_RESP_OKAY)
    watch_fail_cycle = cycle;
  if (rst_n && s_dat_valid && s_dat_flit[`BZ_DAT_OP] == `BZ_DAT_ATOMIC_DATA && watch_atomic_data_cycle < 0) begin
    watch_atomic_data_cycle = cycle;
    watch_hid = s_dat_flit[`BZ_DAT_HID];
  end
  if (rst_n && m_dat_valid && m_dat_flit[`BZ_DAT_OP] == `BZ_DAT_COMP_DATA && m_dat_flit[`BZ_DAT_HID] == watch_hid &&
      watch_comp_cycle < 0 && (watch_reads > 0 || watch_atomic_data_cycle >= 0)) begin
    watch_comp_cycle = cycle;
    watch_comp_err = m_dat_flit[`BZ_DAT_ERR];
    watch_comp_data = m_dat_flit[`BZ_DAT_DATA];
  end
end

// atomic whose memory read fails long before its AtomicData arrives
task automatic test_atomic_read_fail_late_data();
  logic [39:0] la;
  logic [39:0] dirty;
  logic [511:0] value;
  logic [511:0] updated;
  logic [63:0] old;
  logic [31:0] data;
  result_t r;
  errors_expected = 1;
  wait_home_ready();

  // slow mesh, fast memory
  la = line_of_slice(PLAN2_BASE);
  value = mem_line(la);
  mesh_fixed = 1;
  mesh_latency = 300;
  mem_fixed = 1;
  mem_latency = 20;
  err_line[la] = 1;
  watch_line_start(la);
  push_atomic(3, la, 0, 1, 24, 64'h0000_0001_0000_0101);
  wait_idle(100000);
  err_line.delete(la);
  mesh_fixed = 0;
  mem_fixed = 0;

  $display("failed atomic: read failed at cycle %0d, AtomicData at %0d, CompData at %0d", watch_fail_cycle,
           watch_atomic_data_cycle, watch_comp_cycle);
  if (watch_reads != 1) tb_error($sformatf("failed atomic: %0d memory reads of the line, expected 1", watch_reads));
  if (watch_fail_cycle < 0) tb_error("failed atomic: no failed memory read seen");
  if (watch_atomic_data_cycle < 0) tb_error("failed atomic: no AtomicData seen");
  if (watch_comp_cycle < 0) tb_error("failed atomic: no CompData seen");
  if (watch_fail_cycle >= 0 && watch_atomic_data_cycle - watch_fail_cycle < 300)
    tb_error($sformatf("failed atomic: AtomicData only %0d cycles after the failed read, the test needs 300",
                       watch_atomic_data_cycle - watch_fail_cycle));
  if (watch_comp_cycle >= 0 && watch_comp_cycle <= watch_atomic_data_cycle)
    tb_error($sformatf("failed atomic: CompData at cycle %0d, AtomicData at %0d", watch_comp_cycle,
                       watch_atomic_data_cycle));
  if (!watch_comp_err || watch_comp_data != '0)
    tb_error($sformatf("failed atomic: CompData err %0d data %h, expected err 1 and zero data", watch_comp_err,
                       watch_comp_data[63:0]));
  r = result_q[3][atomic_result_index(3, la)];
  if (!r.data || !r.err) tb_error($sformatf("failed atomic: agent got data %0d err %0d", r.data, r.err));
  expect_line(la, value, "failed atomic");
  if (writes_of(la) != 0) tb_error($sformatf("failed atomic wrote memory %0d times", writes_of(la)));
  apb_rd(12'h040, data);
  if (!data[4]) tb_error($sformatf("INT_STATUS %h without MEM_ERR after a failed atomic", data));

  // the line still holds its old value
  op(5, CMD_RD_SHARED, la);
  expect_grant(5, `BZ_GRANT_E, "ReadShared after a failed atomic");
  expect_value(5, value, "ReadShared after a failed atomic");
  old = get_bytes(value, 24, 8);
  updated = put_bytes(value, 24, 8, old + 64'h0000_0001_0000_0101);
  push_atomic(3, la, 0, 1, 24, 64'h0000_0001_0000_0101);
  wait_idle();
  expect_atomic(3, la, old, "atomic after a failed one");
  expect_line(la, updated, "atomic after a failed one");

  // dirty holder, so no memory read
  dirty = line_of_slice(PLAN2_BASE + 1);
  op(0, CMD_RD_UNIQUE, dirty);
  op(0, CMD_STORE, dirty);
  value = last_value[dirty];
  old = get_bytes(value, 8, 4);
  updated = put_bytes(value, 8, 4, 64'h5a5a_0f0f);
  watch_line_start(dirty);
  push_atomic(3, dirty, 5, 0, 8, 64'h5a5a_0f0f);
  wait_idle();
  if (watch_reads != 0) tb_error($sformatf("atomic on a line held in M read memory %0d times", watch_reads));
  expect_atomic(3, dirty, old, "atomic on a line held in M");
  expect_state(0, dirty, ST_I, "holder after an atomic on a line held in M");
  expect_line(dirty, updated, "atomic on a line held in M");
  op(6, CMD_RD_SHARED, dirty);
  expect_value(6, updated, "ReadShared after an atomic on a line held in M");
endtask

// AW handshakes and the first B response of the I/O port
int     aw_accepted;
longint aw_cycles[$];
longint first_b_cycle;

always @(posedge clk) begin
  if (!rst_n) begin
    aw_accepted = 0;
    aw_cycles.delete();
    first_b_cycle = -1;
  end else begin
    if (s_axi_awvalid && s_axi_awready) begin
      aw_accepted++;
      aw_cycles.push_back(cycle);
    end
    if (s_axi_bvalid && first_b_cycle < 0) first_b_cycle = cycle;
  end
end

// nine writes offered while the first one holds its W data back
task automatic test_io_aw_slots_full();
  bz_tb_io_pkg::bz_tb_io_txn writes[$];
  logic [39:0] lines[9];
  longint start;
  int refused;
  wait_home_ready();
  repeat (20) @(posedge clk);

  start = cycle;
  for (int i = 0; i < 9; i++) begin
    lines[i] = line_of_slice(PLAN2_BASE + 16 + i);
    writes.push_back(io_write(i % 4, lines[i], io_pattern(lines[i], i), '1, i == 0 ? 800 : 0));
  end

  // eight slots taken, the ninth AW waits
  refused = 0;
  while (cycle < start + 700) begin
    @(posedge clk);
    if (s_axi_awvalid && !s_axi_awready) refused++;
  end
  if (aw_accepted != 8) tb_error($sformatf("%0d AWs accepted with no W data in, expected 8", aw_accepted));
  else if (aw_cycles[7] > start + 100)
    tb_error($sformatf("eighth AW accepted %0d cycles after the first was offered", aw_cycles[7] - start));
  if (refused < 500) tb_error($sformatf("the ninth AW was refused in only %0d cycles", refused));
  if (first_b_cycle >= 0) tb_error($sformatf("B response at cycle %0d before any W data", first_b_cycle));

  // the first B frees a slot
  io_wait_all();
  foreach (writes[i]) expect_io_resp(writes[i], `BZ_AXI_RESP_OKAY, "writes over eight slots");
  $display("AW slots: first B at cycle %0d, ninth AW at cycle %0d", first_b_cycle,
           aw_cycles.size() > 8 ? aw_cycles[8] : -1);
  if (aw_cycles.size() != 9) tb_error($sformatf("%0d AWs accepted, expected 9", aw_cycles.size()));
  else if (aw_cycles[8] < first_b_cycle || aw_cycles[8] > first_b_cycle + 16)
    tb_error($sformatf("ninth AW accepted at cycle %0d, first B presented at %0d", aw_cycles[8], first_b_cycle));
  for (int i = 0; i < 9; i++) expect_io_line(lines[i], io_pattern(lines[i], i), "write over eight slots");
endtask

// failed beats at the memory port
int mem_failed_beats;

always @(posedge clk) begin
  if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rresp != `BZ_AXI_RESP_OKAY) mem_failed_beats++;
end

// a memory read that fails on one beat fails the whole I/O read
task automatic test_io_read_beat_error();
  bz_tb_io_pkg::bz_tb_io_txn failed[2];
  logic [39:0] lines[2];
  logic [31:0] status;
  errors_expected = 1;
  wait_home_ready();
  for (int beat = 0; beat < 2; beat++) begin
    lines[beat] = line_of_slice(PLAN2_BASE + 40 + beat);
    err_beat[lines[beat]] = beat;
    mem_failed_beats = 0;
    failed[beat] = io_read(beat + 2, lines[beat]);
    failed[beat].resp_any = 1;
    io_wait_all();
    err_beat.delete(lines[beat]);
    if (mem_failed_beats != 1)
      tb_error($sformatf("memory answered %0d beats with an error, expected beat %0d only", mem_failed_beats, beat));
    expect_io_resp(failed[beat], `BZ_AXI_RESP_SLVERR, $sformatf("I/O read with memory beat %0d failed", beat));
    foreach (failed[beat].rresp[n])
      if (failed[beat].rresp[n] != `BZ_AXI_RESP_SLVERR)
        tb_error($sformatf("I/O read with memory beat %0d failed: beat %0d answered %0d", beat, n,
                           failed[beat].rresp[n]));
  end
  apb_rd(12'h040, status);
  if (!status[4]) tb_error($sformatf("INT_STATUS %h without MEM_ERR after failed I/O reads", status));
  for (int beat = 0; beat < 2; beat++) expect_io_line(lines[beat], mem_line(lines[beat]), "I/O read after a failed one");
endtask

// SnpFwdUnique targets in the order the home sent them
int fwd_unique_order[$];
always @(posedge clk) begin
  if (rst_n && m_snp_valid && m_snp_flit[`BZ_SNP_OP] == `BZ_SNP_FWD_UNIQUE)
    fwd_unique_order.push_back(int'(m_snp_flit[`BZ_SNP_FWD_TGT]));
end

// Every agent sends ReadUnique to one line after a random wait, through random mesh, snoop and
// memory delays, so the arrival order changes with the seed. The first request reads memory and
// every later one is forwarded from the owner before it, so the forwards must name the
// requesters in the order the home accepted them.
task automatic test_fairness_random();
  logic [39:0] la;
  int order[$];
  int overtaken;
  la = line_of_slice(PLAN2_BASE + 64);
  snoop_delay_max = 20;
  wait_home_ready();
  accept_cycle.delete();
  fwd_unique_order.delete();
  for (int a = 0; a < N; a++) begin
    push(a, CMD_WAIT, la, int'(rnd(300)));
    push(a, CMD_RD_UNIQUE, la);
  end
  wait_idle(200000);
  for (int a = 0; a < N; a++) order.push_back(a);
  order.sort() with (accept_cycle[{6'(item), 4'(last_result(item).txn)}]);
  if (fwd_unique_order.size() != N - 1)
    tb_error($sformatf("%0d SnpFwdUnique sent for %0d ReadUnique, expected %0d", fwd_unique_order.size(), N,
                       N - 1));
  overtaken = 0;
  for (int i = 1; i < N && i <= fwd_unique_order.size(); i++) begin
    if (fwd_unique_order[i-1] != order[i]) begin
      overtaken++;
      if (overtaken <= 5)
        tb_error($sformatf("forward %0d of the line went to agent %0d, agent %0d was accepted next", i,
                           fwd_unique_order[i-1], order[i]));
    end
  end
  $display("fairness with random delays: first request from agent %0d, %0d forwards, %0d out of order",
           order[0], fwd_unique_order.size(), overtaken);
  expect_grant(order[N-1], `BZ_GRANT_E, "last ReadUnique of the line");
endtask

task automatic run_test_plan2(string name, output bit found);
  found = 1;
  case (name)
    "atomic_read_fail_late_data": test_atomic_read_fail_late_data();
    "io_aw_slots_full": test_io_aw_slots_full();
    "io_read_beat_error": test_io_read_beat_error();
    "fairness_random": test_fairness_random();
    default: found = 0;
  endcase
endtask
