// i/o accesses to a victim line while the owner holds back its recall answer
task automatic test_io_under_recall();
  mesh_fixed = 1;
  wait_home_ready();
  for (int round = 0; round < 9; round++) begin
    int unsigned set;
    int kind;
    int gap;
    int mark;
    int waited;
    logic [39:0] victim;
    logic [511:0] value;
    logic [511:0] expect_line;
    logic [63:0] strobes;
    longint answered;
    string what;
    bz_tb_io_pkg::bz_tb_io_txn t;
    set    = 32'h6c0 + round;
    kind   = round % 3;
    gap    = 20 * (round / 3);
    victim = line_in_set(set, 0);
    what   = $sformatf("%s of a line under recall, %0d cycles after the recall snoop",
                       kind == 0 ? "I/O read" : kind == 1 ? "partial I/O write" : "full I/O write", gap);
    io_own_modified(0, victim, value);
    fill_set_shared(set, 1, 15, 16);

    // start the recall and wait for its snoop
    snoop_delay_extra[0] = 200;
    mark = proto_snoops.size();
    push(1, CMD_RD_SHARED, line_in_set(set, 16));
    waited = 0;
    while (proto_targets(victim, `BZ_SNP_RECALL, mark) == '0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (proto_targets(victim, `BZ_SNP_RECALL, mark) == '0) tb_error($sformatf("%s: the victim was not recalled", what));
    repeat (gap) @(posedge clk);

    strobes = kind == 1 ? io_bytes(3 + round, 21) : '1;
    if (kind == 0) t = io_read(round % 4, victim);
    else t = io_write(round % 4, victim, io_pattern(victim, round), strobes);
    io_wait_all(20000);
    wait_idle(100000);
    snoop_delay_extra[0] = 0;

    // the access waited for the recall and then found the line invalid
    answered = proto_last_answer(victim, `BZ_SNP_RECALL, mark);
    if (answered <= 0) tb_error($sformatf("%s: recall not answered", what));
    else if (t.done && t.finished <= answered)
      tb_error($sformatf("%s: finished at %0d, before the recall answer at %0d", what, t.finished, answered));
    if (proto_snoop_count(victim, mark) != 1)
      tb_error($sformatf("%s: %0d snoops of the line, expected the recall alone", what, proto_snoop_count(victim, mark)));
    expect_grant(1, `BZ_GRANT_E, {what, ", miss"});
    expect_state(0, victim, ST_I, what);
    expect_io_resp(t, `BZ_AXI_RESP_OKAY, what);
    if (kind == 0) begin
      expect_io_read(t, value, what);
      expect_memory(victim, value, what);
    end else begin
      expect_line = bz_tb_io_pkg::merge(value, io_pattern(victim, round), strobes);
      expect_io_line(victim, expect_line, what);
      expect_memory(victim, expect_line, {what, ", after a memory read"});
    end
  end
endtask

// SLVERR bursts queued behind slow good bursts of their ID
task automatic test_err_io_order();
  logic [39:0] la;
  logic [39:0] failing;
  logic [39:0] slow[4];
  logic [511:0] value;
  logic [511:0] original;
  bz_tb_io_pkg::bz_tb_io_txn good[$];
  bz_tb_io_pkg::bz_tb_io_txn bad[$];
  bz_tb_io_pkg::bz_tb_io_txn failed[$];
  bz_tb_io_pkg::bz_tb_io_txn ahead[$];
  mesh_fixed = 1;
  wait_home_ready();
  la       = line_of_slice(600);
  failing  = line_of_slice(605);
  original = mem_line(la);
  for (int i = 0; i < 4; i++) begin
    slow[i] = line_of_slice(601 + i);
    io_own_modified(4 + i, slow[i], value);
    snoop_delay_extra[4+i] = 300;
  end

  // writes
  good.push_back(io_write(1, slow[0], io_pattern(slow[0], 1), io_bytes(0, 8)));
  bad.push_back(u_io.write_burst(1, {la, 6'd0}, 1, 5, 2'b11, io_pattern(la, 2), '1));
  ahead.push_back(good[0]);
  good.push_back(io_write(2, slow[1], io_pattern(slow[1], 3)));
  bad.push_back(u_io.write_burst(2, {la, 6'd0}, 0, 7, bz_tb_io_pkg::BURST_INCR, io_pattern(la, 4), '1));
  ahead.push_back(good[1]);
  bad.push_back(u_io.write_burst(2, {la, 6'd0}, 15, 3, bz_tb_io_pkg::BURST_WRAP, io_pattern(la, 5), '1));
  ahead.push_back(good[1]);
  bad.push_back(u_io.write_burst(2, {la, 6'd63}, 1, 0, bz_tb_io_pkg::BURST_INCR, io_pattern(la, 6), '1));
  ahead.push_back(good[1]);
  bad.push_back(u_io.write_burst(2, {la, 6'd6}, 1, 2, bz_tb_io_pkg::BURST_WRAP, io_pattern(la, 7), '1));
  ahead.push_back(good[1]);

  // reads
  good.push_back(io_read(3, slow[2]));
  bad.push_back(u_io.read_burst(3, {la, 6'd0}, 1, 5, 2'b11));
  ahead.push_back(good[2]);
  bad.push_back(u_io.read_burst(3, {la, 6'd0}, 0, 6, bz_tb_io_pkg::BURST_INCR));
  ahead.push_back(good[2]);
  good.push_back(io_read(4, slow[3]));
  bad.push_back(u_io.read_burst(4, {la, 6'd60}, 1, 2, bz_tb_io_pkg::BURST_INCR));
  ahead.push_back(good[3]);
  bad.push_back(u_io.read_burst(4, {la, 6'd0}, 4, 3, bz_tb_io_pkg::BURST_WRAP));
  ahead.push_back(good[3]);
  io_wait_all(20000);
  for (int i = 0; i < 4; i++) snoop_delay_extra[4+i] = 0;

  foreach (good[i]) expect_io_resp(good[i], `BZ_AXI_RESP_OKAY, "slow burst ahead of bad ones");
  foreach (bad[i]) begin
    if (!bad[i].bad) tb_error($sformatf("%s is not a bad burst", bad[i].name()));
    expect_io_resp(bad[i], `BZ_AXI_RESP_SLVERR, "bad burst behind a slow one");
    if (bad[i].done && ahead[i].done && bad[i].finished <= ahead[i].finished)
      tb_error($sformatf("%s answered at %0d, ahead of %s of its ID at %0d", bad[i].name(), bad[i].finished,
                         ahead[i].name(), ahead[i].finished));
  end
  expect_io_line(la, original, "line after bad bursts");

  // a failed memory read answers every beat of a narrow or wrapping read with SLVERR
  err_line[failing] = 1;
  failed.push_back(u_io.read_burst(5, {failing, 6'd0}, 7, 3, bz_tb_io_pkg::BURST_INCR));
  failed.push_back(u_io.read_burst(6, {failing, 6'd48}, 3, 4, bz_tb_io_pkg::BURST_WRAP));
  failed.push_back(u_io.read_burst(7, {failing, 6'd33}, 0, 0, bz_tb_io_pkg::BURST_INCR));
  foreach (failed[i]) failed[i].resp_any = 1;
  io_wait_all(20000);
  err_line.delete(failing);
  foreach (failed[i]) begin
    expect_io_resp(failed[i], `BZ_AXI_RESP_SLVERR, "read with a memory read error");
    if (failed[i].rresp.size() != int'(failed[i].len) + 1)
      tb_error($sformatf("%s returned %0d beats", failed[i].name(), failed[i].rresp.size()));
    foreach (failed[i].rresp[n])
      if (failed[i].rresp[n] != `BZ_AXI_RESP_SLVERR)
        tb_error($sformatf("%s beat %0d answered %0d with a memory read error", failed[i].name(), n, failed[i].rresp[n]));
  end
endtask

// legal wrap bursts of every length and beat size, each read back
task automatic test_io_wrap_lengths();
  logic [39:0] la;
  logic [511:0] image;
  int lengths[4] = '{2, 4, 8, 16};
  int step;
  wait_home_ready();
  la    = line_of_slice(620);
  image = mem_line(la);
  step  = 0;
  foreach (lengths[l]) begin
    for (int size = 0; size <= 5; size++) begin
      int bytes;
      int region;
      int start;
      logic [45:0] addr;
      logic [63:0] strobes;
      string what;
      bz_tb_io_pkg::bz_tb_io_txn t;
      bytes  = 1 << size;
      region = bytes * lengths[l];
      if (region > 64) continue;
      start   = int'(rnd(64 / region)) * region + int'(rnd(lengths[l])) * bytes;
      addr    = {la, 6'(start)};
      strobes = {bz_tb_sb_pkg::sb_mix32(32'(step) ^ 32'h3c3c), bz_tb_sb_pkg::sb_mix32(32'(step) ^ 32'hc3c3)} |
          io_bytes(start, 1);
      what    = $sformatf("wrap burst of %0d beats of %0d bytes at offset %0d", lengths[l], bytes, start);
      t = u_io.write_burst(4'(step % 16), addr, lengths[l] - 1, size, bz_tb_io_pkg::BURST_WRAP,
                           io_pattern(la, 900 + step), strobes);
      io_wait_all();
      if (t.bad) tb_error($sformatf("%s: the testbench counts it as a bad burst", what));
      expect_io_resp(t, `BZ_AXI_RESP_OKAY, {what, ", write"});
      image = bz_tb_io_pkg::merge(image, t.line_data, t.line_mask);
      t = u_io.read_burst(4'((step + 5) % 16), addr, lengths[l] - 1, size, bz_tb_io_pkg::BURST_WRAP);
      io_wait_all();
      expect_io_resp(t, `BZ_AXI_RESP_OKAY, {what, ", read"});
      expect_io_read(t, image, {what, ", read"});
      step++;
    end
  end
  expect_io_line(la, image, "line after the wrap bursts");
  op(0, CMD_RD_SHARED, la);
  expect_value(0, image, "agent read after the wrap bursts");
endtask

// a read or agent request that follows the write's B sees the write
task automatic test_io_read_after_b();
  logic [39:0] lines[4];
  logic [511:0] image[4];
  mem_lat_min = 60;
  mem_lat_max = 200;
  mem_bp_pct  = 60;
  wait_home_ready();
  for (int i = 0; i < 4; i++) begin
    lines[i] = line_of_slice(660 + i);
    image[i] = mem_line(lines[i]);
  end
  for (int round = 0; round < 16; round++) begin
    int line;
    int reader;
    logic [63:0] strobes;
    string what;
    bit ok;
    bz_tb_io_pkg::bz_tb_io_txn w;
    bz_tb_io_pkg::bz_tb_io_txn r;
    line   = round % 4;
    reader = 32 + round;
    what   = $sformatf("round %0d: access after the B of a write to line %010h", round, lines[line]);

    // half the rounds start from a modified copy
    if (round % 2 == 1) io_own_modified(round % 8, lines[line], image[line]);
    strobes = round % 4 < 2 ? '1 : io_bytes(round, 24);
    w = io_write(round % 3, lines[line], io_pattern(lines[line], round), strobes);
    u_io.wait_txn(w, ok, 20000);
    r = io_read(8 + round % 3, lines[line]);
    push(reader, round % 3 == 0 ? CMD_RD_SHARED : CMD_RD_ONCE, lines[line]);
    io_wait_all(20000);
    wait_idle(100000);

    image[line] = bz_tb_io_pkg::merge(image[line], io_pattern(lines[line], round), strobes);
    expect_io_resp(w, `BZ_AXI_RESP_OKAY, {what, ", write"});
    expect_io_resp(r, `BZ_AXI_RESP_OKAY, {what, ", I/O read"});
    expect_io_read(r, image[line], {what, ", I/O read"});
    expect_value(reader, image[line], {what, ", agent read"});
  end
endtask

// i/o snoops that meet the owner's write-back buffer, with the crossing confirmed
task automatic test_io_crossing_wb();
  mesh_fixed = 1;
  wait_home_ready();
  for (int round = 0; round < 6; round++) begin
    int kind;
    int owner;
    int mark;
    logic [39:0] la;
    logic [511:0] value;
    logic [511:0] expect_line;
    logic [63:0] strobes;
    logic [2:0] snoop_op;
    string what;
    bz_tb_io_pkg::bz_tb_io_txn t;
    kind     = round % 3;
    owner    = 40 + round;
    la       = line_of_slice(680 + round);
    snoop_op = kind == 0 ? `BZ_SNP_COPY : `BZ_SNP_INV;
    strobes  = kind == 1 ? io_bytes(7 * round, 19) : '1;
    what     = $sformatf("%s crossing a write-back, round %0d",
                         kind == 0 ? "I/O read" : kind == 1 ? "partial I/O write" : "full I/O write", round);
    io_own_modified(owner, la, value);

    // the write-back leaves the agent at once and reaches the home late
    req_delay_extra[owner] = 80;
    mark = proto_snoops.size();
    push(owner, CMD_WRITEBACK, la);
    repeat (2 + 3 * (round / 3)) @(posedge clk);
    if (kind == 0) t = io_read(round % 4, la);
    else t = io_write(round % 4, la, io_pattern(la, 40 + round), strobes);
    io_wait_all(20000);
    wait_idle(100000);
    req_delay_extra[owner] = 0;

    if (proto_wbb_answers(la, snoop_op, mark) != 1)
      tb_error($sformatf("%s: %0d answers from the write-back buffer, expected 1", what, proto_wbb_answers(la, snoop_op, mark)));
    expect_no_data(owner, 0, {what, ", WriteBack"});
    expect_io_resp(t, `BZ_AXI_RESP_OKAY, what);
    if (kind == 0) expect_line = value;
    else expect_line = bz_tb_io_pkg::merge(value, io_pattern(la, 40 + round), strobes);
    if (kind == 0) expect_io_read(t, value, what);
    else expect_io_line(la, expect_line, what);
    op(owner + 8, CMD_RD_SHARED, la);
    expect_grant(owner + 8, `BZ_GRANT_E, {what, ", next reader"});
    expect_value(owner + 8, expect_line, {what, ", next reader"});
    expect_memory(la, expect_line, {what, ", after a memory read"});
  end
endtask

// The name is checked before any draw from the shared random source, because a draw here
// would shift the stimulus of every test of the other groups.
task automatic run_test_io_more(string name, output bit found);
  found = name inside {"io_under_recall", "err_io_order", "io_wrap_lengths", "io_read_after_b", "io_crossing_wb"};
  if (!found) return;
  bz_tb_io_pkg::io_seed(longint'(rnd(32'h7fff_ffff)) + 1);
  case (name)
    "io_under_recall": test_io_under_recall();
    "err_io_order": test_err_io_order();
    "io_wrap_lengths": test_io_wrap_lengths();
    "io_read_after_b": test_io_read_after_b();
    "io_crossing_wb": test_io_crossing_wb();
    default: ;
  endcase
endtask
