// atomic helpers
typedef struct {
  int          aop;
  bit          wide;
  logic [63:0] old;
  logic [63:0] operand;
  logic [63:0] compare;
  logic [63:0] result;
} atomic_vector_t;

function automatic int atomic_arg(int aop, bit wide, int offset);
  return aop | (int'(wide) << 3) | (offset << 4);
endfunction

function automatic void push_atomic(int a, logic [39:0] la, int aop, bit wide, int offset,
                                    logic [63:0] operand, logic [63:0] compare = '0);
  cmd_t cmd;
  cmd.op      = CMD_ATOMIC;
  cmd.la      = la;
  cmd.arg     = atomic_arg(aop, wide, offset);
  cmd.operand = operand;
  cmd.compare = compare;
  cmd_q[a].push_back(cmd);
endfunction

// memory contents of a line that no request has touched yet
function automatic void preload(logic [39:0] la, logic [511:0] value);
  mem[la] = value;
  bz_tb_sb_pkg::sb_mem_write(la, value);
endfunction

// byte placement written out here, apart from the scoreboard's
function automatic logic [511:0] put_bytes(logic [511:0] line, int offset, int bytes, logic [63:0] value);
  for (int b = 0; b < bytes; b++) line[8*(offset+b)+:8] = value[8*b+:8];
  return line;
endfunction

function automatic logic [63:0] get_bytes(logic [511:0] line, int offset, int bytes);
  logic [63:0] value;
  value = '0;
  for (int b = 0; b < bytes; b++) value[8*b+:8] = line[8*(offset+b)+:8];
  return value;
endfunction

// memory check that names the first differing word
function automatic void expect_line(logic [39:0] la, logic [511:0] value, string what);
  logic [511:0] held;
  held = mem_line(la);
  for (int w = 0; w < 8; w++) begin
    if (held[64*w+:64] !== value[64*w+:64]) begin
      tb_error($sformatf("%s: memory holds %h in bytes %0d to %0d of %h, expected %h", what, held[64*w+:64], 8 * w,
                         8 * w + 7, la, value[64*w+:64]));
      return;
    end
  end
endfunction

function automatic int atomic_result_index(int a, logic [39:0] la);
  for (int i = result_q[a].size() - 1; i >= 0; i--)
  if (result_q[a][i].op == CMD_ATOMIC && result_q[a][i].la == la) return i;
  return -1;
endfunction

function automatic void expect_atomic(int a, logic [39:0] la, logic [63:0] old, string what);
  int i;
  result_t r;
  i = atomic_result_index(a, la);
  if (i < 0) begin
    tb_error($sformatf("%s: agent %0d has no Atomic result for %h", what, a, la));
    return;
  end
  r = result_q[a][i];
  if (!r.data || r.err || r.value[63:0] !== old || r.grant != `BZ_GRANT_COPY)
    tb_error($sformatf("%s: agent %0d Atomic on %h got data %0d err %0d state %0d old %h, expected %h", what, a,
                       la, r.data, r.err, r.grant, r.value[63:0], old));
endfunction

function automatic void expect_atomic_refused(int a, logic [39:0] la, string what);
  int i;
  i = atomic_result_index(a, la);
  if (i < 0) tb_error($sformatf("%s: agent %0d has no Atomic result for %h", what, a, la));
  else if (result_q[a][i].data || !result_q[a][i].err)
    tb_error($sformatf("%s: agent %0d got data %0d err %0d, expected Comp with err = 1", what, a,
                       result_q[a][i].data, result_q[a][i].err));
endfunction

// memory writes and snoops of one line
int     atomic_writes[logic [39:0]];
longint atomic_data_seen;

always @(posedge clk) begin
  if (rst_n && m_axi_awvalid && m_axi_awready)
    atomic_writes[m_axi_awaddr[`BZ_PA_W-1:`BZ_OFF_W]] = atomic_writes.exists(m_axi_awaddr[`BZ_PA_W-1:`BZ_OFF_W]) ?
        atomic_writes[m_axi_awaddr[`BZ_PA_W-1:`BZ_OFF_W]] + 1 : 1;
  if (rst_n && s_dat_valid && s_dat_flit[`BZ_DAT_OP] == `BZ_DAT_ATOMIC_DATA) atomic_data_seen++;
end

function automatic int writes_of(logic [39:0] la);
  return atomic_writes.exists(la) ? atomic_writes[la] : 0;
endfunction

// operations, sizes and offsets
function automatic atomic_vector_t avec(int aop, bit wide, logic [63:0] old, logic [63:0] operand,
                                        logic [63:0] compare, logic [63:0] result);
  atomic_vector_t v;
  v.aop     = aop;
  v.wide    = wide;
  v.old     = old;
  v.operand = operand;
  v.compare = compare;
  v.result  = result;
  return v;
endfunction

task automatic test_atomic_ops();
  atomic_vector_t vectors[$];
  int offsets32[7] = '{0, 4, 12, 28, 32, 44, 60};
  int offsets64[6] = '{0, 8, 24, 32, 48, 56};
  logic [39:0] lines[$];
  logic [511:0] after[$];
  int offsets[$];
  int n32;
  int n64;

  // 32-bit operands carry junk in bits [63:32] and [127:96], which must be ignored
  vectors.push_back(avec(0, 0, 64'hffff_ffff, 64'ha5a5_a5a5_0000_0001, 0, 64'h0000_0000));
  vectors.push_back(avec(0, 0, 64'h7fff_ffff, 64'ha5a5_a5a5_0000_0001, 0, 64'h8000_0000));
  vectors.push_back(avec(0, 0, 64'h1234_5678, 64'ha5a5_a5a5_f000_0000, 0, 64'h0234_5678));
  vectors.push_back(avec(1, 0, 64'h8000_0000, 64'ha5a5_a5a5_7fff_ffff, 0, 64'h8000_0000));
  vectors.push_back(avec(1, 0, 64'h0000_0001, 64'ha5a5_a5a5_ffff_ffff, 0, 64'hffff_ffff));
  vectors.push_back(avec(1, 0, 64'h0000_0005, 64'ha5a5_a5a5_0000_0005, 0, 64'h0000_0005));
  vectors.push_back(avec(2, 0, 64'h8000_0000, 64'ha5a5_a5a5_7fff_ffff, 0, 64'h7fff_ffff));
  vectors.push_back(avec(2, 0, 64'hffff_ffff, 64'ha5a5_a5a5_0000_0000, 0, 64'h0000_0000));
  vectors.push_back(avec(3, 0, 64'h8000_0000, 64'ha5a5_a5a5_7fff_ffff, 0, 64'h7fff_ffff));
  vectors.push_back(avec(3, 0, 64'h0000_0000, 64'ha5a5_a5a5_ffff_ffff, 0, 64'h0000_0000));
  vectors.push_back(avec(4, 0, 64'h7fff_ffff, 64'ha5a5_a5a5_8000_0000, 0, 64'h8000_0000));
  vectors.push_back(avec(4, 0, 64'hffff_ffff, 64'ha5a5_a5a5_0000_0001, 0, 64'hffff_ffff));
  vectors.push_back(avec(5, 0, 64'hdead_beef, 64'ha5a5_a5a5_0102_0304, 0, 64'h0102_0304));
  vectors.push_back(avec(6, 0, 64'hcafe_f00d, 64'ha5a5_a5a5_1122_3344, 64'h5a5a_5a5a_cafe_f00d, 64'h1122_3344));
  vectors.push_back(avec(6, 0, 64'hcafe_f00d, 64'ha5a5_a5a5_1122_3344, 64'h5a5a_5a5a_cafe_f00c, 64'hcafe_f00d));
  n32 = vectors.size();
  vectors.push_back(avec(0, 1, 64'hffff_ffff_ffff_ffff, 64'h2, 0, 64'h0000_0000_0000_0001));
  vectors.push_back(avec(0, 1, 64'h0000_0000_ffff_ffff, 64'h1, 0, 64'h0000_0001_0000_0000));
  vectors.push_back(avec(0, 1, 64'h7fff_ffff_ffff_ffff, 64'h1, 0, 64'h8000_0000_0000_0000));
  vectors.push_back(avec(1, 1, 64'h8000_0000_0000_0000, 64'h7fff_ffff_ffff_ffff, 0, 64'h8000_0000_0000_0000));
  vectors.push_back(avec(1, 1, 64'h0000_0000_8000_0000, 64'h1, 0, 64'h0000_0000_0000_0001));
  vectors.push_back(avec(2, 1, 64'hffff_ffff_ffff_ffff, 64'h0, 0, 64'h0000_0000_0000_0000));
  vectors.push_back(avec(2, 1, 64'h0000_0000_8000_0000, 64'hffff_ffff_0000_0000, 0, 64'h0000_0000_8000_0000));
  vectors.push_back(avec(3, 1, 64'h8000_0000_0000_0000, 64'h7fff_ffff_ffff_ffff, 0, 64'h7fff_ffff_ffff_ffff));
  vectors.push_back(avec(3, 1, 64'h0000_0001_0000_0000, 64'h0000_0000_ffff_ffff, 0, 64'h0000_0000_ffff_ffff));
  vectors.push_back(avec(4, 1, 64'h0000_0001_0000_0000, 64'h0000_0000_ffff_ffff, 0, 64'h0000_0001_0000_0000));
  vectors.push_back(avec(4, 1, 64'hffff_ffff_ffff_ffff, 64'h0, 0, 64'hffff_ffff_ffff_ffff));
  vectors.push_back(avec(5, 1, 64'h0123_4567_89ab_cdef, 64'hfedc_ba98_7654_3210, 0, 64'hfedc_ba98_7654_3210));
  vectors.push_back(avec(6, 1, 64'h1122_3344_5566_7788, 64'h99aa_bbcc_ddee_ff00, 64'h1122_3344_5566_7788,
                         64'h99aa_bbcc_ddee_ff00));
  vectors.push_back(avec(6, 1, 64'h1122_3344_5566_7788, 64'h99aa_bbcc_ddee_ff00, 64'h0022_3344_5566_7788,
                         64'h1122_3344_5566_7788));
  vectors.push_back(avec(6, 1, 64'h1122_3344_5566_7788, 64'h99aa_bbcc_ddee_ff00, 64'h1122_3344_5566_7789,
                         64'h1122_3344_5566_7788));
  n64 = vectors.size() - n32;

  // the scoreboard's arithmetic against the vectors
  foreach (vectors[i]) begin
    logic [63:0] value;
    value = bz_tb_sb_pkg::sb_atomic_value(3'(vectors[i].aop), vectors[i].wide, vectors[i].old, vectors[i].operand,
                                          vectors[i].compare);
    if (value !== vectors[i].result)
      tb_error($sformatf("scoreboard computes %h for vector %0d, expected %h", value, i, vectors[i].result));
  end

  wait_home_ready();

  // each vector on its own line, at several offsets, all agents at once
  foreach (vectors[i]) begin
    logic [39:0] la;
    logic [511:0] line;
    int offset;
    int bytes;
    la     = line_of_slice(1536 + longint'(i));
    offset = vectors[i].wide ? offsets64[(i - n32) % 6] : offsets32[i % 7];
    bytes  = vectors[i].wide ? 8 : 4;
    line   = put_bytes(bz_tb_sb_pkg::sb_mem_init(la), offset, bytes, vectors[i].old);
    preload(la, line);
    lines.push_back(la);
    offsets.push_back(offset);
    after.push_back(put_bytes(line, offset, bytes, vectors[i].result));
    push_atomic(i % N, la, vectors[i].aop, vectors[i].wide, offset, vectors[i].operand, vectors[i].compare);
  end
  wait_idle(100000);

  foreach (vectors[i]) begin
    string what;
    what = $sformatf("aop %0d %0d-bit at offset %0d", vectors[i].aop, vectors[i].wide ? 64 : 32, offsets[i]);
    expect_atomic(i % N, lines[i], vectors[i].old, what);
    expect_line(lines[i], after[i], what);
    if (writes_of(lines[i]) != 1)
      tb_error($sformatf("%s: %0d memory writes of the line, expected 1", what, writes_of(lines[i])));
    push((i + 32) % N, CMD_RD_SHARED, lines[i]);
  end
  wait_idle(100000);

  // the line is Invalid after the atomic, so the read gets it in E
  foreach (vectors[i]) begin
    expect_grant((i + 32) % N, `BZ_GRANT_E, $sformatf("ReadShared after atomic vector %0d", i));
    expect_value((i + 32) % N, after[i], $sformatf("ReadShared after atomic vector %0d", i));
  end
  $display("atomic operations: %0d vectors of 32 bits and %0d of 64 bits", n32, n64);
endtask

// line states at the atomic's lookup
task automatic atomic_on_state(logic [39:0] la, int requester, int snoops, string what,
                               int holders[$] = '{}, logic [63:0] operand = 64'h0000_0100_0000_0011);
  logic [511:0] prior;
  logic [511:0] updated;
  logic [63:0] old;
  prior = last_value.exists(la) ? last_value[la] : mem_line(la);
  old = get_bytes(prior, 16, 8);
  updated = put_bytes(prior, 16, 8, old + operand);
  push_atomic(requester, la, 0, 1, 16, operand);
  wait_idle();
  expect_atomic(requester, la, old, what);
  expect_line(la, updated, what);
  if (recalls_of(la) != snoops)
    tb_error($sformatf("%s: %0d SnpRecall sent, expected %0d", what, recalls_of(la), snoops));
  expect_state(requester, la, ST_I, what);
  expect_states(holders, la, ST_I, what);
  op(60, CMD_RD_SHARED, la);
  expect_grant(60, `BZ_GRANT_E, {what, ", ReadShared after the atomic"});
  expect_value(60, updated, {what, ", ReadShared after the atomic"});
endtask

task automatic test_atomic_states();
  logic [39:0] la;
  mesh_fixed = 1;
  wait_home_ready();

  la = line_of_slice(1600);
  atomic_on_state(la, 3, 0, "atomic on an invalid line");

  la = line_of_slice(1601);
  op(0, CMD_RD_SHARED, la);
  op(1, CMD_RD_SHARED, la);
  op(1, CMD_EVICT, la);
  atomic_on_state(la, 2, 1, "atomic on SharedPtr {P}", '{0});

  la = line_of_slice(1602);
  op(0, CMD_RD_SHARED, la);
  op(1, CMD_RD_SHARED, la);
  atomic_on_state(la, 2, 2, "atomic on SharedPtr {P, Q}", '{0, 1});

  la = line_of_slice(1603);
  op(0, CMD_RD_SHARED, la);
  op(2, CMD_RD_SHARED, la);
  atomic_on_state(la, 2, 2, "atomic on SharedPtr {P, R}", '{0});

  la = line_of_slice(1604);
  op(2, CMD_RD_SHARED, la);
  op(0, CMD_RD_SHARED, la);
  op(0, CMD_EVICT, la);
  atomic_on_state(la, 2, 1, "atomic on SharedPtr {R}");

  la = line_of_slice(1605);
  op(0, CMD_RD_SHARED, la);
  op(5, CMD_RD_SHARED, la);
  op(9, CMD_RD_SHARED, la);
  atomic_on_state(la, 13, 12, "atomic on SharedCoarse without the requester's group", '{0, 5, 9});

  la = line_of_slice(1606);
  op(4, CMD_RD_SHARED, la);
  op(9, CMD_RD_SHARED, la);
  op(14, CMD_RD_SHARED, la);
  atomic_on_state(la, 9, 12, "atomic on SharedCoarse held by the requester", '{4, 14});

  la = line_of_slice(1607);
  op(4, CMD_RD_SHARED, la);
  op(9, CMD_RD_SHARED, la);
  op(14, CMD_RD_SHARED, la);
  atomic_on_state(la, 5, 12, "atomic on SharedCoarse with the requester's group marked", '{4, 9, 14});

  la = line_of_slice(1608);
  op(0, CMD_RD_UNIQUE, la);
  atomic_on_state(la, 1, 1, "atomic on Unique O in E", '{0});

  la = line_of_slice(1609);
  op(0, CMD_RD_UNIQUE, la);
  op(0, CMD_STORE, la);
  atomic_on_state(la, 1, 1, "atomic on Unique O in M", '{0});

  la = line_of_slice(1610);
  op(3, CMD_RD_SHARED, la);
  atomic_on_state(la, 3, 1, "atomic on Unique R in E");

  la = line_of_slice(1611);
  op(3, CMD_RD_UNIQUE, la);
  op(3, CMD_STORE, la);
  atomic_on_state(la, 3, 1, "atomic on Unique R in M");

  la = line_of_slice(1612);
  op(0, CMD_RD_UNIQUE, la);
  op(0, CMD_STORE, la);
  op(1, CMD_RD_SHARED, la);
  atomic_on_state(la, 2, 2, "atomic on a line shared after a dirty forward", '{0, 1});
endtask

// the atomic meets a victim recall of its line, and a set that is full
task automatic test_atomic_recall();
  int unsigned sets[2] = '{32'h3a1, 32'h3a2};
  int gaps[2] = '{3, 12};
  int unsigned full = 32'h3a5;
  logic [39:0] spare;
  logic [63:0] old;
  int recalled;
  mesh_fixed = 1;
  wait_home_ready();
  foreach (sets[i]) begin
    logic [39:0] victim;
    logic [511:0] value;
    victim = line_in_set(sets[i], 0);
    op(0, CMD_RD_UNIQUE, victim);
    op(0, CMD_STORE, victim);
    value = last_value[victim];
    fill_set_shared(sets[i], 1, 15, 16);
    push(1, CMD_RD_SHARED, line_in_set(sets[i], 16));
    push(2, CMD_WAIT, victim, gaps[i]);
    push_atomic(2, victim, 5, 1, 40, 64'h5151_5151_0000_0000 + 64'(i));
    wait_idle(100000);
    expect_grant(1, `BZ_GRANT_E, "miss needing a victim");
    expect_atomic(2, victim, get_bytes(value, 40, 8), "atomic on a line under recall");
    expect_line(victim, put_bytes(value, 40, 8, 64'h5151_5151_0000_0000 + 64'(i)), "atomic on a line under recall");
    expect_state(0, victim, ST_I, "owner of a victim line");
    if (recalls_of(victim) == 0) tb_error($sformatf("set %h: line %h was not recalled", sets[i], victim));
  end

  // an atomic on an invalid line writes no entry, so it takes no way and recalls nothing
  fill_set_shared(full, 0, 16, 8);
  spare = line_in_set(full, 16);
  old = get_bytes(mem_line(spare), 4, 4);
  push_atomic(50, spare, 0, 0, 4, 64'h7);
  wait_idle(100000);
  expect_atomic(50, spare, old, "atomic on an invalid line of a full set");
  expect_line(spare, put_bytes(mem_line(spare), 4, 4, old + 64'h7), "atomic on an invalid line of a full set");
  recalled = 0;
  for (int k = 0; k < 16; k++) recalled += recalls_of(line_in_set(full, k));
  if (recalled != 0) tb_error($sformatf("atomic on an invalid line of a full set recalled %0d lines", recalled));
endtask

// the atomic and the owner's WriteBack in both home orders
task automatic test_atomic_wb_race();
  logic [39:0] la;
  logic [511:0] value;
  mesh_fixed = 1;
  wait_home_ready();

  la = line_of_slice(1620);
  op(0, CMD_RD_UNIQUE, la);
  op(0, CMD_STORE, la);
  value = last_value[la];
  push_atomic(4, la, 4, 1, 0, 64'hffff_ffff_ffff_fffe);
  push(0, CMD_WAIT, la, 3);
  push(0, CMD_WRITEBACK, la);
  wait_idle();
  expect_atomic(4, la, get_bytes(value, 0, 8), "atomic ahead of a WriteBack");
  expect_no_data(0, 0, "WriteBack behind an atomic");
  expect_line(la, put_bytes(value, 0, 8, get_bytes(value, 0, 8) > 64'hffff_ffff_ffff_fffe ?
                                                get_bytes(value, 0, 8) : 64'hffff_ffff_ffff_fffe),
                "atomic ahead of a WriteBack");
  if (recalls_of(la) != 1) tb_error($sformatf("atomic ahead of a WriteBack sent %0d SnpRecall", recalls_of(la)));

  la = line_of_slice(1621);
  op(0, CMD_RD_UNIQUE, la);
  op(0, CMD_STORE, la);
  value = last_value[la];
  push(0, CMD_WRITEBACK, la);
  push(4, CMD_WAIT, la, 3);
  push_atomic(4, la, 0, 0, 36, 64'h0000_0000_8000_0001);
  wait_idle();
  if (!last_result(0).data || last_result(0).op != CMD_WRITEBACK)
    tb_error("WriteBack ahead of an atomic completed without SendData");
  expect_atomic(4, la, get_bytes(value, 36, 4), "atomic behind a WriteBack");
  expect_line(la, put_bytes(value, 36, 4, get_bytes(value, 36, 4) + 64'h8000_0001),
                "atomic behind a WriteBack");
  if (recalls_of(la) != 0) tb_error($sformatf("atomic behind a WriteBack sent %0d SnpRecall", recalls_of(la)));
endtask

// every agent adds one to a single 64-bit word
task automatic test_atomic_all_agents();
  logic [39:0] la;
  logic [511:0] line;
  logic [63:0] start;
  int order[$];
  bit seen[int];
  mem_lat_min = 20;
  mem_lat_max = 120;
  snoop_delay_max = 10;
  wait_home_ready();
  la = line_of_slice(1640);
  start = 64'h0000_0000_ffff_ffe0;
  line = put_bytes(bz_tb_sb_pkg::sb_mem_init(la), 8, 8, start);
  preload(la, line);
  op(0, CMD_RD_SHARED, la);
  op(1, CMD_RD_SHARED, la);
  op(6, CMD_RD_SHARED, la);
  apb_wr(12'h100, 32'h09);
  for (int a = 0; a < N; a++) push_atomic(a, la, 0, 1, 8, 64'h1);
  wait_idle(200000);
  expect_reg(12'h104, 32'(N), "Atomic accepted counter");

  for (int a = 0; a < N; a++) begin
    int i;
    logic [63:0] old;
    order.push_back(a);
    i = atomic_result_index(a, la);
    if (i < 0 || !result_q[a][i].data || result_q[a][i].err) begin
      tb_error($sformatf("agent %0d did not complete its Atomic", a));
      continue;
    end
    old = result_q[a][i].value[63:0];
    if (old < start || old >= start + 64'(N)) tb_error($sformatf("agent %0d got old value %h", a, old));
    else if (seen.exists(int'(old - start))) tb_error($sformatf("agent %0d got old value %h twice", a, old));
    else seen[int'(old - start)] = 1;
  end
  order.sort() with (result_q[item][atomic_result_index(item, la)].done);
  foreach (order[i]) begin
    logic [63:0] old;
    old = result_q[order[i]][atomic_result_index(order[i], la)].value[63:0];
    if (old != start + 64'(i))
      tb_error($sformatf("result %0d in completion order (agent %0d) has old value %h, expected %h", i, order[i],
                         old, start + 64'(i)));
  end
  expect_line(la, put_bytes(line, 8, 8, start + 64'(N)), "64 atomic adds");
  op(2, CMD_RD_SHARED, la);
  expect_value(2, put_bytes(line, 8, 8, start + 64'(N)), "ReadShared after 64 atomic adds");
endtask

// misaligned atomics and aop 7, with their error log
task automatic perr_expect(int cause, int agent, logic [39:0] la, string what);
  logic [31:0] data;
  apb_rd(12'h030, data);
  if (!data[31] || data[3:0] != cause[3:0] || data[9:4] != agent[5:0])
    tb_error($sformatf("%s: PERR_LOG reads %h, expected cause %0d agent %0d", what, data, cause, agent));
  expect_reg(12'h034, la[31:0], {what, ", PERR_ADDR_LO"});
  expect_reg(12'h038, {24'd0, la[39:32]}, {what, ", PERR_ADDR_HI"});
  apb_rd(12'h040, data);
  if (!data[2]) tb_error($sformatf("%s: INT_STATUS %h without REQ_ERR", what, data));
  apb_wr(12'h030, 32'h0);
  apb_wr(12'h040, 32'h0000_0004);
endtask

task automatic test_atomic_err_request();
  logic [39:0] la;
  logic [39:0] bad;
  logic [511:0] value;
  int offsets[4] = '{2, 4, 60, 33};
  bit sizes[4] = '{0, 1, 1, 0};
  errors_expected = 1;
  wait_home_ready();
  la = line_of_slice(1660);
  value = mem_line(la);
  op(1, CMD_RD_SHARED, la);
  op(2, CMD_RD_SHARED, la);
  apb_wr(12'h030, 32'h0);

  foreach (offsets[i]) begin
    string what;
    what = $sformatf("%0d-bit atomic at offset %0d", sizes[i] ? 64 : 32, offsets[i]);
    push_atomic(3, la, 0, sizes[i], offsets[i], 64'h1);
    wait_idle();
    expect_atomic_refused(3, la, what);
    perr_expect(3, 3, la, what);
  end
  push_atomic(3, la, 7, 1, 8, 64'h1);
  wait_idle();
  expect_atomic_refused(3, la, "aop 7");
  perr_expect(1, 3, la, "aop 7");
  push_atomic(1, la, 7, 0, 0, 64'h1);
  wait_idle();
  expect_atomic_refused(1, la, "aop 7 from a holder");
  perr_expect(1, 1, la, "aop 7 from a holder");
  push_atomic(3, la, 7, 1, 2, 64'h1);
  wait_idle();
  expect_atomic_refused(3, la, "misaligned aop 7");
  perr_expect(1, 3, la, "misaligned aop 7");
  bad = line_other_slice(1660);
  push_atomic(3, bad, 0, 1, 4, 64'h1);
  wait_idle();
  expect_atomic_refused(3, bad, "misaligned atomic for another slice");
  perr_expect(2, 3, bad, "misaligned atomic for another slice");

  // nothing changed: both copies stay, memory keeps its value and no snoop went out
  expect_states('{1, 2}, la, ST_S, "refused atomics");
  expect_line(la, value, "refused atomics");
  if (recalls_of(la) != 0 || writes_of(la) != 0)
    tb_error($sformatf("refused atomics sent %0d SnpRecall and %0d memory writes", recalls_of(la), writes_of(la)));
  op(4, CMD_RD_SHARED, la);
  expect_grant(4, `BZ_GRANT_S, "ReadShared after refused atomics");
  expect_value(4, value, "ReadShared after refused atomics");
  push_atomic(3, la, 0, 1, 8, 64'h1);
  wait_idle();
  expect_atomic(3, la, get_bytes(value, 8, 8), "aligned atomic after refused ones");
endtask

// a failed memory read leaves memory as it was
task automatic test_atomic_err_mem();
  logic [39:0] la;
  logic [39:0] lb;
  logic [511:0] value;
  logic [63:0] old;
  logic [31:0] data;
  result_t r;
  errors_expected = 1;
  wait_home_ready();
  la = line_of_slice(1680);
  lb = line_of_slice(1681);
  value = mem_line(la);
  op(1, CMD_RD_SHARED, la);
  op(2, CMD_RD_SHARED, la);
  apb_wr(12'h030, 32'h0);
  err_line[la] = 1;
  push_atomic(3, la, 5, 1, 0, 64'h1234);
  wait_idle();
  err_line.delete(la);
  r = result_q[3][atomic_result_index(3, la)];
  if (!r.data || !r.err) tb_error($sformatf("atomic with a memory read error got data %0d err %0d", r.data, r.err));
  expect_states('{1, 2}, la, ST_I, "atomic with a memory read error");
  expect_line(la, value, "atomic with a memory read error");
  if (writes_of(la) != 0) tb_error($sformatf("atomic with a memory read error wrote memory %0d times", writes_of(la)));
  apb_rd(12'h030, data);
  if (!data[31] || data[3:0] != 4'd8) tb_error($sformatf("PERR_LOG reads %h after a memory read error", data));
  apb_rd(12'h040, data);
  if (!data[4]) tb_error($sformatf("INT_STATUS %h without MEM_ERR", data));
  op(4, CMD_RD_SHARED, la);
  expect_grant(4, `BZ_GRANT_E, "ReadShared after a failed atomic");
  expect_value(4, value, "ReadShared after a failed atomic");

  old = get_bytes(mem_line(lb), 12, 4);
  err_line[lb] = 1;
  push_atomic(5, lb, 0, 0, 12, 64'h1);
  wait_idle();
  err_line.delete(lb);
  r = result_q[5][atomic_result_index(5, lb)];
  if (!r.data || !r.err) tb_error($sformatf("atomic on an invalid line with a read error got data %0d err %0d", r.data,
                                            r.err));
  push_atomic(5, lb, 0, 0, 12, 64'h1);
  wait_idle();
  expect_atomic(5, lb, old, "atomic after a failed one");
  expect_line(lb, put_bytes(mem_line(lb), 12, 4, old + 64'h1), "atomic after a failed one");
endtask

// reset while atomics are in flight
task automatic test_atomic_reset();
  int waited;
  check_reset_outputs = 1;
  random_traffic(24, 400, 10, 0, 1700);
  atomic_pct = 30;
  wait_home_ready();
  repeat (500) @(posedge clk);
  atomic_data_seen = 0;
  waited = 0;
  while (atomic_data_seen == 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (atomic_data_seen == 0) tb_error("no AtomicData before the reset");
  for (int a = 0; a < N; a++) ops_left[a] = 0;
  reset_domain(3);
  if (home_ready) tb_error("home ready right after reset");
  random_traffic(24, 20, 10, 0, 1700);
  wait_home_ready();
  wait_idle(300000);
endtask

task automatic test_atomic_random(int lines, int ops, int pct, bit few_sets);
  random_traffic(lines, ops, 20, few_sets, 1800);
  atomic_pct = pct;
  wait_home_ready();
  wait_idle(300000);
endtask

task automatic run_test_atomic(string name, output bit found);
  found = 1;
  case (name)
    "atomic_ops": test_atomic_ops();
    "atomic_states": test_atomic_states();
    "atomic_recall": test_atomic_recall();
    "atomic_wb_race": test_atomic_wb_race();
    "atomic_all_agents": test_atomic_all_agents();
    "atomic_err_request": test_atomic_err_request();
    "atomic_err_mem": test_atomic_err_mem();
    "atomic_reset": test_atomic_reset();
    "atomic_rand": test_atomic_random(16, 48, 15, 0);
    "atomic_rand_few_sets": test_atomic_random(48, 48, 10, 1);
    default: found = 0;
  endcase
endtask
