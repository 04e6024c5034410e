// wrap bursts of every beat size
function automatic logic [63:0] wrap_strobes(int step);
  logic [63:0] strobes;
  case (step % 3)
    0: strobes = '1;
    1: strobes = {bz_tb_sb_pkg::sb_mix32(32'(step) ^ 32'h7a11), bz_tb_sb_pkg::sb_mix32(32'(step) ^ 32'h11a7)};
    default:
    strobes = {bz_tb_sb_pkg::sb_mix32(32'(step) ^ 32'h0f0f), bz_tb_sb_pkg::sb_mix32(32'(step) ^ 32'hf0f0)} &
        {bz_tb_sb_pkg::sb_mix32(32'(step) ^ 32'h3333), bz_tb_sb_pkg::sb_mix32(32'(step) ^ 32'hcccc)};
  endcase
  return strobes;
endfunction

// first region from its first beat, last region from its last beat, or a random region from a later beat
function automatic int wrap_start(int bytes, int beats, int pick);
  int region;
  int regions;
  int beat;
  region  = bytes * beats;
  regions = 64 / region;
  case (pick)
    0: return 0;
    1: return (regions - 1) * region + (beats - 1) * bytes;
    default: begin
      beat = beats > 2 ? 1 + int'(rnd(beats - 1)) : 1;
      return int'(rnd(regions)) * region + beat * bytes;
    end
  endcase
endfunction

// legal wrap writes, each read back, with agents taking and reading the line between them
task automatic wrap_legal_bursts(logic [39:0] lines[6], ref logic [511:0] image[6]);
  int lengths[4] = '{2, 4, 8, 16};
  int step;
  step = 0;
  for (int size = 0; size <= 5; size++) begin
    logic [39:0] la;
    int bytes;
    la    = lines[size];
    bytes = 1 << size;
    foreach (lengths[l]) begin
      if (bytes * lengths[l] > 64) continue;
      for (int pick = 0; pick < 3; pick++) begin
        int start;
        int agent;
        logic [45:0] addr;
        logic [63:0] strobes;
        logic [511:0] value;
        string what;
        bz_tb_io_pkg::bz_tb_io_txn w;
        bz_tb_io_pkg::bz_tb_io_txn r;
        start   = wrap_start(bytes, lengths[l], pick);
        addr    = {la, 6'(start)};
        strobes = wrap_strobes(step) | io_bytes(start, 1);
        agent   = 16 + step % 32;
        what    = $sformatf("wrap of %0d beats of %0d bytes at offset %0d", lengths[l], bytes, start);

        // the line starts modified in an agent, shared, or at home
        if (step % 4 == 1) begin
          io_own_modified(agent, la, value);
          image[size] = value;
        end
        if (step % 4 == 2) begin
          op(agent, CMD_RD_SHARED, la);
          expect_value(agent, image[size], {what, ", agent read before the write"});
        end

        w = u_io.write_burst(4'(step % 16), addr, lengths[l] - 1, size, bz_tb_io_pkg::BURST_WRAP,
                             io_pattern(la, 3000 + step), strobes);
        if (step % 4 == 3) push(agent + 1, CMD_RD_ONCE, la);
        io_wait_all();
        wait_idle();
        if (w.bad) tb_error($sformatf("%s: the testbench counts it as a bad burst", what));
        expect_io_resp(w, `BZ_AXI_RESP_OKAY, {what, ", write"});
        image[size] = bz_tb_io_pkg::merge(image[size], w.line_data, w.line_mask);

        r = u_io.read_burst(4'((step + 7) % 16), addr, lengths[l] - 1, size, bz_tb_io_pkg::BURST_WRAP);
        io_wait_all();
        expect_io_resp(r, `BZ_AXI_RESP_OKAY, {what, ", read"});
        expect_io_read(r, image[size], {what, ", read"});
        if ((w.line_mask & ~r.line_mask) != '0) tb_error($sformatf("%s: the write has bytes outside the read", what));
        step++;
      end
    end
    expect_io_line(la, image[size], $sformatf("line after the wraps of %0d-byte beats", bytes));
  end
endtask

// one wrap burst on the id of its beat size, a write with full strobes
function automatic bz_tb_io_pkg::bz_tb_io_txn wrap_burst(bit write, int size, logic [45:0] addr, int beats, int salt);
  if (write)
    return u_io.write_burst(4'(size), addr, beats - 1, size, bz_tb_io_pkg::BURST_WRAP, io_pattern(addr[45:6], salt), '1);
  return u_io.read_burst(4'(size), addr, beats - 1, size, bz_tb_io_pkg::BURST_WRAP);
endfunction

// wrap bursts the port answers with SLVERR, per beat size, each followed by a good wrap of the same id
task automatic wrap_rejected_bursts(logic [39:0] lines[6], ref logic [511:0] image[6]);
  for (int size = 0; size <= 5; size++) begin
    logic [39:0] la;
    int bytes;
    bz_tb_io_pkg::bz_tb_io_txn bad[$];
    bz_tb_io_pkg::bz_tb_io_txn good[$];
    la    = lines[size];
    bytes = 1 << size;

    // writes first, so that the good read follows the B of the good write
    for (int pass = 0; pass < 2; pass++) begin
      bit write;
      write = pass == 0;

      // three beats, one beat
      bad.push_back(wrap_burst(write, size, {la, 6'd0}, 3, 4000));
      bad.push_back(wrap_burst(write, size, {la, 6'd0}, 1, 4001));

      // address not aligned to the beat size
      if (size > 0) bad.push_back(wrap_burst(write, size, {la, 6'(write ? bytes / 2 : bytes + 1)}, 2, 4002));

      // wrap region larger than the line
      for (int beats = 2; beats <= 16; beats *= 2)
      if (bytes * beats > 64) bad.push_back(wrap_burst(write, size, {la, 6'(write ? 0 : bytes)}, beats, 4003 + beats));

      good.push_back(wrap_burst(write, size, {la, 6'(64 - bytes)}, 2, 4100));
      io_wait_all();
    end

    foreach (bad[i]) begin
      if (!bad[i].bad) tb_error($sformatf("%s is not a bad burst", bad[i].name()));
      expect_io_resp(bad[i], `BZ_AXI_RESP_SLVERR, $sformatf("bad wrap of %0d-byte beats", bytes));
    end
    foreach (good[i]) expect_io_resp(good[i], `BZ_AXI_RESP_OKAY, $sformatf("good wrap of %0d-byte beats behind bad ones", bytes));
    image[size] = bz_tb_io_pkg::merge(image[size], good[0].line_data, good[0].line_mask);
    expect_io_read(good[1], image[size], $sformatf("good wrap read of %0d-byte beats behind bad ones", bytes));
    expect_io_line(la, image[size], $sformatf("line after the bad wraps of %0d-byte beats", bytes));
  end
endtask

// wrap bursts of every size racing random agent traffic, checked by the scoreboard
task automatic wrap_mixed_stream(int count, int lines, longint base);
  int lengths[4] = '{2, 4, 8, 16};
  for (int i = 0; i < count; i++) begin
    logic [39:0] la;
    int size;
    int bytes;
    int beats;
    int start;
    int id;
    size  = i % 6;
    bytes = 1 << size;
    beats = lengths[bz_tb_io_pkg::io_rnd(4)];
    while (bytes * beats > 64) beats /= 2;
    la    = line_of_slice(base + longint'(bz_tb_io_pkg::io_rnd(lines)));
    start = int'(bz_tb_io_pkg::io_rnd(64 / (bytes * beats))) * bytes * beats +
        int'(bz_tb_io_pkg::io_rnd(beats)) * bytes;
    id    = int'(bz_tb_io_pkg::io_rnd(8));
    while (u_io.outstanding() >= 12) @(posedge clk);
    if (bz_tb_io_pkg::io_rnd(2) == 0)
      void'(u_io.read_burst(4'(id), {la, 6'(start)}, beats - 1, size, bz_tb_io_pkg::BURST_WRAP));
    else
      void'(u_io.write_burst(4'(id), {la, 6'(start)}, beats - 1, size, bz_tb_io_pkg::BURST_WRAP,
                             io_pattern(la, 6000 + i), wrap_strobes(i) | io_bytes(start, 1)));
    repeat (bz_tb_io_pkg::io_rnd(16)) @(posedge clk);
  end
endtask

task automatic test_io_wrap_sizes();
  logic [39:0] lines[6];
  logic [511:0] image[6];
  wait_home_ready();
  for (int size = 0; size <= 5; size++) begin
    lines[size] = line_of_slice(2400 + size);
    image[size] = mem_line(lines[size]);
  end
  wrap_legal_bursts(lines, image);
  wrap_rejected_bursts(lines, image);
  for (int size = 0; size <= 5; size++) begin
    op(8 + size, CMD_RD_SHARED, lines[size]);
    expect_value(8 + size, image[size], $sformatf("agent read after the wraps of %0d-byte beats", 1 << size));
  end

  random_traffic(8, 40, 10, 0, 2440);
  u_io.rready_pct = 70;
  u_io.bready_pct = 70;
  u_io.w_gap_pct  = 20;
  wrap_mixed_stream(240, 8, 2440);
  io_wait_all(60000);
  wait_idle(300000);
endtask

// The name is checked before any draw from the shared random source, because a draw here
// would shift the stimulus of every test of the other groups.
task automatic run_test_wrap(string name, output bit found);
  found = name inside {"io_wrap_sizes"};
  if (!found) return;
  bz_tb_io_pkg::io_seed(longint'(rnd(32'h7fff_ffff)) + 1);
  case (name)
    "io_wrap_sizes": test_io_wrap_sizes();
    default: ;
  endcase
endtask
