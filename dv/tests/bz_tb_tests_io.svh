// i/o helpers
function automatic logic [511:0] io_pattern(logic [39:0] la, int salt);
  logic [511:0] value;
  for (int word = 0; word < 16; word++)
    value[32*word+:32] = bz_tb_sb_pkg::sb_mix32(la[31:0] ^ 32'(salt * 977 + word) ^ 32'h10c0_ffee);
  return value;
endfunction

function automatic logic [63:0] io_bytes(int first, int count);
  logic [63:0] mask;
  mask = '0;
  for (int b = first; b < first + count && b < 64; b++) mask[b] = 1'b1;
  return mask;
endfunction

function automatic bz_tb_io_pkg::bz_tb_io_txn io_write(int id, logic [39:0] la, logic [511:0] data,
                                                       logic [63:0] strb = '1, int w_hold = 0);
  return u_io.write_burst(4'(id), {la, 6'b0}, 1, 5, bz_tb_io_pkg::BURST_INCR, data, strb, w_hold);
endfunction

function automatic bz_tb_io_pkg::bz_tb_io_txn io_read(int id, logic [39:0] la);
  return u_io.read_burst(4'(id), {la, 6'b0}, 1, 5, bz_tb_io_pkg::BURST_INCR);
endfunction

task automatic io_wait_all(int limit = 20000);
  bit ok;
  u_io.wait_all(ok, limit);
endtask

function automatic void expect_io_read(bz_tb_io_pkg::bz_tb_io_txn t, logic [511:0] value, string what);
  logic [511:0] got;
  logic [511:0] bits;
  if (!t.done) begin
    tb_error($sformatf("%s: %s did not finish", what, t.name()));
    return;
  end
  for (int b = 0; b < 64; b++) bits[8*b+:8] = {8{t.line_mask[b]}};
  got = bz_tb_io_pkg::read_image(t);
  if ((got & bits) != (value & bits))
    tb_error($sformatf("%s: %s returned %h, expected %h", what, t.name(), got[63:0], value[63:0]));
endfunction

function automatic void expect_io_resp(bz_tb_io_pkg::bz_tb_io_txn t, logic [1:0] resp, string what);
  if (!t.done) tb_error($sformatf("%s: %s did not finish", what, t.name()));
  else if (t.resp != resp) tb_error($sformatf("%s: %s answered %0d, expected %0d", what, t.name(), t.resp, resp));
endfunction

// whole-line I/O read issued after every earlier B, so it must see those writes
task automatic expect_io_line(logic [39:0] la, logic [511:0] value, string what, int id = 15);
  bz_tb_io_pkg::bz_tb_io_txn t;
  t = io_read(id, la);
  io_wait_all();
  expect_io_resp(t, `BZ_AXI_RESP_OKAY, what);
  expect_io_read(t, value, what);
endtask

// agent a takes la in M and stores, the value is returned
task automatic io_own_modified(int a, logic [39:0] la, output logic [511:0] value);
  op(a, CMD_RD_UNIQUE, la);
  op(a, CMD_STORE, la);
  value = last_value[la];
endtask

// two ids write two lines in opposite orders
task automatic test_io_crossed_writes();
  logic [39:0] line_a;
  logic [39:0] line_b;
  bz_tb_io_pkg::bz_tb_io_txn writes[$];
  logic [511:0] value;
  wait_home_ready();
  for (int round = 0; round < 6; round++) begin
    line_a = line_of_slice(400 + 2 * round);
    line_b = line_of_slice(401 + 2 * round);
    if (round % 2 == 1) begin
      io_own_modified(round, line_a, value);
      io_own_modified(round + 8, line_b, value);
    end
    writes.delete();
    writes.push_back(io_write(1, line_a, io_pattern(line_a, 10 * round + 1)));
    writes.push_back(io_write(2, line_b, io_pattern(line_b, 10 * round + 2)));
    writes.push_back(io_write(1, line_b, io_pattern(line_b, 10 * round + 3), round < 3 ? '1 : io_bytes(0, 40)));
    writes.push_back(io_write(2, line_a, io_pattern(line_a, 10 * round + 4), round < 3 ? '1 : io_bytes(8, 40)));
    io_wait_all();
    foreach (writes[i]) expect_io_resp(writes[i], `BZ_AXI_RESP_OKAY, "crossed writes");
  end
  for (int round = 0; round < 6; round++) begin
    bz_tb_io_pkg::bz_tb_io_txn reads[2];
    reads[0] = io_read(3, line_of_slice(400 + 2 * round));
    reads[1] = io_read(4, line_of_slice(401 + 2 * round));
    io_wait_all();
    expect_io_resp(reads[0], `BZ_AXI_RESP_OKAY, "read after crossed writes");
    expect_io_resp(reads[1], `BZ_AXI_RESP_OKAY, "read after crossed writes");
  end
endtask

// write data held back while agents keep the data buffer busy
task automatic test_io_write_data_late();
  bz_tb_io_pkg::bz_tb_io_txn writes[$];
  random_traffic(32, 40, 10, 0, 20480);
  store_pct = 80;
  wait_home_ready();
  repeat (300) @(posedge clk);
  for (int i = 0; i < 12; i++) begin
    logic [39:0] la;
    la = line_of_slice(20480 + 3 * i);
    writes.push_back(io_write(i % 4, la, io_pattern(la, i), i % 3 == 0 ? io_bytes(4, 50) : '1, 200 + 40 * i));
  end
  io_wait_all(40000);
  wait_idle(300000);
  foreach (writes[i]) expect_io_resp(writes[i], `BZ_AXI_RESP_OKAY, "late write data");
endtask

// id 1's first write waits behind a held line, and id 2 writes the second line past it
task automatic test_io_two_ids_one_line();
  logic [39:0] held;
  logic [39:0] shared_line;
  logic [511:0] value;
  logic [511:0] expect_line;
  bz_tb_io_pkg::bz_tb_io_txn writes[$];
  bz_tb_io_pkg::bz_tb_io_txn check;
  held        = line_of_slice(440);
  shared_line = line_of_slice(441);
  wait_home_ready();
  io_own_modified(0, held, value);
  snoop_delay_max = 1500;
  push(1, CMD_RD_UNIQUE, held);
  repeat (40) @(posedge clk);
  writes.push_back(io_write(1, held, io_pattern(held, 1)));
  writes.push_back(io_write(1, shared_line, io_pattern(shared_line, 2), io_bytes(0, 32)));
  writes.push_back(io_write(2, shared_line, io_pattern(shared_line, 3), io_bytes(32, 32)));
  io_wait_all(40000);
  wait_idle();
  snoop_delay_max = 0;
  foreach (writes[i]) expect_io_resp(writes[i], `BZ_AXI_RESP_OKAY, "two ids on one line");
  expect_line = bz_tb_io_pkg::merge(io_pattern(shared_line, 2), io_pattern(shared_line, 3), io_bytes(32, 32));
  expect_memory(shared_line, expect_line, "two ids on one line");
  check = io_read(5, shared_line);
  io_wait_all();
  expect_io_read(check, expect_line, "two ids on one line");
endtask

// an agent that sees the flag of an id sees every earlier write of that id
task automatic test_io_visibility_order();
  logic [39:0] flag;
  logic [39:0] data_lines[4];
  logic [511:0] value;
  bit seen;
  wait_home_ready();
  flag = line_of_slice(460);
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 4; i++) begin
      data_lines[i] = line_of_slice(461 + i);
      // modified copies make the data writes slower than the flag write
      io_own_modified(8 + i, data_lines[i], value);
    end
    for (int i = 0; i < 4; i++) void'(io_write(6, data_lines[i], io_pattern(data_lines[i], 100 * round + i)));
    void'(io_write(6, flag, io_pattern(flag, 100 * round + 99)));
    seen = 0;
    for (int poll = 0; poll < 400 && !seen; poll++) begin
      op(20, CMD_RD_ONCE, flag);
      if (last_result(20).value == io_pattern(flag, 100 * round + 99)) seen = 1;
    end
    if (!seen) tb_error("flag write never seen by the polling agent");
    for (int i = 0; i < 4; i++) begin
      op(20, CMD_RD_ONCE, data_lines[i]);
      expect_value(20, io_pattern(data_lines[i], 100 * round + i), "data written before the flag");
    end
    io_wait_all();
  end
endtask

// partial writes merged with an owner's line
task automatic test_io_partial_modified();
  logic [39:0] la;
  logic [511:0] value;
  logic [511:0] expect_line;
  bz_tb_io_pkg::bz_tb_io_txn t;
  mesh_fixed = 1;
  wait_home_ready();

  // owner in M
  la = line_of_slice(480);
  io_own_modified(2, la, value);
  t = io_write(3, la, io_pattern(la, 1), io_bytes(5, 20));
  io_wait_all();
  expect_io_resp(t, `BZ_AXI_RESP_OKAY, "partial write on a modified line");
  expect_line = bz_tb_io_pkg::merge(value, io_pattern(la, 1), io_bytes(5, 20));
  expect_state(2, la, ST_I, "owner after a partial write");
  expect_io_line(la, expect_line, "I/O read after a partial write on a modified line");
  op(4, CMD_RD_SHARED, la);
  expect_grant(4, `BZ_GRANT_E, "read after a partial write");
  expect_value(4, expect_line, "read after a partial write");
  expect_memory(la, expect_line, "partial write on a modified line, after a memory read");

  // owner in E
  la = line_of_slice(481);
  op(2, CMD_RD_UNIQUE, la);
  value = mem_line(la);
  t = io_write(3, la, io_pattern(la, 2), io_bytes(40, 24));
  io_wait_all();
  expect_io_resp(t, `BZ_AXI_RESP_OKAY, "partial write on an exclusive line");
  expect_line = bz_tb_io_pkg::merge(value, io_pattern(la, 2), io_bytes(40, 24));
  expect_state(2, la, ST_I, "exclusive owner after a partial write");
  op(4, CMD_RD_SHARED, la);
  expect_value(4, expect_line, "read after a partial write on an exclusive line");
  expect_io_line(la, expect_line, "I/O read after a partial write on an exclusive line");
  expect_memory(la, expect_line, "partial write on an exclusive line, after a memory read");

  // sharers
  la = line_of_slice(482);
  op(2, CMD_RD_SHARED, la);
  op(5, CMD_RD_SHARED, la);
  op(9, CMD_RD_SHARED, la);
  value = mem_line(la);
  t = io_write(3, la, io_pattern(la, 3), io_bytes(0, 1));
  io_wait_all();
  expect_io_resp(t, `BZ_AXI_RESP_OKAY, "partial write on a shared line");
  expect_line = bz_tb_io_pkg::merge(value, io_pattern(la, 3), io_bytes(0, 1));
  expect_states('{2, 5, 9}, la, ST_I, "sharers after a partial write");
  expect_io_line(la, expect_line, "I/O read after a partial write on a shared line");
  op(4, CMD_RD_ONCE, la);
  expect_value(4, expect_line, "read after a partial write on a shared line");
  expect_memory(la, expect_line, "partial write on a shared line, after a memory read");

  // owner with its write-back in flight
  la = line_of_slice(483);
  io_own_modified(2, la, value);
  req_delay_extra[2] = 60;
  push(2, CMD_WRITEBACK, la);
  repeat (5) @(posedge clk);
  t = io_write(3, la, io_pattern(la, 4), io_bytes(16, 16));
  io_wait_all();
  wait_idle();
  req_delay_extra[2] = 0;
  expect_io_resp(t, `BZ_AXI_RESP_OKAY, "partial write crossing a write-back");
  expect_no_data(2, 0, "WriteBack crossed by a partial write");
  expect_line = bz_tb_io_pkg::merge(value, io_pattern(la, 4), io_bytes(16, 16));
  expect_io_line(la, expect_line, "I/O read after a partial write crossing a write-back");
  op(4, CMD_RD_SHARED, la);
  expect_value(4, expect_line, "read after a partial write crossing a write-back");
  expect_memory(la, expect_line, "partial write crossing a write-back, after a memory read");
endtask

// full write meeting the owner's write-back, dirty data dropped
task automatic test_io_full_wb_race();
  logic [39:0] la;
  logic [511:0] value;
  bz_tb_io_pkg::bz_tb_io_txn t;
  mesh_fixed = 1;
  wait_home_ready();
  for (int i = 0; i < 4; i++) begin
    la = line_of_slice(500 + i);
    io_own_modified(i, la, value);
    req_delay_extra[i] = 20 * i;
    push(i, CMD_WAIT, la, i);
    push(i, CMD_WRITEBACK, la);
    t = io_write(7, la, io_pattern(la, i));
    io_wait_all();
    wait_idle();
    req_delay_extra[i] = 0;
    expect_io_resp(t, `BZ_AXI_RESP_OKAY, "full write racing a write-back");
    expect_memory(la, io_pattern(la, i), "full write racing a write-back");
    op(10 + i, CMD_RD_SHARED, la);
    expect_value(10 + i, io_pattern(la, i), "read after a full write racing a write-back");
  end
endtask

// reads of modified, recalled and written-back lines
task automatic test_io_read_flows();
  logic [39:0] la;
  logic [511:0] value;
  bz_tb_io_pkg::bz_tb_io_txn t;
  int unsigned set;
  mesh_fixed = 1;
  wait_home_ready();

  // invalid and shared lines
  la = line_of_slice(520);
  t = io_read(1, la);
  io_wait_all();
  expect_io_read(t, mem_line(la), "read of an invalid line");
  op(3, CMD_RD_SHARED, la);
  op(4, CMD_RD_SHARED, la);
  t = io_read(1, la);
  io_wait_all();
  expect_io_read(t, mem_line(la), "read of a shared line");
  expect_states('{3, 4}, la, ST_S, "sharers after an I/O read");

  // modified owner keeps its line
  la = line_of_slice(521);
  io_own_modified(5, la, value);
  t = io_read(2, la);
  io_wait_all();
  expect_io_read(t, value, "read of a modified line");
  expect_state(5, la, ST_M, "owner after an I/O read");
  if (u_refmodel.predicted_state(la) != `BZ_ST_UNIQUE) tb_error("filter changed by an I/O read");
  op(5, CMD_STORE, la);
  t = io_read(2, la);
  io_wait_all();
  expect_io_read(t, last_value[la], "second read of a modified line");

  // exclusive owner
  la = line_of_slice(522);
  op(6, CMD_RD_UNIQUE, la);
  t = io_read(2, la);
  io_wait_all();
  expect_io_read(t, mem_line(la), "read of an exclusive line");
  expect_state(6, la, ST_E, "exclusive owner after an I/O read");

  // write-back crossing the copy snoop
  la = line_of_slice(523);
  io_own_modified(7, la, value);
  req_delay_extra[7] = 60;
  push(7, CMD_WRITEBACK, la);
  repeat (5) @(posedge clk);
  t = io_read(2, la);
  io_wait_all();
  wait_idle();
  req_delay_extra[7] = 0;
  expect_io_read(t, value, "read crossing a write-back");
  expect_memory(la, value, "read crossing a write-back");
  op(8, CMD_RD_SHARED, la);
  expect_grant(8, `BZ_GRANT_E, "read after a copy from a write-back buffer");

  // line under recall
  set = 32'h311;
  la  = line_in_set(set, 0);
  io_own_modified(0, la, value);
  fill_set_shared(set, 1, 15, 16);
  // the read is offered once the miss has had time to pick the victim
  push(1, CMD_RD_SHARED, line_in_set(set, 16));
  repeat (16) @(posedge clk);
  t = io_read(3, la);
  io_wait_all();
  wait_idle(100000);
  expect_io_read(t, value, "read of a line under recall");
  if (recalls_of(la) == 0) $display("line %h was not recalled, so the read met the owner", la);
endtask

// narrow, unaligned and wrap bursts
task automatic test_io_bursts();
  logic [39:0] la;
  logic [511:0] image;
  bz_tb_io_pkg::bz_tb_io_txn t;
  int sizes[6] = '{0, 1, 2, 3, 4, 5};
  wait_home_ready();
  la = line_of_slice(540);
  image = mem_line(la);
  foreach (sizes[s]) begin
    int bytes;
    int beats;
    logic [45:0] addr;
    logic [63:0] strobes;
    bytes = 1 << sizes[s];
    beats = 64 / bytes > 8 ? 8 : 64 / bytes;
    addr  = {la, 6'(bytes * s % 64)} + 46'(sizes[s] > 2 ? 1 : 0);
    if (int'(addr[5:0]) + bytes * beats > 64) beats = (64 - int'(addr[5:0])) / bytes;
    if (beats < 1) beats = 1;
    strobes = s % 2 == 0 ? '1 : 64'h5a5a_f0f0_3c3c_ffff;
    t = u_io.write_burst(4'(s), addr, beats - 1, sizes[s], bz_tb_io_pkg::BURST_INCR, io_pattern(la, 700 + s), strobes);
    io_wait_all();
    expect_io_resp(t, `BZ_AXI_RESP_OKAY, $sformatf("narrow write of size %0d", sizes[s]));
    image = bz_tb_io_pkg::merge(image, t.line_data, t.line_mask);
    expect_io_line(la, image, $sformatf("line after a narrow write of size %0d", sizes[s]));
    t = u_io.read_burst(4'(s + 6), addr + 46'(bytes / 2), beats - 1, sizes[s], bz_tb_io_pkg::BURST_INCR);
    io_wait_all();
    expect_io_resp(t, `BZ_AXI_RESP_OKAY, $sformatf("narrow read of size %0d", sizes[s]));
    expect_io_read(t, image, $sformatf("narrow read of size %0d", sizes[s]));
  end

  // wrap bursts inside the line
  for (int w = 0; w < 4; w++) begin
    int size;
    int beats;
    logic [45:0] addr;
    size  = w < 2 ? 4 : 3;
    beats = w < 2 ? 4 : 8;
    addr  = {la, 6'(w * 24 % 64 / (1 << size) * (1 << size))};
    t = u_io.write_burst(4'(w), addr, beats - 1, size, bz_tb_io_pkg::BURST_WRAP, io_pattern(la, 800 + w), '1);
    io_wait_all();
    if (t.bad) begin
      expect_io_resp(t, `BZ_AXI_RESP_SLVERR, "wrap write");
    end else begin
      expect_io_resp(t, `BZ_AXI_RESP_OKAY, "wrap write");
      image = bz_tb_io_pkg::merge(image, t.line_data, t.line_mask);
    end
    expect_io_line(la, image, "line after a wrap write");
    t = u_io.read_burst(4'(w + 8), addr, beats - 1, size, bz_tb_io_pkg::BURST_WRAP);
    io_wait_all();
    if (t.bad) expect_io_resp(t, `BZ_AXI_RESP_SLVERR, "wrap read");
    else expect_io_read(t, image, "wrap read");
  end

  // an agent read from memory comes after every write of the line
  op(0, CMD_RD_ONCE, la);
  expect_value(0, image, "agent read after the bursts");
  expect_memory(la, image, "line after the bursts, after a memory read");
endtask

// every SLVERR case, with good writes of the same ids around them
task automatic test_err_io();
  logic [39:0] la;
  logic [39:0] other;
  logic [511:0] original;
  bz_tb_io_pkg::bz_tb_io_txn bad[$];
  bz_tb_io_pkg::bz_tb_io_txn good[$];
  bz_tb_io_pkg::bz_tb_io_txn failed;
  logic [31:0] status;
  wait_home_ready();
  la     = line_of_slice(560);
  other  = line_other_slice(560);
  original = mem_line(la);
  good.push_back(io_write(1, line_of_slice(561), io_pattern(line_of_slice(561), 1)));
  bad.push_back(u_io.write_burst(1, {la, 6'd0}, 3, 3, bz_tb_io_pkg::BURST_FIXED, io_pattern(la, 2), '1));
  bad.push_back(u_io.write_burst(1, {la, 6'd0}, 0, 6, bz_tb_io_pkg::BURST_INCR, io_pattern(la, 3), '1));
  good.push_back(io_write(1, line_of_slice(562), io_pattern(line_of_slice(562), 4)));
  bad.push_back(u_io.write_burst(2, {la, 6'd48}, 1, 5, bz_tb_io_pkg::BURST_INCR, io_pattern(la, 5), '1));
  bad.push_back(u_io.write_burst(2, {la, 6'd60}, 7, 0, bz_tb_io_pkg::BURST_INCR, io_pattern(la, 6), '1));
  bad.push_back(u_io.write_burst(2, {other, 6'd0}, 1, 5, bz_tb_io_pkg::BURST_INCR, io_pattern(other, 7), '1));
  bad.push_back(u_io.write_burst(3, {la, 6'd0}, 15, 5, bz_tb_io_pkg::BURST_INCR, io_pattern(la, 8), '1));
  bad.push_back(u_io.write_burst(3, {la, 6'd0}, 2, 4, bz_tb_io_pkg::BURST_WRAP, io_pattern(la, 10), '1));
  bad.push_back(u_io.write_burst(3, {la, 6'd4}, 3, 3, bz_tb_io_pkg::BURST_WRAP, io_pattern(la, 11), '1));
  bad.push_back(u_io.write_burst(3, {la, 6'd0}, 3, 5, bz_tb_io_pkg::BURST_WRAP, io_pattern(la, 12), '1));
  good.push_back(io_write(2, line_of_slice(563), io_pattern(line_of_slice(563), 9)));
  bad.push_back(u_io.read_burst(1, {la, 6'd0}, 3, 3, bz_tb_io_pkg::BURST_FIXED));
  bad.push_back(u_io.read_burst(1, {la, 6'd0}, 0, 7, bz_tb_io_pkg::BURST_INCR));
  good.push_back(io_read(1, line_of_slice(561)));
  bad.push_back(u_io.read_burst(2, {la, 6'd32}, 2, 5, bz_tb_io_pkg::BURST_INCR));
  bad.push_back(u_io.read_burst(2, {other, 6'd0}, 1, 5, bz_tb_io_pkg::BURST_INCR));
  bad.push_back(u_io.read_burst(3, {la, 6'd0}, 255, 0, bz_tb_io_pkg::BURST_INCR));
  bad.push_back(u_io.read_burst(3, {la, 6'd2}, 1, 2, bz_tb_io_pkg::BURST_WRAP));
  bad.push_back(u_io.read_burst(3, {la, 6'd32}, 1, 6, bz_tb_io_pkg::BURST_WRAP));
  bad.push_back(u_io.read_burst(3, {la, 6'd0}, 15, 3, bz_tb_io_pkg::BURST_WRAP));
  good.push_back(io_read(2, line_of_slice(562)));
  io_wait_all();
  foreach (bad[i]) begin
    if (!bad[i].bad) tb_error($sformatf("%s is not a bad burst", bad[i].name()));
    expect_io_resp(bad[i], `BZ_AXI_RESP_SLVERR, "bad burst");
  end
  foreach (good[i]) expect_io_resp(good[i], `BZ_AXI_RESP_OKAY, "good burst beside bad ones");
  expect_memory(la, original, "bad writes have no effect");
  if (mem_writes != 3) tb_error($sformatf("%0d memory writes, expected 3 for the good writes", mem_writes));

  // the first bad burst is logged with its line
  apb_rd(12'h040, status);
  if (!status[5]) tb_error($sformatf("INT_STATUS %h without IO_ERR after bad bursts", status));
  apb_rd(12'h030, status);
  if (status != (perr_value(7, 0, 0) | 32'h4000_0000))
    tb_error($sformatf("PERR_LOG %h, expected cause 7 of a bad burst with agent 0, HID 0 and OVERFLOW", status));
  expect_reg(12'h034, la[31:0], "line of the first bad burst");
  expect_reg(12'h038, {24'd0, la[39:32]}, "line of the first bad burst, PERR_ADDR_HI");

  // a failed memory read answers every beat with SLVERR
  err_line[line_of_slice(564)] = 1;
  failed = io_read(4, line_of_slice(564));
  failed.resp_any = 1;
  io_wait_all();
  expect_io_resp(failed, `BZ_AXI_RESP_SLVERR, "read with a memory read error");
  foreach (failed.rresp[n])
    if (failed.rresp[n] != `BZ_AXI_RESP_SLVERR) tb_error($sformatf("memory read error: beat %0d answered %0d", n, failed.rresp[n]));
  apb_rd(12'h040, status);
  if (!status[4]) tb_error($sformatf("INT_STATUS %h without MEM_ERR after a failed I/O read", status));
endtask

// responses held back for long stretches while agents keep working
task automatic test_io_stalls();
  bz_tb_io_pkg::bz_tb_io_txn issued[$];
  random_traffic(24, 30, 10, 0, 24576);
  wait_home_ready();
  u_io.b_stall_until = cycle + 15000;
  u_io.r_stall_until = cycle + 15000;
  for (int i = 0; i < 24; i++) begin
    logic [39:0] la;
    la = line_of_slice(24576 + (i % 12));
    if (i % 2 == 0) issued.push_back(io_write(i % 5, la, io_pattern(la, i), i % 4 == 0 ? io_bytes(i, 17) : '1));
    else issued.push_back(io_read(i % 3, la));
  end
  wait_idle(300000);
  if (cycle >= u_io.b_stall_until)
    tb_error("agent traffic did not finish while the I/O master held BREADY and RREADY low");
  u_io.bready_pct = 10;
  u_io.rready_pct = 10;
  io_wait_all(60000);
  u_io.bready_pct = 100;
  u_io.rready_pct = 100;
  foreach (issued[i]) expect_io_resp(issued[i], `BZ_AXI_RESP_OKAY, "stalled responses");
endtask

// reset with I/O traffic in flight, then an access in the first cycle after it
task automatic test_io_reset_mid_traffic();
  bz_tb_io_pkg::bz_tb_io_txn t;
  bit ok;
  check_reset_outputs = 1;
  random_traffic(24, 400, 10, 0, 28672);
  wait_home_ready();
  u_io.w_gap_pct = 30;
  for (int i = 0; i < 40; i++) begin
    logic [39:0] la;
    la = line_of_slice(28672 + (i % 16));
    if (i % 3 == 0) void'(io_read(i % 4, la));
    else void'(io_write(i % 4, la, io_pattern(la, i), i % 2 == 0 ? io_bytes(3, 30) : '1));
  end
  repeat (600) @(posedge clk);
  if (u_io.idle()) tb_error("I/O traffic ended before the reset");
  for (int a = 0; a < N; a++) ops_left[a] = 0;
  reset_domain(3);
  u_io.w_gap_pct = 0;
  t = io_read(5, line_of_slice(28672));
  random_traffic(24, 10, 10, 0, 28672);
  wait_home_ready();
  u_io.wait_txn(t, ok, 5000);
  expect_io_resp(t, `BZ_AXI_RESP_OKAY, "read offered in the first cycle after reset");
  for (int i = 0; i < 16; i++) begin
    logic [39:0] la;
    la = line_of_slice(28672 + i);
    if (i % 2 == 0) void'(io_write(i % 4, la, io_pattern(la, 1000 + i)));
    else void'(io_read(i % 4, la));
  end
  io_wait_all(40000);
  wait_idle(300000);
endtask

// random I/O traffic on the agents' lines
task automatic io_random_stream(int count, int lines, longint base, int partial_pct);
  for (int i = 0; i < count; i++) begin
    logic [39:0] la;
    int pick;
    int id;
    la   = line_of_slice(base + longint'(bz_tb_io_pkg::io_rnd(lines)));
    pick = int'(bz_tb_io_pkg::io_rnd(100));
    id   = int'(bz_tb_io_pkg::io_rnd(6));
    while (u_io.outstanding() >= 12) @(posedge clk);
    if (pick < 40) begin
      void'(io_read(id, la));
    end else if (pick < 55) begin
      int size;
      int offset;
      size   = int'(bz_tb_io_pkg::io_rnd(6));
      offset = int'(bz_tb_io_pkg::io_rnd(64)) / (1 << size) * (1 << size);
      void'(u_io.read_burst(4'(id), {la, 6'(offset)}, (64 - offset) / (1 << size) > 4 ? 3 :
                            (64 - offset) / (1 << size) - 1, size, bz_tb_io_pkg::BURST_INCR));
    end else if (pick < 55 + partial_pct) begin
      logic [63:0] strobes;
      strobes = {bz_tb_sb_pkg::sb_mix32(32'(i) ^ 32'h5eed), bz_tb_sb_pkg::sb_mix32(32'(i) ^ 32'hfeed)};
      if (strobes == '0 || strobes == '1) strobes = io_bytes(i % 60, 3);
      void'(io_write(id, la, io_pattern(la, 5000 + i), strobes));
    end else begin
      void'(io_write(id, la, io_pattern(la, 5000 + i)));
    end
    repeat (bz_tb_io_pkg::io_rnd(20)) @(posedge clk);
  end
endtask

task automatic test_rnd_io_mix();
  random_traffic(16, 48, 10, 0, 32768);
  u_io.bready_pct = 70;
  u_io.rready_pct = 70;
  u_io.w_gap_pct  = 20;
  wait_home_ready();
  io_random_stream(300, 16, 32768, 30);
  io_wait_all(60000);
  wait_idle(300000);
endtask

// the same mix with atomics from the agents
task automatic test_rnd_io_atomic_mix();
  atomic_pct = 10;
  test_rnd_io_mix();
  atomic_pct = 0;
endtask

// bandwidth over a long stream of whole-line bursts
task automatic test_io_bandwidth();
  longint start;
  longint write_cycles;
  longint read_cycles;
  int lines;
  lines = 512;
  wait_home_ready();
  start = cycle;
  for (int i = 0; i < lines; i++) begin
    logic [39:0] la;
    la = line_of_slice(36864 + i);
    while (u_io.outstanding() >= 16) @(posedge clk);
    void'(io_write(i % 16, la, io_pattern(la, i)));
  end
  io_wait_all(200000);
  write_cycles = cycle - start;
  start = cycle;
  for (int i = 0; i < lines; i++) begin
    while (u_io.outstanding() >= 16) @(posedge clk);
    void'(io_read(i % 16, line_of_slice(36864 + i)));
  end
  io_wait_all(200000);
  read_cycles = cycle - start;
  $display("I/O write bandwidth %0.3f lines per cycle (%0.1f bytes per cycle), %0d lines in %0d cycles",
           real'(lines) / real'(write_cycles), 64.0 * real'(lines) / real'(write_cycles), lines, write_cycles);
  $display("I/O read bandwidth %0.3f lines per cycle (%0.1f bytes per cycle), %0d lines in %0d cycles",
           real'(lines) / real'(read_cycles), 64.0 * real'(lines) / real'(read_cycles), lines, read_cycles);
endtask

task automatic run_test_io(string name, output bit found);
  found = 1;
  bz_tb_io_pkg::io_seed(longint'(rnd(32'h7fff_ffff)) + 1);
  case (name)
    "dr12_io_crossed_writes": test_io_crossed_writes();
    "dr15_io_write_data_late": test_io_write_data_late();
    "io_two_ids_one_line": test_io_two_ids_one_line();
    "io_visibility_order": test_io_visibility_order();
    "cc_io_partial_modified": test_io_partial_modified();
    "io_full_wb_race": test_io_full_wb_race();
    "io_read_flows": test_io_read_flows();
    "io_bursts": test_io_bursts();
    "err_io": test_err_io();
    "io_stalls": test_io_stalls();
    "io_reset_mid_traffic": test_io_reset_mid_traffic();
    "io_reset_mid_traffic_302": test_io_reset_mid_traffic();
    "io_reset_mid_traffic_1209": test_io_reset_mid_traffic();
    "rnd_io_mix": test_rnd_io_mix();
    "rnd_io_mix_201": test_rnd_io_mix();
    "rnd_io_mix_301": test_rnd_io_mix();
    "rnd_io_mix_302": test_rnd_io_mix();
    "rnd_io_mix_1006": test_rnd_io_mix();
    "rnd_io_mix_2016": test_rnd_io_mix();
    "rnd_io_atomic_mix": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_104": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_1111": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_1120": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_1123": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_1131": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_1133": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_2003": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_2005": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_2016": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_2019": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_2020": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_2022": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_2026": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_2027": test_rnd_io_atomic_mix();
    "rnd_io_atomic_mix_2029": test_rnd_io_atomic_mix();
    "io_bandwidth": test_io_bandwidth();
    default: found = 0;
  endcase
endtask
