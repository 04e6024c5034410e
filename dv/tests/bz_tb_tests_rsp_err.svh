// lines of this group start here
localparam longint RSP_ERR_BASE = 64'h4_8000;
localparam int     RSP_CH = 1;

// SendData, AtomicData and atomic result of one agent at the ports
int           order_agent = -1;
longint       order_send_at;
longint       order_data_at;
longint       order_result_at;
int           order_send_hid;
int           order_data_hid;
int           order_result_hid;
int           order_results;
bit           order_result_err;
logic [255:0] order_result_data;

function automatic void order_watch(int a);
  order_agent       = a;
  order_send_at     = -1;
  order_data_at     = -1;
  order_result_at   = -1;
  order_send_hid    = -1;
  order_data_hid    = -1;
  order_result_hid  = -1;
  order_results     = 0;
  order_result_err  = 0;
  order_result_data = '0;
endfunction

always @(posedge clk) begin
  if (rst_n && order_agent >= 0) begin
    if (m_rsp_valid && m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_SEND_DATA && int'(m_rsp_flit[`BZ_RSP_NODE]) == order_agent) begin
      order_send_at  = cycle;
      order_send_hid = int'(m_rsp_flit[`BZ_RSP_HID]);
    end
    if (s_dat_valid && s_dat_flit[`BZ_DAT_OP] == `BZ_DAT_ATOMIC_DATA && int'(s_dat_flit[`BZ_DAT_NODE]) == order_agent) begin
      order_data_at  = cycle;
      order_data_hid = int'(s_dat_flit[`BZ_DAT_HID]);
    end
    if (m_dat_valid && m_dat_flit[`BZ_DAT_OP] == `BZ_DAT_COMP_DATA && int'(m_dat_flit[`BZ_DAT_NODE]) == order_agent) begin
      order_results++;
      order_result_at   = cycle;
      order_result_hid  = int'(m_dat_flit[`BZ_DAT_HID]);
      order_result_err  = m_dat_flit[`BZ_DAT_ERR];
      order_result_data = m_dat_flit[`BZ_DAT_DATA];
    end
  end
end

// CompData beats from the home to one agent
int           beat_agent = -1;
bit           beat_seen[2];
bit           beat_err[2];
logic [255:0] beat_data[2];

function automatic void beat_watch(int a);
  beat_agent = a;
  foreach (beat_seen[b]) begin
    beat_seen[b] = 0;
    beat_err[b]  = 0;
    beat_data[b] = '0;
  end
endfunction

always @(posedge clk) begin
  if (rst_n && m_dat_valid && m_dat_flit[`BZ_DAT_OP] == `BZ_DAT_COMP_DATA && int'(m_dat_flit[`BZ_DAT_NODE]) == beat_agent &&
      m_dat_flit[`BZ_DAT_HID] != `BZ_HID_SYNC) begin
    beat_seen[m_dat_flit[`BZ_DAT_BEAT]] = 1;
    beat_err[m_dat_flit[`BZ_DAT_BEAT]]  = m_dat_flit[`BZ_DAT_ERR];
    beat_data[m_dat_flit[`BZ_DAT_BEAT]] = m_dat_flit[`BZ_DAT_DATA];
  end
end

// a beat read without error carries the memory's data
function automatic void expect_beats(logic [39:0] la, bit err0, bit err1, string what);
  logic [511:0] line;
  line = mem_line(la);
  if (!beat_seen[0] || !beat_seen[1]) begin
    tb_error($sformatf("%s: agent %0d got CompData beats %0d%0d, expected both", what, beat_agent, beat_seen[1],
                       beat_seen[0]));
    return;
  end
  if (beat_err[0] != err0 || beat_err[1] != err1)
    tb_error($sformatf("%s: agent %0d got CompData err %0d on beat 0 and %0d on beat 1, expected %0d and %0d", what,
                       beat_agent, beat_err[0], beat_err[1], err0, err1));
  if (!err0 && beat_data[0] !== line[255:0])
    tb_error($sformatf("%s: beat 0 carries %h, memory holds %h", what, beat_data[0][63:0], line[63:0]));
endfunction

// latest request flit of one agent at the home port
task automatic wait_request_at_home(int a, int limit = 5000);
  int waited;
  waited = 0;
  @(negedge clk);
  while (!(s_req_valid && int'(s_req_flit[`BZ_REQ_SRC]) == a)) begin
    @(negedge clk);
    waited++;
    if (waited > limit) begin
      tb_error($sformatf("no request of agent %0d reached the home within %0d cycles", a, limit));
      finish_test();
    end
  end
endtask

// The request is sampled at edge E and rst_n is sampled low at edge E + delay only.
task automatic reset_one_edge_after_request(int a, int delay);
  wait_request_at_home(a);
  @(posedge clk);
  repeat (delay - 1) @(posedge clk);
  $display("[%0d] reset sampled low at one edge, %0d edges after the request of agent %0d", cycle + 1, delay, a);
  reset_domain(1);
endtask

// The home spends the RSP credits it holds on the Credit responses of single reads and gets no
// new ones. Each read takes exactly one RSP flit, so the last one still completes.
task automatic spend_rsp_credits(int first_agent, longint base);
  int reads;
  u_mesh.out_credit_limit[RSP_CH] = 0;
  reads = 0;
  while (u_mesh.home_held[RSP_CH] > 0 && reads < 20) begin
    op(first_agent + reads, CMD_RD_SHARED, line_of_slice(base + longint'(reads)));
    reads++;
  end
  $display("[%0d] home holds %0d RSP credits after %0d reads", cycle, u_mesh.home_held[RSP_CH], reads);
  if (u_mesh.home_held[RSP_CH] != 0) tb_error($sformatf("home still holds %0d RSP credits", u_mesh.home_held[RSP_CH]));
endtask

function automatic void expect_atomic_failed(int a, logic [39:0] la, logic [511:0] value, string what);
  int i;
  i = atomic_result_index(a, la);
  if (i < 0) tb_error($sformatf("%s: agent %0d has no Atomic result for %h", what, a, la));
  else if (!result_q[a][i].data || !result_q[a][i].err)
    tb_error($sformatf("%s: agent %0d got data %0d err %0d, expected CompData with err = 1", what, a,
                       result_q[a][i].data, result_q[a][i].err));
  expect_line(la, value, what);
endfunction

// Eight atomics reach the home in consecutive cycles, agent 20's last, and its memory read fails on
// both beats. The atomic unit has four operand slots, so agent 20's SendData can leave after its
// read has failed. Its CompData must still follow its AtomicData and carry its own HID.
task automatic test_atomic_read_err_order();
  logic [39:0] lines[8];
  logic [511:0] prior[8];
  logic [63:0] operand;
  logic [63:0] old;
  errors_expected = 1;
  mesh_fixed = 1;
  mem_lat_min = 20;
  mem_lat_max = 60;
  wait_home_ready();

  for (int round = 0; round < 8; round++) begin
    int writes_before;
    for (int i = 0; i < 8; i++) begin
      lines[i]  = line_of_slice(RSP_ERR_BASE + 8 * round + i);
      prior[i] = mem_line(lines[i]);
      push(20 + i, CMD_WAIT, lines[i], 8 - i);
      push_atomic(20 + i, lines[i], `BZ_AOP_ADD, 1, 8, 64'h0000_0001_0000_0000 + 64'(16 * round + i + 1));
    end
    err_line[lines[0]] = 1;
    writes_before = writes_of(lines[0]);
    order_watch(20);
    wait_idle();
    err_line.delete(lines[0]);

    $display("round %0d: agent 20 SendData HID %0d at %0d, AtomicData HID %0d at %0d, CompData HID %0d err %0d at %0d",
             round, order_send_hid, order_send_at, order_data_hid, order_data_at, order_result_hid, order_result_err,
             order_result_at);
    if (order_send_at < 0 || order_data_at < 0 || order_results != 1) begin
      tb_error($sformatf("round %0d: agent 20 saw SendData %0d, AtomicData %0d and %0d CompData, expected one of each",
                         round, order_send_at >= 0, order_data_at >= 0, order_results));
    end else begin
      if (order_result_at <= order_data_at)
        tb_error($sformatf("round %0d: CompData of the failed atomic at cycle %0d, its AtomicData at %0d", round,
                           order_result_at, order_data_at));
      if (order_result_hid != order_send_hid)
        tb_error($sformatf("round %0d: CompData of the failed atomic carries HID %0d, its SendData HID %0d", round,
                           order_result_hid, order_send_hid));
      if (!order_result_err || order_result_data != '0)
        tb_error($sformatf("round %0d: CompData of the failed atomic with err %0d data %h, expected err 1 and zero",
                           round, order_result_err, order_result_data[63:0]));
    end
    expect_atomic_failed(20, lines[0], prior[0], $sformatf("round %0d, failed atomic", round));
    if (writes_of(lines[0]) != writes_before)
      tb_error($sformatf("round %0d: the failed atomic wrote memory", round));
    for (int i = 1; i < 8; i++) begin
      old = get_bytes(prior[i], 8, 8);
      operand = 64'h0000_0001_0000_0000 + 64'(16 * round + i + 1);
      expect_atomic(20 + i, lines[i], old, $sformatf("round %0d, atomic of agent %0d", round, 20 + i));
      expect_line(lines[i], put_bytes(prior[i], 8, 8, old + operand), $sformatf("round %0d, line of agent %0d", round,
                                                                                 20 + i));
    end
  end
  order_agent = -1;
  mesh_fixed = 0;
endtask

// A deferred read's Comp waits for an RSP credit while six reads of full words end. It must
// leave with deferred = 1 once credits come back.
task automatic test_sync_comp_held_deferred();
  logic [39:0] empty_line;
  logic [39:0] full_lines[6];
  logic [62:0] full_values[6];
  int readers[6] = '{10, 11, 12, 13, 14, 15};
  int index;
  int waited;
  logic [62:0] value;
  empty_line = line_of_slice(RSP_ERR_BASE + 100);
  sync_err_preload_word(empty_line, 2, 64'd0);
  for (int i = 0; i < 6; i++) begin
    full_lines[i]  = line_of_slice(RSP_ERR_BASE + 101 + i);
    full_values[i] = {15'h2ead, 16'(i), 32'h0000_0100 + 32'(i)};
    sync_err_preload_word(full_lines[i], i, sync_err_full(full_values[i]));
  end
  wait_home_ready();
  spend_rsp_credits(40, RSP_ERR_BASE + 120);

  // deferral of agent 3, its Comp held
  sync_err_push(3, empty_line, 0, 2);
  wait_request_at_home(3);
  repeat (300) @(posedge clk);
  sync_err_expect_word(empty_line, 2, sync_err_list(3, 3), "deferral with its Comp held");
  index = sync_err_rec_of(3, empty_line);
  if (index < 0 || sync_err_recs[index].comps != 0)
    tb_error("the Comp of the deferral left the home without an RSP credit");

  // six full words read meanwhile, their values out on DAT
  foreach (readers[i]) sync_err_push(readers[i], full_lines[i], 0, i);
  waited = 0;
  forever begin
    bit done;
    done = 1;
    foreach (readers[i]) begin
      index = sync_err_rec_of(readers[i], full_lines[i]);
      if (index < 0 || sync_err_recs[index].values == 0) done = 0;
    end
    if (done) break;
    @(posedge clk);
    waited++;
    if (waited > 10000) begin
      tb_error("the values of the six reads of full words did not leave the home");
      break;
    end
  end
  repeat (600) @(posedge clk);

  // credits again
  u_mesh.out_credit_limit[RSP_CH] = `BZ_LINK_CREDIT_MAX;
  sync_err_wait_comp('{3}, empty_line, 0);
  foreach (readers[i]) sync_err_wait_comp('{readers[i]}, full_lines[i], 0);
  sync_err_expect_deferred(3, empty_line, "deferral whose Comp waited for an RSP credit");
  sync_err_wait_agents('{10, 11, 12, 13, 14, 15});
  foreach (readers[i])
    sync_err_expect_value(readers[i], full_lines[i], full_values[i], $sformatf("read of full word %0d with its Comp held", i));

  // the deferred read is resumed
  value = 63'h0d1f_e44e_d000_0003;
  sync_err_op(9, empty_line, 2, 2, value);
  sync_err_wait_agents('{3});
  sync_err_expect_value(3, empty_line, value, "resume after the held Comp", 1);
  sync_err_expect_word(empty_line, 2, sync_err_full(value), "resume after the held Comp");
  wait_idle();
endtask

// The home has one RSP credit at a time. Twelve sharers evict the line and read it again, so the
// Comps of the Evicts leave late while their trackers serve later requests.
task automatic test_evict_read_one_rsp_credit();
  logic [39:0] la;
  int sharers[$];
  u_mesh.out_credit_limit[RSP_CH] = 1;
  la = line_of_slice(RSP_ERR_BASE + 140);
  for (int i = 0; i < 12; i++) sharers.push_back(16 + i);
  wait_home_ready();
  foreach (sharers[i]) op(sharers[i], CMD_RD_SHARED, la);
  expect_states(sharers, la, ST_S, "twelve sharers");

  for (int round = 0; round < 3; round++) begin
    foreach (sharers[i]) begin
      push(sharers[i], CMD_EVICT, la);
      push(sharers[i], CMD_RD_SHARED, la);
    end
    wait_idle(100000);
    foreach (sharers[i]) begin
      int a;
      int n;
      a = sharers[i];
      n = result_q[a].size();
      if (n != 3 + 2 * round) begin
        tb_error($sformatf("round %0d: agent %0d has %0d results, expected %0d", round, a, n, 3 + 2 * round));
        continue;
      end
      if (result_q[a][n-2].op != CMD_EVICT || result_q[a][n-2].data || result_q[a][n-2].err)
        tb_error($sformatf("round %0d: agent %0d Evict ended as %s with data %0d err %0d", round, a,
                           cmd_name(result_q[a][n-2].op), result_q[a][n-2].data, result_q[a][n-2].err));
      if (result_q[a][n-1].op != CMD_RD_SHARED || !result_q[a][n-1].data || result_q[a][n-1].err ||
          !(result_q[a][n-1].grant inside {`BZ_GRANT_S, `BZ_GRANT_E}))
        tb_error($sformatf("round %0d: agent %0d ReadShared ended with data %0d err %0d state %0d", round, a,
                           result_q[a][n-1].data, result_q[a][n-1].err, result_q[a][n-1].grant));
    end
  end
  u_mesh.out_credit_limit[RSP_CH] = `BZ_LINK_CREDIT_MAX;
endtask

// Two sharers in pointer form and three in coarse form are invalidated by a ReadUnique whose
// memory read returns beat 0 good and beat 1 failed.
task automatic test_read_unique_beat_err();
  logic [39:0] la;
  errors_expected = 1;
  wait_home_ready();

  la = line_of_slice(RSP_ERR_BASE + 200);
  op(1, CMD_RD_SHARED, la);
  op(2, CMD_RD_SHARED, la);
  expect_states('{1, 2}, la, ST_S, "pointer sharers");
  beat_watch(40);
  sync_err_fail_next_read(la, 1);
  op(40, CMD_RD_UNIQUE, la);
  expect_beats(la, 0, 1, "ReadUnique invalidating SharedPtr {1, 2}");
  expect_states('{1, 2}, la, ST_I, "ReadUnique invalidating SharedPtr {1, 2}");

  la = line_of_slice(RSP_ERR_BASE + 201);
  op(3, CMD_RD_SHARED, la);
  op(7, CMD_RD_SHARED, la);
  op(11, CMD_RD_SHARED, la);
  beat_watch(41);
  sync_err_fail_next_read(la, 1);
  op(41, CMD_RD_UNIQUE, la);
  expect_beats(la, 0, 1, "ReadUnique invalidating a coarse vector");
  expect_states('{3, 7, 11}, la, ST_I, "ReadUnique invalidating a coarse vector");

  // the requester is one of the pointers
  la = line_of_slice(RSP_ERR_BASE + 202);
  op(4, CMD_RD_SHARED, la);
  op(5, CMD_RD_SHARED, la);
  beat_watch(5);
  sync_err_fail_next_read(la, 1);
  op(5, CMD_RD_UNIQUE, la);
  expect_beats(la, 0, 1, "ReadUnique of a sharer of SharedPtr {4, 5}");
  expect_state(4, la, ST_I, "ReadUnique of a sharer of SharedPtr {4, 5}");
endtask

// the other paths that return memory data to an agent, each with a good beat 0 and a failed beat 1
task automatic test_mem_beat_err_paths();
  logic [39:0] la;
  logic [511:0] value;
  errors_expected = 1;
  wait_home_ready();

  // ReadShared of an Invalid line, with beat 1 and then beat 0 failing
  la = line_of_slice(RSP_ERR_BASE + 220);
  beat_watch(4);
  sync_err_fail_next_read(la, 1);
  op(4, CMD_RD_SHARED, la);
  expect_beats(la, 0, 1, "ReadShared of an Invalid line");
  la = line_of_slice(RSP_ERR_BASE + 221);
  beat_watch(4);
  sync_err_fail_next_read(la, 0);
  op(4, CMD_RD_SHARED, la);
  expect_beats(la, 1, 1, "ReadShared of an Invalid line, beat 0 failed");

  // ReadShared of a line in SharedPtr
  la = line_of_slice(RSP_ERR_BASE + 222);
  op(5, CMD_RD_SHARED, la);
  op(6, CMD_RD_SHARED, la);
  beat_watch(7);
  sync_err_fail_next_read(la, 1);
  op(7, CMD_RD_SHARED, la);
  expect_beats(la, 0, 1, "ReadShared of SharedPtr {5, 6}");

  // ReadUnique of an Invalid line
  la = line_of_slice(RSP_ERR_BASE + 223);
  beat_watch(8);
  sync_err_fail_next_read(la, 1);
  op(8, CMD_RD_UNIQUE, la);
  expect_beats(la, 0, 1, "ReadUnique of an Invalid line");

  // ReadOnce of an Invalid line and of a shared line
  la = line_of_slice(RSP_ERR_BASE + 224);
  beat_watch(9);
  sync_err_fail_next_read(la, 1);
  op(9, CMD_RD_ONCE, la);
  expect_beats(la, 0, 1, "ReadOnce of an Invalid line");
  la = line_of_slice(RSP_ERR_BASE + 225);
  op(10, CMD_RD_SHARED, la);
  op(11, CMD_RD_SHARED, la);
  beat_watch(12);
  sync_err_fail_next_read(la, 1);
  op(12, CMD_RD_ONCE, la);
  expect_beats(la, 0, 1, "ReadOnce of SharedPtr {10, 11}");

  // atomics whose operand lies in the good beat
  la = line_of_slice(RSP_ERR_BASE + 226);
  value = mem_line(la);
  order_watch(13);
  sync_err_fail_next_read(la, 1);
  push_atomic(13, la, `BZ_AOP_ADD, 1, 8, 64'h11);
  wait_idle();
  expect_atomic_failed(13, la, value, "atomic on an Invalid line, beat 1 failed");
  if (order_result_data != '0) tb_error("atomic on an Invalid line, beat 1 failed: CompData data not zero");
  la = line_of_slice(RSP_ERR_BASE + 227);
  op(14, CMD_RD_SHARED, la);
  op(15, CMD_RD_SHARED, la);
  value = mem_line(la);
  order_watch(16);
  sync_err_fail_next_read(la, 1);
  push_atomic(16, la, `BZ_AOP_ADD, 0, 4, 64'h22);
  wait_idle();
  expect_atomic_failed(16, la, value, "atomic on SharedPtr {14, 15}, beat 1 failed");
  if (order_result_data != '0) tb_error("atomic on SharedPtr {14, 15}, beat 1 failed: CompData data not zero");
  expect_states('{14, 15}, la, ST_I, "atomic on SharedPtr {14, 15}, beat 1 failed");
  order_agent = -1;
endtask

// An atomic to a missing line, then rst_n sampled low at one edge 8 to 23 edges after its request,
// then reads and atomics on the same and other lines.
task automatic test_atomic_reset_one_edge();
  logic [39:0] la;
  logic [39:0] other;
  logic [511:0] value;
  logic [511:0] other_value;
  logic [63:0] old;
  check_reset_outputs = 1;
  wait_home_ready();
  reset_output_check = 1;
  init_done_check = 1;

  for (int delay = 8; delay <= 23; delay++) begin
    la    = line_of_slice(RSP_ERR_BASE + 300 + delay);
    other = line_of_slice(RSP_ERR_BASE + 340 + delay);
    push_atomic(20, la, `BZ_AOP_ADD, 1, 8, 64'h1);
    reset_one_edge_after_request(20, delay);
    expect_credit_edge($sformatf("one-edge reset %0d edges after an atomic", delay));
    if (result_q[20].size() != 0) tb_error($sformatf("delay %0d: the atomic before the reset completed", delay));
    clear_agents();
    for (int a = 0; a < N; a++) mode[a] = MODE_DIRECTED;

    // the line reads as memory holds it, and atomics run again
    value = mem_line(la);
    op(21, CMD_RD_SHARED, la);
    expect_grant(21, `BZ_GRANT_E, $sformatf("delay %0d: ReadShared of the atomic's line", delay));
    expect_value(21, value, $sformatf("delay %0d: ReadShared of the atomic's line", delay));
    other_value = mem_line(other);
    push_atomic(22, la, `BZ_AOP_ADD, 1, 8, 64'h3);
    push_atomic(23, other, `BZ_AOP_SWAP, 0, 4, 64'h5a5a_0000 + 64'(delay));
    push(24, CMD_RD_UNIQUE, line_of_slice(RSP_ERR_BASE + 380 + delay));
    wait_idle();
    old = get_bytes(value, 8, 8);
    expect_atomic(22, la, old, $sformatf("delay %0d: atomic after the reset", delay));
    expect_line(la, put_bytes(value, 8, 8, old + 64'h3), $sformatf("delay %0d: atomic after the reset", delay));
    expect_state(21, la, ST_I, $sformatf("delay %0d: sharer after the atomic", delay));
    old = get_bytes(other_value, 4, 4);
    expect_atomic(23, other, old, $sformatf("delay %0d: atomic on another line", delay));
    expect_line(other, put_bytes(other_value, 4, 4, 64'h5a5a_0000 + 64'(delay)),
                $sformatf("delay %0d: atomic on another line", delay));
    expect_grant(24, `BZ_GRANT_E, $sformatf("delay %0d: ReadUnique after the reset", delay));
  end

  // mixed traffic with atomics
  random_traffic(16, 20, 10, 0, RSP_ERR_BASE + 400);
  atomic_pct = 20;
  wait_idle(200000);
  reset_output_check = 0;
  init_done_check = 0;
endtask

// rst_n sampled low at one edge while an Evict's Comp waits for an RSP credit, while a deferred
// read waits for its value, while the Comp of a deferral is held and behind a SyncWrite
task automatic test_reset_one_edge_held();
  logic [39:0] la;
  logic [39:0] word_line;
  logic [62:0] value;
  int first;
  errors_expected = 0;
  check_reset_outputs = 1;
  wait_home_ready();
  reset_output_check = 1;
  init_done_check = 1;
  la = line_of_slice(RSP_ERR_BASE + 500);
  word_line = line_of_slice(RSP_ERR_BASE + 501);
  sync_err_preload_word(word_line, 4, 64'd0);

  // Evict with its Comp held
  op(30, CMD_RD_SHARED, la);
  op(31, CMD_RD_SHARED, la);
  spend_rsp_credits(40, RSP_ERR_BASE + 520);
  push(30, CMD_EVICT, la);
  wait_request_at_home(30);
  repeat (100) @(posedge clk);
  if (result_q[30].size() != 1) tb_error("the Evict completed without an RSP credit");
  reset_domain(1);
  u_mesh.out_credit_limit[RSP_CH] = `BZ_LINK_CREDIT_MAX;
  expect_credit_edge("one-edge reset with a Comp held");
  clear_agents();
  for (int a = 0; a < N; a++) mode[a] = MODE_DIRECTED;
  op(31, CMD_RD_UNIQUE, la);
  expect_grant(31, `BZ_GRANT_E, "ReadUnique after a one-edge reset with a Comp held");
  op(30, CMD_RD_SHARED, la);
  expect_grant(30, `BZ_GRANT_S, "ReadShared after a one-edge reset with a Comp held");
  op(30, CMD_EVICT, la);
  expect_no_data(30, 0, "Evict after a one-edge reset with a Comp held");

  // deferred read waiting for its value
  sync_err_defer('{5}, word_line, 4);
  sync_err_expect_deferred(5, word_line, "deferral before a one-edge reset");
  repeat (50) @(posedge clk);
  reset_domain(1);
  expect_credit_edge("one-edge reset with a read deferred");
  sync_err_expect_word(word_line, 4, sync_err_list(5, 5), "list left by a one-edge reset");
  sync_err_op(6, word_line, 3, 4);
  sync_err_expect_done(6, word_line, "SyncClear after a one-edge reset");
  sync_err_expect_word(word_line, 4, 64'd0, "SyncClear after a one-edge reset");
  sync_err_defer('{5}, word_line, 4);
  sync_err_expect_deferred(5, word_line, "deferral after a one-edge reset");
  value = 63'h0e1e_d9e0_0000_0005;
  sync_err_op(7, word_line, 2, 4, value);
  sync_err_wait_agents('{5});
  sync_err_expect_value(5, word_line, value, "resume after a one-edge reset", 1);

  // deferral whose Comp is held
  sync_err_op(8, word_line, 1, 4);
  sync_err_expect_value(8, word_line, value, "take before the held deferral");
  spend_rsp_credits(40, RSP_ERR_BASE + 540);
  first = sync_err_recs.size();
  sync_err_push(5, word_line, 0, 4);
  wait_request_at_home(5);
  repeat (200) @(posedge clk);
  sync_err_expect_word(word_line, 4, sync_err_list(5, 5), "deferral with its Comp held");
  reset_domain(1);
  u_mesh.out_credit_limit[RSP_CH] = `BZ_LINK_CREDIT_MAX;
  expect_credit_edge("one-edge reset with the Comp of a deferral held");
  clear_agents();
  for (int a = 0; a < N; a++) mode[a] = MODE_DIRECTED;
  sync_err_op(6, word_line, 3, 4);
  sync_err_expect_done(6, word_line, "SyncClear after a one-edge reset with a deferral held");
  sync_err_expect_word(word_line, 4, 64'd0, "SyncClear after a one-edge reset with a deferral held");
  sync_err_defer('{5}, word_line, 4);
  sync_err_expect_deferred(5, word_line, "deferral after a one-edge reset with a deferral held");
  value = 63'h0e1e_d9e0_0000_0006;
  sync_err_op(7, word_line, 2, 4, value);
  sync_err_wait_agents('{5});
  sync_err_expect_value(5, word_line, value, "resume after a one-edge reset with a deferral held", 1);

  // SyncWrite to an empty word, reset 8 to 20 edges after its request
  for (int delay = 8; delay <= 20; delay += 4) begin
    sync_err_op(8, word_line, 1, 4);
    sync_err_push(9, word_line, 2, 4, 63'h0e1e_d9e0_0000_0100 + 63'(delay));
    reset_one_edge_after_request(9, delay);
    expect_credit_edge($sformatf("one-edge reset %0d edges after a SyncWrite", delay));
    clear_agents();
    for (int a = 0; a < N; a++) mode[a] = MODE_DIRECTED;
    sync_err_op(6, word_line, 3, 4);
    sync_err_expect_done(6, word_line, $sformatf("SyncClear after a one-edge reset %0d edges after a SyncWrite", delay));
    value = 63'h0e1e_d9e0_0000_0200 + 63'(delay);
    sync_err_op(7, word_line, 2, 4, value);
    sync_err_expect_done(7, word_line, $sformatf("SyncWrite after a one-edge reset %0d edges after a SyncWrite", delay));
    sync_err_expect_word(word_line, 4, sync_err_full(value), $sformatf("SyncWrite after a one-edge reset, delay %0d", delay));
  end
  sync_err_op(8, word_line, 1, 4);
  sync_err_expect_value(8, word_line, value, "take after the SyncWrite resets");
  wait_idle();
  reset_output_check = 0;
  init_done_check = 0;
endtask

task automatic run_test_rsp_err(string name, output bit found);
  found = 1;
  case (name)
    "atomic_read_err_order": test_atomic_read_err_order();
    "sync_comp_held_deferred": test_sync_comp_held_deferred();
    "evict_read_one_rsp_credit": test_evict_read_one_rsp_credit();
    "read_unique_beat_err": test_read_unique_beat_err();
    "mem_beat_err_paths": test_mem_beat_err_paths();
    "atomic_reset_one_edge": test_atomic_reset_one_edge();
    "reset_one_edge_held": test_reset_one_edge_held();
    default: found = 0;
  endcase
endtask
