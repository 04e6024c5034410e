// port probes
longint io_order_req_at[logic [45:0]];
longint io_order_wlast_at = -1;

always @(posedge clk) begin
  if (rst_n && s_req_valid) io_order_req_at[{s_req_flit[`BZ_REQ_SRC], s_req_flit[`BZ_REQ_LA]}] = cycle;
  if (rst_n && s_axi_wvalid && s_axi_wready && s_axi_wlast) io_order_wlast_at = cycle;
end

function automatic longint io_order_req_cycle(int agent, logic [39:0] la);
  if (io_order_req_at.exists({6'(agent), la})) return io_order_req_at[{6'(agent), la}];
  return -1;
endfunction

// the agent's newest completed request of the line
function automatic bit io_order_result(int agent, logic [39:0] la, output result_t r);
  for (int i = result_q[agent].size() - 1; i >= 0; i--) begin
    if (result_q[agent][i].la == la && result_q[agent][i].op != CMD_WAIT) begin
      r = result_q[agent][i];
      return 1;
    end
  end
  return 0;
endfunction

// Writes of one line from one AWID, kept in AW order. A read may return the line after any
// of them, but never a value from before a write whose B came ahead of the read.
logic [511:0]               ord_base[logic [39:0]];
bz_tb_io_pkg::bz_tb_io_txn  ord_writes[logic [39:0]][$];
int                         ord_checked = 0;

function automatic void ord_start(logic [39:0] la, logic [511:0] base);
  ord_base[la] = base;
  ord_writes[la].delete();
endfunction

function automatic bz_tb_io_pkg::bz_tb_io_txn ord_write(int id, logic [39:0] la, logic [511:0] data,
                                                        logic [63:0] strb = '1);
  bz_tb_io_pkg::bz_tb_io_txn t;
  t = io_write(id, la, data, strb);
  ord_writes[la].push_back(t);
  return t;
endfunction

function automatic logic [511:0] ord_value(logic [39:0] la, int count);
  logic [511:0] value;
  value = ord_base[la];
  for (int i = 0; i < count && i < ord_writes[la].size(); i++)
    value = bz_tb_io_pkg::merge(value, ord_writes[la][i].line_data, ord_writes[la][i].line_mask);
  return value;
endfunction

function automatic logic [511:0] ord_final(logic [39:0] la);
  return ord_value(la, ord_writes[la].size());
endfunction

// lowest count: writes whose B came at or before the cycle, highest: writes whose AW came before the end
function automatic void ord_check(logic [39:0] la, logic [511:0] value, longint since, longint latest, string what);
  int first;
  int last;
  string seen;
  first = 0;
  last  = 0;
  foreach (ord_writes[la][i]) begin
    if (ord_writes[la][i].done && ord_writes[la][i].finished <= since) first = i + 1;
    if (ord_writes[la][i].aw_done && ord_writes[la][i].aw_cycle <= latest) last = i + 1;
  end
  ord_checked++;
  for (int n = first; n <= last; n++) if (ord_value(la, n) == value) return;
  seen = "";
  for (int n = 0; n <= ord_writes[la].size(); n++) if (ord_value(la, n) == value) seen = $sformatf(" (the value after %0d writes)", n);
  tb_error($sformatf("%s: line %h read %h%s, expected the value after %0d to %0d of its %0d writes in AW order", what, la,
                     value[63:0], seen, first, last, ord_writes[la].size()));
endfunction

function automatic void ord_check_agent(int agent, logic [39:0] la, string what);
  result_t r;
  if (!io_order_result(agent, la, r) || !r.data) begin
    tb_error($sformatf("%s: agent %0d has no read of line %h", what, agent, la));
    return;
  end
  ord_check(la, r.value, r.sent, r.done, $sformatf("%s, agent %0d", what, agent));
endfunction

function automatic void ord_check_io(bz_tb_io_pkg::bz_tb_io_txn t, string what);
  if (!t.done || t.resp != `BZ_AXI_RESP_OKAY) begin
    tb_error($sformatf("%s: %s did not finish with OKAY", what, t.name()));
    return;
  end
  ord_check(t.la(), bz_tb_io_pkg::read_image(t), t.accepted - 1, t.finished, $sformatf("%s, %s", what, t.name()));
endfunction

// an agent that read a value older than the line's last write holds no copy after that write
function automatic void ord_check_holder(int agent, logic [39:0] la, string what);
  result_t r;
  if (!io_order_result(agent, la, r)) return;
  if (r.value != ord_final(la) && state_of(agent, la) != ST_I)
    tb_error($sformatf("%s: agent %0d read an older value of line %h and still holds it in state %0d", what, agent, la,
                       state_of(agent, la)));
endfunction

function automatic bit io_order_one_of(logic [511:0] value, logic [511:0] choices[$]);
  foreach (choices[i]) if (value == choices[i]) return 1;
  return 0;
endfunction

// the line read back once the port and the agents are idle, then by an agent from memory
task automatic io_order_final(logic [39:0] la, logic [511:0] value, int reader, string what);
  expect_io_line(la, value, {what, ", I/O read after every B"});
  op(reader, CMD_RD_ONCE, la);
  expect_value(reader, value, {what, ", agent ReadOnce after every B"});
  expect_memory(la, value, {what, ", memory after a read"});
endtask

// one I/O access and one mesh request to one line (or two lines), the I/O access offered gap
// cycles after the mesh command is pushed
int io_order_offsets[8][int];

task automatic same_line_round(int kind, int gap, int round);
  logic [39:0] la;
  logic [39:0] lb;
  logic [511:0] old;
  logic [511:0] other;
  logic [511:0] pattern;
  logic [511:0] updated;
  logic [511:0] got;
  logic [63:0] strobes;
  int owner;
  int second;
  int reader;
  int mesh_agent;
  int mark;
  longint mesh_at;
  longint io_at;
  string what;
  result_t r;
  bz_tb_io_pkg::bz_tb_io_txn t;
  la      = line_of_slice(40960 + 2 * round);
  lb      = line_of_slice(40961 + 2 * round);
  owner   = round % 8;
  second  = 8 + round % 8;
  reader  = 16 + round % 16;
  pattern = io_pattern(la, 3000 + round);
  strobes = io_bytes((round * 7) % 48, 16);
  old     = mem_line(la);
  what    = $sformatf("kind %0d gap %0d", kind, gap);

  // line state before the race
  if (kind inside {1, 2, 3, 4, 5, 7}) io_own_modified(owner, la, old);
  if (kind == 7) io_own_modified(second, lb, other);
  if (kind == 6) other = mem_line(lb);
  mark = proto_snoops.size();

  // mesh request, then the I/O access
  case (kind)
    0: mesh_agent = reader;
    2, 3: mesh_agent = owner;
    default: mesh_agent = reader;
  endcase
  case (kind)
    0: push(reader, CMD_RD_UNIQUE, la);
    1: push(reader, CMD_RD_SHARED, la);
    2, 3: push(owner, CMD_WRITEBACK, la);
    4: push(reader, CMD_RD_ONCE, la);
    5: begin
      push(reader, CMD_RD_UNIQUE, la);
      push(reader, CMD_STORE, la);
    end
    default: push(reader, CMD_RD_UNIQUE, lb);
  endcase
  repeat (gap) @(posedge clk);
  case (kind)
    0, 3, 6: t = io_write(round % 4, la, pattern);
    1, 4: t = io_write(round % 4, la, pattern, strobes);
    default: t = io_read(4 + round % 4, la);
  endcase
  io_wait_all(20000);
  wait_idle(100000);

  // how the two met at the ports
  mesh_at = io_order_req_cycle(mesh_agent, kind >= 6 ? lb : la);
  io_at   = t.write ? io_order_wlast_at : t.accepted;
  if (mesh_at < 0) tb_error($sformatf("%s: mesh request never reached the home", what));
  else if (io_order_offsets[kind].exists(int'(io_at - mesh_at))) io_order_offsets[kind][int'(io_at - mesh_at)]++;
  else io_order_offsets[kind][int'(io_at - mesh_at)] = 1;
  expect_io_resp(t, `BZ_AXI_RESP_OKAY, what);
  if (!t.write) got = bz_tb_io_pkg::read_image(t);

  // either order at the home, each with its own outcome
  case (kind)
    0: begin
      void'(io_order_result(reader, la, r));
      if (!((r.value == pattern && state_of(reader, la) == ST_E) || (r.value == old && state_of(reader, la) == ST_I)))
        tb_error($sformatf("%s: ReadUnique beside a full write read %h and holds state %0d", what, r.value[63:0],
                           state_of(reader, la)));
      io_order_final(la, pattern, 40, what);
    end
    1, 4: begin
      updated = bz_tb_io_pkg::merge(old, pattern, strobes);
      void'(io_order_result(reader, la, r));
      if (!io_order_one_of(r.value, '{old, updated}))
        tb_error($sformatf("%s: read beside a partial write returned %h", what, r.value[63:0]));
      if (kind == 1 && r.value == updated && state_of(reader, la) != ST_E)
        tb_error($sformatf("%s: ReadShared after the partial write holds state %0d, expected E", what,
                           state_of(reader, la)));
      if (r.value == old && state_of(reader, la) != ST_I)
        tb_error($sformatf("%s: reader of the old line still holds it after the partial write", what));
      expect_state(owner, la, ST_I, {what, ", owner after a partial write"});
      io_order_final(la, updated, 40, what);
    end
    2: begin
      if (got != old) tb_error($sformatf("%s: I/O read beside a WriteBack returned %h, expected %h", what, got[63:0], old[63:0]));
      io_order_final(la, old, 40, what);
    end
    3: begin
      expect_state(owner, la, ST_I, {what, ", owner after its WriteBack"});
      io_order_final(la, pattern, 40, what);
    end
    5: begin
      updated = last_value[la];
      if (!io_order_one_of(got, '{old, updated}))
        tb_error($sformatf("%s: I/O read beside a ReadUnique and store returned %h", what, got[63:0]));
      expect_state(reader, la, ST_M, {what, ", ReadUnique and store"});
      expect_io_line(la, updated, {what, ", I/O read of the stored line"});
    end
    6: begin
      expect_grant(reader, `BZ_GRANT_E, {what, ", ReadUnique of the other line"});
      void'(io_order_result(reader, lb, r));
      if (r.value != other) tb_error($sformatf("%s: ReadUnique of the other line read %h", what, r.value[63:0]));
      if (proto_snoop_count(lb, mark) != 0) tb_error($sformatf("%s: the other line was snooped", what));
      io_order_final(la, pattern, 40, what);
    end
    default: begin
      if (got != old) tb_error($sformatf("%s: I/O read beside a ReadUnique of another line returned %h", what, got[63:0]));
      expect_grant(reader, `BZ_GRANT_M, {what, ", ReadUnique of a modified line"});
      void'(io_order_result(reader, lb, r));
      if (r.value != other) tb_error($sformatf("%s: ReadUnique of the other line read %h", what, r.value[63:0]));
      expect_state(owner, la, ST_M, {what, ", owner after an I/O read"});
      expect_state(second, lb, ST_I, {what, ", owner of the other line"});
    end
  endcase
endtask

task automatic test_io_order_same_line();
  int round;
  mesh_fixed = 1;
  wait_home_ready();
  round = 0;
  for (int kind = 0; kind < 8; kind++) begin
    for (int gap = 0; gap <= 20; gap++) begin
      same_line_round(kind, gap, round);
      round++;
    end
  end

  // the sweep must have offered both ports in one cycle, and one cycle apart either way
  for (int kind = 0; kind < 8; kind++) begin
    string line;
    int seen[int];
    line = "";
    seen = io_order_offsets[kind];
    foreach (seen[offset]) line = {line, $sformatf(" %0d", offset)};
    $display("kind %0d: I/O accepted at these offsets from the mesh request:%s", kind, line);
    for (int offset = -1; offset <= 1; offset++)
      if (!io_order_offsets[kind].exists(offset))
        tb_error($sformatf("kind %0d: no round had the I/O access %0d cycles from the mesh request", kind, offset));
  end
endtask

// back-to-back writes of one AWID to one line and the next, with mesh requests on both lines
task automatic test_io_order_same_id();
  mesh_fixed = 0;
  mesh_delay_max = 6;
  wait_home_ready();
  for (int round = 0; round < 12; round++) begin
    logic [39:0] la;
    logic [39:0] lb;
    logic [511:0] value;
    int id;
    int owner;
    int unique_reader;
    int shared_reader;
    int poller;
    int variant;
    bit seen;
    bz_tb_io_pkg::bz_tb_io_txn writes[4];
    bz_tb_io_pkg::bz_tb_io_txn early;
    bz_tb_io_pkg::bz_tb_io_txn after_second;
    bz_tb_io_pkg::bz_tb_io_txn after_last;
    string what;
    la            = line_of_slice(43008 + 2 * round);
    lb            = line_of_slice(43009 + 2 * round);
    id            = round % 4;
    owner         = round % 8;
    unique_reader = 16 + round % 8;
    shared_reader = 24 + round % 8;
    poller        = 32 + round % 8;
    variant       = round % 4;
    what          = $sformatf("round %0d", round);

    // 0: both lines invalid, 1: la modified and lb shared, 2: la exclusive and lb modified,
    // 3: la modified with its WriteBack racing the writes, lb modified
    case (variant)
      1: begin
        io_own_modified(owner, la, value);
        op(owner + 8, CMD_RD_SHARED, lb);
        op(owner + 40, CMD_RD_SHARED, lb);
      end
      2: begin
        op(owner, CMD_RD_UNIQUE, la);
        io_own_modified(owner + 8, lb, value);
      end
      3: begin
        io_own_modified(owner, la, value);
        io_own_modified(owner + 8, lb, value);
      end
      default: ;
    endcase
    ord_start(la, variant == 0 || variant == 2 ? mem_line(la) : last_value[la]);
    ord_start(lb, variant == 2 || variant == 3 ? last_value[lb] : mem_line(lb));

    if (variant == 3) begin
      req_delay_extra[owner] = int'(rnd(40));
      push(owner, CMD_WRITEBACK, la);
      @(posedge clk);
    end
    writes[0] = ord_write(id, la, io_pattern(la, 4000 + round), io_bytes((round * 5) % 40, 20));
    writes[1] = ord_write(id, la, io_pattern(la, 4100 + round), round % 2 == 0 ? '1 : io_bytes(32, 32));
    writes[2] = ord_write(id, lb, io_pattern(lb, 4200 + round), round % 3 == 0 ? '1 : io_bytes(0, 24));
    writes[3] = ord_write(id, la, io_pattern(la, 4300 + round), io_bytes(4 + round, 9));
    early = io_read(8 + id, la);
    push(unique_reader, CMD_WAIT, la, int'(rnd(30)));
    push(unique_reader, CMD_RD_UNIQUE, la);
    push(shared_reader, CMD_WAIT, lb, int'(rnd(30)));
    push(shared_reader, CMD_RD_SHARED, lb);

    // a read offered right after a B must see that write
    while (!writes[1].done) @(posedge clk);
    after_second = io_read(12 + id, la);

    // once the lb write shows, every earlier write of the id shows on la
    seen = 0;
    for (int poll = 0; poll < 200 && !seen; poll++) begin
      result_t r;
      int count;
      count = result_q[poller].size();
      push(poller, CMD_RD_ONCE, lb);
      while (result_q[poller].size() == count) @(posedge clk);
      void'(io_order_result(poller, lb, r));
      if (r.value == ord_final(lb)) seen = 1;
    end
    if (!seen) tb_error($sformatf("%s: write to the second line never seen", what));
    agent_op(poller, CMD_RD_ONCE, la);
    begin
      result_t r;
      void'(io_order_result(poller, la, r));
      if (!io_order_one_of(r.value, '{ord_value(la, 2), ord_value(la, 3)}))
        tb_error($sformatf("%s: agent %0d saw the id's write to the next line, then read %h on the first line, a value from before the id's earlier writes",
                           what, poller, r.value[63:0]));
    end

    while (!writes[3].done) @(posedge clk);
    after_last = io_read(12 + id, la);
    io_wait_all(20000);
    wait_idle(100000);
    req_delay_extra[owner] = 0;

    foreach (writes[i]) expect_io_resp(writes[i], `BZ_AXI_RESP_OKAY, {what, ", write"});
    ord_check_io(early, {what, ", read issued with the writes"});
    ord_check_io(after_second, {what, ", read after the second B"});
    ord_check_io(after_last, {what, ", read after the last B"});
    expect_io_read(after_last, ord_final(la), {what, ", read after the last B"});
    ord_check_agent(unique_reader, la, {what, ", ReadUnique"});
    ord_check_agent(shared_reader, lb, {what, ", ReadShared"});
    ord_check_holder(unique_reader, la, {what, ", ReadUnique"});
    ord_check_holder(shared_reader, lb, {what, ", ReadShared"});
    if (variant == 3) expect_state(owner, la, ST_I, {what, ", owner after its WriteBack"});
    io_order_final(la, ord_final(la), 48, {what, ", first line"});
    io_order_final(lb, ord_final(lb), 49, {what, ", second line"});
  end
endtask

// I/O traffic on the lines of a drained cluster while the drain waits and walks
task automatic test_io_order_drain();
  logic [15:0] mask;
  logic [39:0] lines[8];
  logic [39:0] held;
  logic [511:0] value;
  logic [31:0] status;
  longint answered;
  longint took;
  int mark;
  int rounds;
  bz_tb_io_pkg::bz_tb_io_txn live;
  bz_tb_io_pkg::bz_tb_io_txn reads[$];
  mesh_fixed = 1;
  mask = 16'h0004;
  wait_home_ready();

  // masked agents 8 to 11 hold the lines in every form
  for (int i = 0; i < 8; i++) lines[i] = line_of_slice(44032 + 97 * i);
  io_own_modified(8, lines[0], value);
  io_own_modified(9, lines[1], value);
  io_own_modified(8, lines[2], value);
  op(11, CMD_RD_UNIQUE, lines[3]);
  op(10, CMD_RD_SHARED, lines[4]);
  op(20, CMD_RD_SHARED, lines[4]);
  op(10, CMD_RD_SHARED, lines[5]);
  op(21, CMD_RD_SHARED, lines[5]);
  op(30, CMD_RD_SHARED, lines[5]);
  io_own_modified(22, lines[6], value);
  op(9, CMD_RD_SHARED, lines[7]);
  foreach (lines[i]) ord_start(lines[i], state_of(8, lines[i]) == ST_M || state_of(9, lines[i]) == ST_M ||
                                         state_of(22, lines[i]) == ST_M ? last_value[lines[i]] : mem_line(lines[i]));

  // an I/O write live in the request buffer at START holds the walk back
  held = line_of_slice(44031);
  io_own_modified(40, held, value);
  snoop_delay_extra[40] = 900;
  mark = proto_snoops.size();
  ord_start(held, value);
  live = ord_write(1, held, io_pattern(held, 1), io_bytes(10, 30));
  while (proto_targets(held, `BZ_SNP_INV, mark) == '0) @(posedge clk);
  drain_start(mask);
  answered = -1;
  while (answered <= 0) begin
    longint setup;
    setup = cycle;
    apb_rd(12'h018, status);
    answered = proto_last_answer(held, `BZ_SNP_INV, mark);
    if ((answered <= 0 || setup + 3 < answered) && (status[1] || status[2]))
      tb_error($sformatf("DRAIN_STATUS %h read at %0d, while the I/O write live at START waits for its snoop answer",
                         status, setup));
    if (!status[0]) tb_error($sformatf("DRAIN_STATUS %h without ACTIVE after START", status));
    repeat (20) @(posedge clk);
  end
  snoop_delay_extra[40] = 0;

  // writes and reads of every line, and unmasked readers, until the walk is done
  rounds = 0;
  status = '0;
  while (!status[2] && rounds < 40 && cycle - drain_started < drain_limit) begin
    while (u_io.outstanding() > 16) @(posedge clk);
    // line i is written from round 2i on, so masked holders remain while the walk runs
    foreach (lines[i]) begin
      if (rounds >= 2 * i)
        void'(ord_write(i % 4, lines[i], io_pattern(lines[i], 100 * rounds + i), rounds % 2 == 0 ? io_bytes(3 * i + rounds % 9, 12) : '1));
      reads.push_back(io_read(4 + i % 4, lines[i]));
      if (rounds % 2 == 0) push(24 + i, CMD_RD_ONCE, lines[i]);
    end
    repeat (60 + int'(rnd(60))) @(posedge clk);
    apb_rd(12'h018, status);
    rounds++;
  end
  $display("drain with I/O traffic: %0d rounds of I/O writes and reads on the drained lines", rounds);
  drain_wait_done(mask, "drain with I/O traffic", took);
  io_wait_all(40000);
  wait_idle(200000);
  foreach (reads[i]) ord_check_io(reads[i], "I/O read during a drain");
  for (int a = 24; a < 32; a++) begin
    foreach (result_q[a][n]) begin
      result_t r;
      r = result_q[a][n];
      foreach (lines[i])
        if (r.la == lines[i] && r.data) ord_check(r.la, r.value, r.sent, r.done, $sformatf("ReadOnce of agent %0d during a drain", a));
    end
  end
  check_filter_rows(mask, "drain with I/O traffic");
  drain_stop("drain with I/O traffic");
  io_order_final(held, ord_final(held), 50, "I/O write live at START");
  foreach (lines[i]) io_order_final(lines[i], ord_final(lines[i]), 50, $sformatf("drained line %0d", i));
endtask

// I/O and mesh requests queued on a line under victim recall
task automatic test_io_order_recall();
  mesh_fixed = 1;
  wait_home_ready();
  for (int round = 0; round < 6; round++) begin
    int unsigned set;
    int mark;
    longint answered;
    logic [39:0] victim;
    logic [511:0] value;
    logic [63:0] strobes;
    string what;
    bz_tb_io_pkg::bz_tb_io_txn write;
    bz_tb_io_pkg::bz_tb_io_txn read;
    bz_tb_io_pkg::bz_tb_io_txn late_read;
    set     = 32'h6e0 + round;
    victim  = line_in_set(set, 0);
    strobes = round % 2 == 0 ? io_bytes(5 * round, 22) : '1;
    what    = $sformatf("round %0d", round);
    io_own_modified(0, victim, value);
    fill_set_shared(set, 1, 15, 16);
    ord_start(victim, value);

    // the owner holds its recall answer while requests of both ports queue on the line
    snoop_delay_extra[0] = 300;
    mark = proto_snoops.size();
    push(1, CMD_RD_SHARED, line_in_set(set, 16));
    while (proto_targets(victim, `BZ_SNP_RECALL, mark) == '0) @(posedge clk);
    repeat (2 * round) @(posedge clk);
    case (round % 3)
      0: begin
        push(50, CMD_RD_UNIQUE, victim);
        write = ord_write(round % 4, victim, io_pattern(victim, round), strobes);
        read  = io_read(8, victim);
        push(51, CMD_WAIT, victim, 3);
        push(51, CMD_RD_SHARED, victim);
      end
      1: begin
        read  = io_read(8, victim);
        push(50, CMD_RD_UNIQUE, victim);
        write = ord_write(round % 4, victim, io_pattern(victim, round), strobes);
        push(51, CMD_RD_ONCE, victim);
      end
      default: begin
        write = ord_write(round % 4, victim, io_pattern(victim, round), strobes);
        push(51, CMD_RD_SHARED, victim);
        read  = io_read(8, victim);
        push(50, CMD_RD_UNIQUE, victim);
      end
    endcase
    while (!write.done) @(posedge clk);
    late_read = io_read(9, victim);
    io_wait_all(20000);
    wait_idle(100000);
    snoop_delay_extra[0] = 0;

    // nothing ran before the recall answer, and every read fits the line order
    answered = proto_last_answer(victim, `BZ_SNP_RECALL, mark);
    if (answered <= 0) tb_error($sformatf("%s: recall not answered", what));
    foreach (proto_snoops[i]) begin
      if (i >= mark && proto_snoops[i].la == victim && proto_snoops[i].op != int'(`BZ_SNP_RECALL) &&
          proto_snoops[i].sent <= answered)
        tb_error($sformatf("%s: snoop %0d to agent %0d sent at %0d, before the recall answer at %0d", what,
                           proto_snoops[i].op, proto_snoops[i].target, proto_snoops[i].sent, answered));
    end
    if (write.finished <= answered) tb_error($sformatf("%s: write answered before the recall answer", what));
    if (read.finished <= answered) tb_error($sformatf("%s: read answered before the recall answer", what));
    expect_state(0, victim, ST_I, {what, ", owner after the recall"});
    ord_check_io(read, {what, ", read queued on the recall"});
    ord_check_io(late_read, {what, ", read after the B"});
    expect_io_read(late_read, ord_final(victim), {what, ", read after the B"});
    ord_check_agent(50, victim, {what, ", ReadUnique queued on the recall"});
    ord_check_agent(51, victim, {what, ", read queued on the recall"});
    ord_check_holder(50, victim, {what, ", ReadUnique queued on the recall"});
    ord_check_holder(51, victim, {what, ", read queued on the recall"});
    io_order_final(victim, ord_final(victim), 52, what);
  end
endtask

// mesh stream of agents 16 to 63 at full rate
task automatic io_order_stream_on(longint base);
  max_outstanding = 5;
  stream_base     = base;
  for (int a = 16; a < N; a++) begin
    mode[a]     = MODE_STREAM;
    ops_left[a] = 1000000;
  end
endtask

task automatic io_order_stream_off();
  for (int a = 16; a < N; a++) ops_left[a] = 1;
  wait_idle(100000);
  for (int a = 16; a < N; a++) mode[a] = MODE_DIRECTED;
  max_outstanding = 4;
endtask

// first answer to a snoop of any of the lines since the mark
function automatic longint io_order_first_answer(logic [39:0] lines[$], int mark);
  longint first;
  first = -1;
  for (int i = mark; i < proto_snoops.size(); i++) begin
    if (proto_snoops[i].answered < 0) continue;
    foreach (lines[k]) begin
      if (proto_snoops[i].la == lines[k] && (first < 0 || proto_snoops[i].answered < first))
        first = proto_snoops[i].answered;
    end
  end
  return first;
endfunction

function automatic longint io_order_first_snoop(logic [39:0] la, int mark);
  for (int i = mark; i < proto_snoops.size(); i++) if (proto_snoops[i].la == la) return proto_snoops[i].sent;
  return -1;
endfunction

// all eight I/O request-buffer entries held by slow transactions under the mesh stream
task automatic test_io_order_entries_full();
  logic [39:0] held[$];
  logic [39:0] late;
  logic [511:0] value;
  longint freed;
  longint first_snoop;
  int mark;
  bz_tb_io_pkg::bz_tb_io_txn slow[$];
  bz_tb_io_pkg::bz_tb_io_txn waiting;
  bz_tb_io_pkg::bz_tb_io_txn extra;
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();
  for (int i = 0; i < 8; i++) begin
    held.push_back(line_of_slice(46080 + i));
    io_own_modified(i, held[i], value);
    snoop_delay_extra[i] = 700;
  end
  late = line_of_slice(46096);
  io_own_modified(8, late, value);
  io_order_stream_on(64'h20000);
  repeat (300) @(posedge clk);

  // eight writes of eight AWIDs, each in the request buffer once its snoop has left
  mark = proto_snoops.size();
  foreach (held[i]) begin
    ord_start(held[i], last_value[held[i]]);
    slow.push_back(ord_write(i, held[i], io_pattern(held[i], 10 + i)));
  end
  foreach (held[i]) while (proto_targets(held[i], `BZ_SNP_INV, mark) == '0) @(posedge clk);
  waiting = io_read(8, line_of_slice(46097));
  io_wait_all(20000);
  freed = io_order_first_answer(held, mark);
  $display("eight writes in the buffer: AR offered at %0d, first snoop answer at %0d, AR accepted at %0d, %0d cycles after that answer",
           waiting.issued + 1, freed, waiting.accepted, waiting.accepted - freed);
  if (freed < 0) tb_error("eight writes in the buffer: no snoop answer seen");
  else if (waiting.accepted <= freed)
    tb_error($sformatf("AR accepted at %0d while eight writes held every I/O entry (first snoop answer at %0d)",
                       waiting.accepted, freed));
  foreach (slow[i]) expect_io_resp(slow[i], `BZ_AXI_RESP_OKAY, "write holding an I/O entry");
  expect_io_resp(waiting, `BZ_AXI_RESP_OKAY, "read waiting for an I/O entry");
  expect_io_read(waiting, mem_line(line_of_slice(46097)), "read waiting for an I/O entry");

  // eight reads of modified lines keep their copy snoops open, and a write must wait
  for (int i = 0; i < 8; i++) begin
    agent_op(i, CMD_RD_UNIQUE, held[i]);
    agent_op(i, CMD_STORE, held[i]);
    ord_start(held[i], last_value[held[i]]);
  end
  ord_start(late, last_value[late]);
  mark = proto_snoops.size();
  slow.delete();
  foreach (held[i]) slow.push_back(io_read(i, held[i]));
  foreach (held[i]) while (proto_targets(held[i], `BZ_SNP_COPY, mark) == '0) @(posedge clk);
  extra = ord_write(9, late, io_pattern(late, 99), io_bytes(6, 40));
  io_wait_all(20000);
  freed       = io_order_first_answer(held, mark);
  first_snoop = io_order_first_snoop(late, mark);
  $display("eight reads in the buffer: write data in at %0d, first snoop answer at %0d, write's snoop at %0d, %0d cycles after that answer",
           io_order_wlast_at, freed, first_snoop, first_snoop - freed);
  if (freed < 0 || first_snoop < 0) tb_error("eight reads in the buffer: snoops not seen");
  else if (first_snoop <= freed)
    tb_error($sformatf("write snooped at %0d while eight reads held every I/O entry (first snoop answer at %0d)",
                       first_snoop, freed));
  foreach (slow[i]) ord_check_io(slow[i], "read holding an I/O entry");
  expect_io_resp(extra, `BZ_AXI_RESP_OKAY, "write waiting for an I/O entry");
  for (int i = 0; i < 9; i++) snoop_delay_extra[i] = 0;
  io_order_stream_off();
  io_order_final(late, ord_final(late), 40, "write waiting for an I/O entry");
endtask

// random I/O with every entry busy most of the time, beside the mesh stream
task automatic test_rnd_io_order_full();
  logic [39:0] lines[16];
  logic [511:0] value;
  longint worst_ar;
  longint worst_write;
  longint worst_read;
  longint total;
  int count;
  bz_tb_io_pkg::bz_tb_io_txn issued[$];
  mesh_fixed  = 0;
  mem_fixed   = 1;
  mem_latency = 100;
  wait_home_ready();
  for (int i = 0; i < 16; i++) begin
    lines[i] = line_of_slice(46336 + i);
    if (i < 8) begin
      io_own_modified(i, lines[i], value);
      snoop_delay_extra[i] = 50 + int'(rnd(250));
    end
  end
  io_order_stream_on(64'h30000);
  repeat (200) @(posedge clk);
  for (int i = 0; i < 240; i++) begin
    int line;
    int id;
    line = int'(bz_tb_io_pkg::io_rnd(16));
    id   = int'(bz_tb_io_pkg::io_rnd(8));
    while (u_io.outstanding() >= 20) @(posedge clk);
    // the first eight lines stay modified at slow owners, so their reads hold entries
    if (line < 8 || bz_tb_io_pkg::io_chance(40)) issued.push_back(io_read(id, lines[line]));
    else issued.push_back(io_write(id, lines[line], io_pattern(lines[line], 6000 + i),
                                   bz_tb_io_pkg::io_chance(50) ? io_bytes(int'(bz_tb_io_pkg::io_rnd(48)), 16) : '1));
    repeat (bz_tb_io_pkg::io_rnd(4)) @(posedge clk);
  end
  io_wait_all(60000);
  for (int i = 0; i < 8; i++) snoop_delay_extra[i] = 0;
  io_order_stream_off();

  // the specification gives no figure for the wait, so it is reported
  worst_ar    = 0;
  worst_write = 0;
  worst_read  = 0;
  total       = 0;
  count       = 0;
  foreach (issued[i]) begin
    bz_tb_io_pkg::bz_tb_io_txn t;
    t = issued[i];
    expect_io_resp(t, `BZ_AXI_RESP_OKAY, "random I/O beside the mesh stream");
    if (!t.done) continue;
    total += t.finished - t.issued;
    count++;
    if (t.write && t.finished - t.issued > worst_write) worst_write = t.finished - t.issued;
    if (!t.write && t.finished - t.issued > worst_read) worst_read = t.finished - t.issued;
    if (!t.write && t.accepted - t.issued > worst_ar) worst_ar = t.accepted - t.issued;
  end
  $display("I/O beside the mesh stream: %0d bursts, mean %0d cycles from issue to response, longest write %0d, longest read %0d, longest AR wait %0d",
           count, count > 0 ? total / count : 0, worst_write, worst_read, worst_ar);
endtask

// I/O offered in the first cycle after reset and in the first cycle the port may accept
task automatic test_io_order_first_cycle();
  logic [39:0] la;
  logic [39:0] lb;
  logic [39:0] stale;
  logic [511:0] value;
  check_reset_outputs = 1;
  mesh_fixed = 1;
  wait_home_ready();
  stale = line_of_slice(45312);
  io_own_modified(0, stale, value);
  for (int round = 0; round < 4; round++) begin
    longint credit;
    string what;
    result_t r;
    bz_tb_io_pkg::bz_tb_io_txn write;
    bz_tb_io_pkg::bz_tb_io_txn read;
    bz_tb_io_pkg::bz_tb_io_txn stale_read;
    la   = line_of_slice(45313 + 2 * round);
    lb   = line_of_slice(45314 + 2 * round);
    what = $sformatf("round %0d, I/O offered in the first cycle after %s", round, round % 2 == 0 ? "reset" : "the first credit pulse");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    push(2 + round, round % 2 == 0 ? CMD_RD_UNIQUE : CMD_RD_SHARED, la);
    push(10 + round, CMD_RD_SHARED, lb);
    rst_n <= 1'b1;
    ord_start(la, mem_line(la));
    if (round % 2 == 1) begin
      while (!s_req_credit) @(negedge clk);
    end
    write      = ord_write(1, la, io_pattern(la, 7000 + round), round < 2 ? '1 : io_bytes(16, 20));
    read       = io_read(2, la);
    stale_read = io_read(3, round == 0 ? stale : lb);
    wait_home_ready();
    credit = first_credit_cycle;
    io_wait_all(20000);
    wait_idle();
    $display("%s: first credit at %0d, AW accepted at %0d, AR accepted at %0d, request of agent %0d at %0d", what,
             credit, write.aw_cycle, read.accepted, 2 + round, io_order_req_cycle(2 + round, la));
    if (write.aw_cycle <= credit || read.accepted <= credit)
      tb_error($sformatf("%s: I/O access accepted at or before the first credit pulse at %0d", what, credit));
    expect_io_resp(write, `BZ_AXI_RESP_OKAY, what);
    ord_check_io(read, {what, ", read"});
    ord_check_agent(2 + round, la, {what, ", mesh read"});
    ord_check_holder(2 + round, la, {what, ", mesh read"});
    expect_io_resp(stale_read, `BZ_AXI_RESP_OKAY, what);
    expect_io_read(stale_read, mem_line(round == 0 ? stale : lb), {what, ", read of another line"});
    void'(io_order_result(10 + round, lb, r));
    if (r.value != mem_line(lb)) tb_error($sformatf("%s: ReadShared of another line read %h", what, r.value[63:0]));
    io_order_final(la, ord_final(la), 40, what);
  end
endtask

// unloaded mesh latency after the I/O port has gone idle, and with I/O busy on other lines
task automatic test_io_order_latency();
  int worst_miss;
  int worst_fwd;
  int busy_min;
  int busy_max;
  bit stream;
  mesh_fixed = 1;
  mem_fixed  = 1;
  wait_home_ready();
  repeat (50) @(posedge clk);
  worst_miss = 0;
  worst_fwd  = 0;
  for (int round = 0; round < 8; round++) begin
    logic [39:0] la;
    int miss;
    int fwd;
    if (round > 0) begin
      for (int i = 0; i < 8; i++) begin
        logic [39:0] other;
        other = line_of_slice(45568 + 16 * round + i);
        if (i % 2 == 0) void'(io_write(i, other, io_pattern(other, i)));
        else void'(io_read(i, other));
      end
      io_wait_all(20000);
      repeat (60 + 5 * round) @(posedge clk);
    end
    la = line_of_slice(45824 + round);
    watch_la = la;
    watch_clear();
    op(0, CMD_RD_SHARED, la);
    miss = watch_ar < 0 || watch_req < 0 ? -1 : int'(watch_ar - watch_req);
    watch_clear();
    op(1, CMD_RD_SHARED, la);
    fwd = watch_snp < 0 || watch_req < 0 ? -1 : int'(watch_snp - watch_req);
    $display("I/O idle, round %0d: miss %0d cycles to AR valid, forward %0d cycles to snoop valid (limit 7)", round, miss, fwd);
    if (miss > 7 || miss < 0) tb_error($sformatf("round %0d: miss latency %0d with the I/O port idle", round, miss));
    if (fwd > 7 || fwd < 0) tb_error($sformatf("round %0d: forward latency %0d with the I/O port idle", round, fwd));
    if (miss > worst_miss) worst_miss = miss;
    if (fwd > worst_fwd) worst_fwd = fwd;
  end

  // the limit holds only without other traffic, so the figures with I/O busy are reported
  busy_min = 1000;
  busy_max = -1;
  stream   = 1;
  fork
    begin
      int i;
      i = 0;
      while (stream) begin
        logic [39:0] other;
        other = line_of_slice(46592 + i % 64);
        while (stream && u_io.outstanding() >= 12) @(posedge clk);
        if (!stream) break;
        if (i % 3 == 0) void'(io_read(i % 8, other));
        else void'(io_write(i % 8, other, io_pattern(other, i), i % 2 == 0 ? '1 : io_bytes(i % 40, 20)));
        i++;
      end
    end
  join_none
  repeat (200) @(posedge clk);
  for (int round = 0; round < 8; round++) begin
    logic [39:0] la;
    int miss;
    int fwd;
    la = line_of_slice(45840 + round);
    watch_la = la;
    watch_clear();
    op(2, CMD_RD_SHARED, la);
    miss = watch_ar < 0 || watch_req < 0 ? -1 : int'(watch_ar - watch_req);
    watch_clear();
    op(3, CMD_RD_SHARED, la);
    fwd = watch_snp < 0 || watch_req < 0 ? -1 : int'(watch_snp - watch_req);
    if (miss < 0 || fwd < 0) tb_error($sformatf("round %0d with I/O busy: request, AR or snoop not seen", round));
    if (miss >= 0 && miss < busy_min) busy_min = miss;
    if (fwd >= 0 && fwd < busy_min) busy_min = fwd;
    if (miss > busy_max) busy_max = miss;
    if (fwd > busy_max) busy_max = fwd;
  end
  stream = 0;
  repeat (2) @(posedge clk);
  io_wait_all(20000);
  $display("latency with the I/O port idle: worst miss %0d, worst forward %0d (limit 7)", worst_miss, worst_fwd);
  $display("latency with I/O busy on other lines: %0d to %0d cycles (reported, no limit in the specification)",
           busy_min, busy_max);
endtask

// random I/O from few IDs on few lines beside agents at full rate, with read-only lines checked
// against the AW order of their single writer
task automatic test_rnd_io_order_mix();
  logic [39:0] tracked[4];
  bz_tb_io_pkg::bz_tb_io_txn reads[$];
  int reader_ops;
  random_traffic(8, 60, 10, 0, 47104);
  issue_pct = 100;
  for (int a = 48; a < N; a++) mode[a] = MODE_DIRECTED;
  u_io.bready_pct = 80;
  u_io.rready_pct = 80;
  u_io.w_gap_pct  = 10;
  wait_home_ready();
  for (int i = 0; i < 4; i++) begin
    tracked[i] = line_of_slice(47112 + i);
    ord_start(tracked[i], mem_line(tracked[i]));
  end
  reader_ops = 0;
  for (int i = 0; i < 400; i++) begin
    int pick;
    int id;
    logic [39:0] la;
    pick = int'(bz_tb_io_pkg::io_rnd(100));
    id   = int'(bz_tb_io_pkg::io_rnd(3));
    while (u_io.outstanding() >= 16) @(posedge clk);
    if (pick < 30) begin
      // a tracked line has one writer id, so its writes show in AW order
      int k;
      k = int'(bz_tb_io_pkg::io_rnd(4));
      if (bz_tb_io_pkg::io_chance(50)) void'(ord_write(k, tracked[k], io_pattern(tracked[k], 8000 + i),
                                                      bz_tb_io_pkg::io_chance(50) ? '1 : io_bytes(int'(bz_tb_io_pkg::io_rnd(40)), 24)));
      else reads.push_back(io_read(8 + id, tracked[k]));
      if (bz_tb_io_pkg::io_chance(60)) begin
        push(48 + int'(bz_tb_io_pkg::io_rnd(16)), CMD_RD_ONCE, tracked[k]);
        reader_ops++;
      end
    end else begin
      la = footprint[bz_tb_io_pkg::io_rnd(footprint.size())];
      if (pick < 60) void'(io_read(4 + id, la));
      else void'(io_write(id, la, io_pattern(la, 9000 + i), pick < 80 ? '1 : io_bytes(int'(bz_tb_io_pkg::io_rnd(50)), 13)));
    end
    repeat (bz_tb_io_pkg::io_rnd(6)) @(posedge clk);
  end
  io_wait_all(60000);
  wait_idle(300000);
  foreach (reads[i]) ord_check_io(reads[i], "random read of a tracked line");
  for (int a = 48; a < N; a++) begin
    foreach (result_q[a][n]) begin
      result_t r;
      r = result_q[a][n];
      for (int k = 0; k < 4; k++)
        if (r.la == tracked[k] && r.data)
          ord_check(r.la, r.value, r.sent, r.done, $sformatf("random ReadOnce of agent %0d", a));
    end
  end
  for (int k = 0; k < 4; k++) expect_io_line(tracked[k], ord_final(tracked[k]), "tracked line after the mix");
  $display("random mix: %0d reads of tracked lines checked against AW order, %0d agent ReadOnce issued", ord_checked,
           reader_ops);
endtask

// Entries free one at a time while writes and reads both wait, and the two kinds take them in turn.
task automatic test_io_order_entry_turns();
  logic [39:0] held[8];
  logic [39:0] write_lines[4];
  logic [39:0] read_lines[4];
  logic [511:0] value;
  longint taken[$];
  bit kinds[$];
  longint start;
  int mark;
  int repeats;
  string order;
  bz_tb_io_pkg::bz_tb_io_txn slow[$];
  bz_tb_io_pkg::bz_tb_io_txn writes[4];
  bz_tb_io_pkg::bz_tb_io_txn reads[4];
  mesh_fixed = 1;
  wait_home_ready();
  for (int i = 0; i < 8; i++) begin
    held[i] = line_of_slice(46848 + i);
    io_own_modified(i, held[i], value);
    ord_start(held[i], value);
  end
  for (int i = 0; i < 4; i++) begin
    write_lines[i] = line_of_slice(46864 + i);
    read_lines[i]  = line_of_slice(46872 + i);
    io_own_modified(8 + i, write_lines[i], value);
    ord_start(write_lines[i], value);
    io_own_modified(12 + i, read_lines[i], value);
    ord_start(read_lines[i], value);
  end

  // Requests that take a freed entry meet slow owners too and keep it, so every entry is
  // freed by one of the eight held requests and taken by exactly one waiter.
  for (int i = 8; i < 16; i++) snoop_delay_extra[i] = 3000;

  // Four writes and four reads hold the eight entries and free them about 120 cycles apart.
  // The reads are issued later, so their owners answer that much sooner.
  for (int i = 0; i < 8; i += 2) snoop_delay_extra[i] = 400 + 120 * i;
  mark  = proto_snoops.size();
  start = cycle;
  for (int i = 0; i < 8; i += 2) slow.push_back(ord_write(i / 2, held[i], io_pattern(held[i], 11 + i), io_bytes(i, 20)));
  for (int i = 0; i < 8; i += 2) while (proto_targets(held[i], `BZ_SNP_INV, mark) == '0) @(posedge clk);
  for (int i = 1; i < 8; i += 2) snoop_delay_extra[i] = 400 + 120 * i - int'(cycle - start);
  for (int i = 1; i < 8; i += 2) slow.push_back(io_read(i / 2, held[i]));
  for (int i = 1; i < 8; i += 2) while (proto_targets(held[i], `BZ_SNP_COPY, mark) == '0) @(posedge clk);

  // then four writes with all their data and four reads wait
  for (int i = 0; i < 4; i++) writes[i] = ord_write(4 + i, write_lines[i], io_pattern(write_lines[i], 21 + i));
  for (int i = 0; i < 4; i++) reads[i] = io_read(4 + i, read_lines[i]);
  io_wait_all(20000);
  wait_idle();
  for (int i = 0; i < 16; i++) snoop_delay_extra[i] = 0;

  // a write takes its entry when its snoop leaves, a read when its AR is accepted
  for (int i = 0; i < 4; i++) begin
    longint at;
    at = io_order_first_snoop(write_lines[i], mark);
    if (at < 0) tb_error($sformatf("waiting write to line %h was never snooped", write_lines[i]));
    taken.push_back(at);
    kinds.push_back(1);
    taken.push_back(reads[i].accepted);
    kinds.push_back(0);
  end
  for (int i = 0; i < taken.size(); i++) begin
    for (int j = i + 1; j < taken.size(); j++) begin
      if (taken[j] < taken[i]) begin
        longint t;
        bit k;
        t = taken[i];
        taken[i] = taken[j];
        taken[j] = t;
        k = kinds[i];
        kinds[i] = kinds[j];
        kinds[j] = k;
      end
    end
  end
  order   = "";
  repeats = 0;
  foreach (taken[i]) begin
    order = {order, $sformatf(" %s@%0d", kinds[i] ? "W" : "R", taken[i])};
    // a repeat counts only while the other kind still had a request waiting
    if (i > 0 && kinds[i] == kinds[i-1]) begin
      bit other_waits;
      other_waits = 0;
      for (int j = i + 1; j < taken.size(); j++) if (kinds[j] != kinds[i]) other_waits = 1;
      if (other_waits) repeats++;
    end
  end
  $display("entries taken by the waiting writes (W) and reads (R):%s", order);
  order = "";
  for (int i = 0; i < 8; i++) order = {order, $sformatf(" %s@%0d", i % 2 == 0 ? "W" : "R", proto_last_answer(held[i], i % 2 == 0 ? `BZ_SNP_INV : `BZ_SNP_COPY, mark))};
  $display("snoop answers of the writes (W) and reads (R) holding the entries:%s", order);
  if (repeats > 0)
    tb_error($sformatf("waiting reads and writes did not take the freed entries in turn (%0d repeats):%s", repeats, order));

  foreach (slow[i]) expect_io_resp(slow[i], `BZ_AXI_RESP_OKAY, "request holding an entry");
  foreach (slow[i]) if (!slow[i].write) ord_check_io(slow[i], "read holding an entry");
  for (int i = 0; i < 4; i++) begin
    expect_io_resp(writes[i], `BZ_AXI_RESP_OKAY, "write waiting for an entry");
    expect_io_resp(reads[i], `BZ_AXI_RESP_OKAY, "read waiting for an entry");
    ord_check_io(reads[i], "read waiting for an entry");
    io_order_final(write_lines[i], ord_final(write_lines[i]), 40, "write waiting for an entry");
  end
  for (int i = 0; i < 8; i += 2) io_order_final(held[i], ord_final(held[i]), 40, "write holding an entry");
endtask

// each test runs from an initial block of its own, so that no dispatch function holds them all
event  io_order_go;
string io_order_name;
bit    io_order_busy = 0;

initial begin
  @(io_order_go);
  if (io_order_name == "io_order_same_line") begin
    test_io_order_same_line();
    io_order_busy = 0;
  end
end

initial begin
  @(io_order_go);
  if (io_order_name == "io_order_same_id") begin
    test_io_order_same_id();
    io_order_busy = 0;
  end
end

initial begin
  @(io_order_go);
  if (io_order_name == "io_order_drain") begin
    test_io_order_drain();
    io_order_busy = 0;
  end
end

initial begin
  @(io_order_go);
  if (io_order_name == "io_order_recall") begin
    test_io_order_recall();
    io_order_busy = 0;
  end
end

initial begin
  @(io_order_go);
  if (io_order_name == "io_order_entries_full") begin
    test_io_order_entries_full();
    io_order_busy = 0;
  end
end

initial begin
  @(io_order_go);
  if (io_order_name == "rnd_io_order_full") begin
    test_rnd_io_order_full();
    io_order_busy = 0;
  end
end

initial begin
  @(io_order_go);
  if (io_order_name == "io_order_first_cycle") begin
    test_io_order_first_cycle();
    io_order_busy = 0;
  end
end

initial begin
  @(io_order_go);
  if (io_order_name == "io_order_latency") begin
    test_io_order_latency();
    io_order_busy = 0;
  end
end

initial begin
  @(io_order_go);
  if (io_order_name == "rnd_io_order_mix") begin
    test_rnd_io_order_mix();
    io_order_busy = 0;
  end
end

initial begin
  @(io_order_go);
  if (io_order_name == "io_order_entry_turns") begin
    test_io_order_entry_turns();
    io_order_busy = 0;
  end
end

task automatic run_io_order(string name);
  io_order_name = name;
  io_order_busy = 1;
  bz_tb_io_pkg::io_seed(longint'(rnd(32'h7fff_ffff)) + 1);
  -> io_order_go;
  wait (!io_order_busy);
endtask
