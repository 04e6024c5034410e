// inbound data at the home
localparam int WATCH_REQUEST = 0;
localparam int WATCH_IO_READ = 1;
localparam int WATCH_IO_WRITE = 2;
localparam int WATCH_ATOMIC_DATA = 3;
localparam int WATCH_MEMORY_DATA = 4;

longint data_flits;
longint data_run;
longint data_run_max;
longint data_last_cycle;
longint data_beat1_first;
longint data_interleaved;
longint data_send_data;
bit [1:0] data_open[int];
longint data_line_cycles[$];
longint data_atomic_cycles[$];

// arrival of one owner's line and of the access that follows it
logic [39:0] data_watch_la;
int data_watch_node = -1;
int data_watch_agent = -1;
int data_watch_kind = WATCH_REQUEST;
longint data_watch_beats[$];
longint data_watch_access;
int data_offsets[int];

function automatic void data_stats_clear();
  data_flits       = 0;
  data_run         = 0;
  data_run_max     = 0;
  data_last_cycle  = -2;
  data_beat1_first = 0;
  data_interleaved = 0;
  data_send_data   = 0;
  data_open.delete();
  data_line_cycles.delete();
  data_atomic_cycles.delete();
endfunction

always @(posedge clk) begin
  if (rst_n && m_rsp_valid && m_rsp_flit[`BZ_RSP_OP] == `BZ_RSP_SEND_DATA) data_send_data++;
  if (!rst_n) begin
    data_open.delete();
    data_run = 0;
  end else if (s_dat_valid) begin
    int k;
    int others;
    data_flits++;
    data_run = data_last_cycle == cycle - 1 ? data_run + 1 : 1;
    if (data_run > data_run_max) data_run_max = data_run;
    data_last_cycle = cycle;
    if (s_dat_flit[`BZ_DAT_OP] == `BZ_DAT_ATOMIC_DATA) begin
      data_atomic_cycles.push_back(cycle);
    end else begin
      data_line_cycles.push_back(cycle);
      k = int'({s_dat_flit[`BZ_DAT_OP], s_dat_flit[`BZ_DAT_NODE], s_dat_flit[`BZ_DAT_HID]});
      others = data_open.size() - (data_open.exists(k) ? 1 : 0);
      if (others > 0) data_interleaved++;
      if (!data_open.exists(k)) begin
        data_open[k] = 2'b00;
        if (s_dat_flit[`BZ_DAT_BEAT]) data_beat1_first++;
      end
      data_open[k][s_dat_flit[`BZ_DAT_BEAT]] = 1'b1;
      if (data_open[k] == 2'b11) data_open.delete(k);
    end
  end
end

always @(posedge clk) begin
  if (rst_n && data_watch_node >= 0) begin
    if (s_dat_valid && int'(s_dat_flit[`BZ_DAT_NODE]) == data_watch_node &&
        s_dat_flit[`BZ_DAT_OP] inside {`BZ_DAT_WB_DATA, `BZ_DAT_SNP_DATA})
      data_watch_beats.push_back(cycle);
    if (data_watch_access < 0) begin
      case (data_watch_kind)
        WATCH_REQUEST:
        if (s_req_valid && int'(s_req_flit[`BZ_REQ_SRC]) == data_watch_agent &&
            s_req_flit[`BZ_REQ_LA] == data_watch_la)
          data_watch_access = cycle;
        WATCH_IO_READ:
        if (s_axi_arvalid && s_axi_arready && s_axi_araddr[`BZ_PA_W-1:`BZ_OFF_W] == data_watch_la)
          data_watch_access = cycle;
        WATCH_IO_WRITE: if (s_axi_wvalid && s_axi_wready && s_axi_wlast) data_watch_access = cycle;
        WATCH_ATOMIC_DATA, WATCH_MEMORY_DATA:
        if (s_dat_valid && s_dat_flit[`BZ_DAT_OP] == `BZ_DAT_ATOMIC_DATA &&
            int'(s_dat_flit[`BZ_DAT_NODE]) == data_watch_agent)
          data_watch_access = cycle;
        default: ;
      endcase
    end
    if (data_watch_kind == WATCH_MEMORY_DATA && m_axi_rvalid && m_axi_rready && m_axi_rlast)
      data_watch_beats.push_back(cycle);
  end
end

function automatic void data_watch_start(logic [39:0] la, int node, int agent, int kind);
  data_watch_la     = la;
  data_watch_node   = node;
  data_watch_agent  = agent;
  data_watch_kind   = kind;
  data_watch_access = -1;
  data_watch_beats.delete();
endfunction

// offset of the access from the last data beat, counted in data_offsets
function automatic void data_watch_end(string what);
  longint last;
  data_watch_node = -1;
  if (data_watch_access < 0 || data_watch_beats.size() == 0) begin
    $display("[%0d] %s: access %0d, %0d data beats seen", cycle, what, data_watch_access,
             data_watch_beats.size());
    return;
  end
  last = data_watch_beats[0];
  foreach (data_watch_beats[i]) if (data_watch_beats[i] > last) last = data_watch_beats[i];
  if (data_offsets.exists(int'(data_watch_access - last))) data_offsets[int'(data_watch_access - last)]++;
  else data_offsets[int'(data_watch_access - last)] = 1;
endfunction

// the sweep must have reached every offset asked for
function automatic void data_expect_offsets(int wanted[$], string what);
  string seen;
  seen = "";
  foreach (data_offsets[o]) seen = {seen, $sformatf(" %0d:%0d", o, data_offsets[o])};
  $display("%s: access offsets from the last data beat (offset:count)%s", what, seen);
  foreach (wanted[i])
  if (!data_offsets.exists(wanted[i]))
    tb_error($sformatf("%s: no access %0d cycles after the last data beat", what, wanted[i]));
endfunction

function automatic void data_expect_near(int reach, string what);
  bit near;
  string seen;
  near = 0;
  seen = "";
  foreach (data_offsets[o]) begin
    seen = {seen, $sformatf(" %0d:%0d", o, data_offsets[o])};
    if (o >= -reach && o <= reach) near = 1;
  end
  $display("%s: access offsets from the last data beat (offset:count)%s", what, seen);
  if (!near) tb_error($sformatf("%s: no access within %0d cycles of the last data beat", what, reach));
endfunction

function automatic void data_report(string what);
  $display("%s: %0d data flits in, longest back-to-back run %0d, %0d messages with beat 1 first, %0d flits interleaved",
           what, data_flits, data_run_max, data_beat1_first, data_interleaved);
endfunction

// helpers

// The agent's own store repeats one 64-bit word, so both beats of its line are equal and a
// beat written with the other beat's data would go unseen. A second store of a line whose
// every byte differs is made here the way the agent stores, while the line is idle.
function automatic void data_store(int a, logic [39:0] la, logic [511:0] value);
  if (state_of(a, la) != ST_M || bz_tb_agent_pkg::models[a].line_busy(la)) begin
    tb_error($sformatf("agent %0d cannot store to %h in state %0d", a, la, state_of(a, la)));
    return;
  end
  bz_tb_agent_pkg::models[a].cache_data[la] = value;
  last_value[la] = value;
  bz_tb_sb_pkg::sb_store(a, la, value);
endfunction

task automatic data_own(int owners[$], logic [39:0] lines[$], output logic [511:0] values[$]);
  foreach (owners[i]) begin
    push(owners[i], CMD_RD_UNIQUE, lines[i]);
    push(owners[i], CMD_STORE, lines[i]);
  end
  wait_idle();
  values.delete();
  foreach (lines[i]) begin
    expect_state(owners[i], lines[i], ST_M, "owner before the access");
    data_store(owners[i], lines[i], io_pattern(lines[i], 7000 + owners[i]));
    values.push_back(last_value[lines[i]]);
  end
endtask

function automatic void data_expect_done(int a, cmd_op_e cmd, logic [39:0] la, string what);
  result_t r;
  r = last_result(a);
  if (r.op != cmd || r.la != la || r.err)
    tb_error($sformatf("%s: agent %0d last completed %s of %h err %0d, expected %s of %h", what, a, cmd_name(r.op),
                       r.la, r.err, cmd_name(cmd), la));
endfunction

// strobes of a partial write, chosen by index
function automatic logic [63:0] data_strobes(int index);
  case (index % 16)
    0: return io_bytes(0, 32);
    1: return io_bytes(32, 32);
    2: return io_bytes(31, 2);
    3: return io_bytes(31, 1);
    4: return io_bytes(32, 1);
    5: return io_bytes(0, 1);
    6: return io_bytes(63, 1);
    7: return io_bytes(0, 63);
    8: return io_bytes(1, 63);
    9: return 64'h5555_5555_5555_5555;
    10: return 64'haaaa_aaaa_aaaa_aaaa;
    11: return io_bytes(16, 32);
    12: return io_bytes((index * 7) % 64, 1);
    13: return 64'h8000_0001_8000_0001;
    14: return 64'h0000_00ff_ff00_0000;
    default: return {bz_tb_sb_pkg::sb_mix32(32'(index)), bz_tb_sb_pkg::sb_mix32(32'(index) ^ 32'h0dd5)};
  endcase
endfunction

// atomic result, written out apart from the scoreboard's
function automatic logic [63:0] data_atomic_new(int aop, bit wide, logic [63:0] old, logic [63:0] operand,
                                                logic [63:0] compare);
  logic [63:0] mask;
  logic [63:0] a;
  logic [63:0] b;
  logic [63:0] c;
  logic signed [63:0] sa;
  logic signed [63:0] sb;
  logic [63:0] result;
  mask = wide ? 64'hffff_ffff_ffff_ffff : 64'h0000_0000_ffff_ffff;
  a    = old & mask;
  b    = operand & mask;
  c    = compare & mask;
  sa   = wide ? signed'(a) : signed'({{32{a[31]}}, a[31:0]});
  sb   = wide ? signed'(b) : signed'({{32{b[31]}}, b[31:0]});
  case (aop)
    0: result = a + b;
    1: result = sa < sb ? a : b;
    2: result = sa > sb ? a : b;
    3: result = a < b ? a : b;
    4: result = a > b ? a : b;
    5: result = b;
    default: result = a == c ? b : a;
  endcase
  return result & mask;
endfunction

typedef struct {
  int          aop;
  bit          wide;
  int          offset;
  logic [63:0] operand;
  logic [63:0] compare;
} data_atomic_t;

// an aligned operation drawn from index, comparing with the line for every other CAS
function automatic data_atomic_t data_atomic_pick(int index, logic [511:0] line);
  int aops[7] = '{0, 5, 6, 4, 1, 2, 3};
  data_atomic_t x;
  x.aop     = aops[index % 7];
  x.wide    = index % 2 == 1;
  x.offset  = x.wide ? 8 * ((index / 2) % 8) : 4 * ((index * 5) % 16);
  x.operand = {bz_tb_sb_pkg::sb_mix32(32'(index) ^ 32'h0a70), bz_tb_sb_pkg::sb_mix32(32'(index) ^ 32'h0b71)};
  x.compare = {bz_tb_sb_pkg::sb_mix32(32'(index) ^ 32'h0c72), bz_tb_sb_pkg::sb_mix32(32'(index) ^ 32'h0d73)};
  if (x.aop == 6 && index % 4 < 2) x.compare = get_bytes(line, x.offset, x.wide ? 8 : 4);
  return x;
endfunction

function automatic logic [511:0] data_atomic_line(data_atomic_t x, logic [511:0] line);
  logic [63:0] old;
  old = get_bytes(line, x.offset, x.wide ? 8 : 4);
  return put_bytes(line, x.offset, x.wide ? 8 : 4, data_atomic_new(x.aop, x.wide, old, x.operand, x.compare));
endfunction

// a WriteBack followed by a read of its line from another agent or the I/O port
task automatic test_data_writeback_read(int kind, longint base, string what);
  data_offsets.delete();
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 20;
  wait_home_ready();
  bz_tb_io_pkg::io_seed(longint'(rnd(32'h7fff_ffff)) + 1);
  for (int batch = 0; batch < 8; batch++) begin
    int owners[$];
    logic [39:0] lines[$];
    logic [511:0] values[$];
    for (int i = 0; i < 8; i++) begin
      owners.push_back(i);
      lines.push_back(line_of_slice(base + longint'(8 * batch + i)));
    end
    data_own(owners, lines, values);
    for (int i = 0; i < 8; i++) begin
      int gap;
      int reader;
      int next_reader;
      string step;
      bz_tb_io_pkg::bz_tb_io_txn t;
      gap     = 8 * batch + i - 4;
      reader  = 16 + i;
      next_reader = 32 + i;
      step    = $sformatf("%s, gap %0d", what, gap);
      data_watch_start(lines[i], i, reader, kind < 0 ? WATCH_IO_READ : WATCH_REQUEST);
      if (gap < 0) push(i, CMD_WAIT, lines[i], -gap);
      push(i, CMD_WRITEBACK, lines[i]);
      if (kind >= 0) begin
        if (gap > 0) push(reader, CMD_WAIT, lines[i], gap);
        push(reader, cmd_op_e'(kind), lines[i]);
      end else begin
        if (gap > 0) repeat (gap) @(posedge clk);
        t = io_read(i, lines[i]);
      end
      io_wait_all();
      wait_idle();
      data_watch_end(step);

      data_expect_done(i, CMD_WRITEBACK, lines[i], step);
      if (kind >= 0) begin
        data_expect_done(reader, cmd_op_e'(kind), lines[i], step);
        expect_value(reader, values[i], step);
      end else begin
        expect_io_resp(t, `BZ_AXI_RESP_OKAY, step);
        expect_io_read(t, values[i], step);
      end
      op(next_reader, CMD_RD_SHARED, lines[i]);
      expect_value(next_reader, values[i], {step, ", next reader"});
      expect_memory(lines[i], values[i], step);
    end
  end
  data_expect_offsets('{0, 1}, what);
endtask

// an owner's copy to home after SnpFwdShared, then an I/O partial write of the line
task automatic test_data_copy_home_io_partial();
  data_offsets.delete();
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 20;
  wait_home_ready();
  for (int batch = 0; batch < 8; batch++) begin
    int owners[$];
    logic [39:0] lines[$];
    logic [511:0] values[$];
    for (int i = 0; i < 8; i++) begin
      owners.push_back(i);
      lines.push_back(line_of_slice(9200 + longint'(8 * batch + i)));
    end
    data_own(owners, lines, values);
    for (int i = 0; i < 8; i++) begin
      int gap;
      int requester;
      int next_reader;
      logic [63:0] strobes;
      logic [511:0] merged;
      logic [511:0] got;
      string step;
      bz_tb_io_pkg::bz_tb_io_txn t;
      gap       = 8 * batch + i - 4;
      requester = 16 + i;
      next_reader   = 32 + i;
      strobes   = data_strobes(gap + 4);
      merged    = bz_tb_io_pkg::merge(values[i], io_pattern(lines[i], gap + 100), strobes);
      step      = $sformatf("copy to home then I/O partial write, gap %0d", gap);
      data_watch_start(lines[i], i, -1, WATCH_IO_WRITE);
      if (gap < 0) push(requester, CMD_WAIT, lines[i], -gap);
      push(requester, CMD_RD_SHARED, lines[i]);
      if (gap > 0) repeat (gap) @(posedge clk);
      t = io_write(i, lines[i], io_pattern(lines[i], gap + 100), strobes);
      io_wait_all();
      wait_idle();
      data_watch_end(step);

      expect_io_resp(t, `BZ_AXI_RESP_OKAY, step);
      data_expect_done(requester, CMD_RD_SHARED, lines[i], step);
      got = last_result(requester).value;
      if (got != values[i] && got != merged)
        tb_error($sformatf("%s: requester read %h, neither the owner's line %h nor the merged line %h", step,
                           got[63:0], values[i][63:0], merged[63:0]));
      expect_state(i, lines[i], ST_I, step);
      expect_state(requester, lines[i], got == values[i] && got != merged ? ST_I : ST_E, step);
      expect_io_line(lines[i], merged, {step, ", I/O read after B"});
      op(next_reader, CMD_RD_SHARED, lines[i]);
      expect_value(next_reader, merged, {step, ", next reader"});
      expect_memory(lines[i], merged, step);
    end
  end
  data_expect_offsets('{0, 1}, "copy to home then I/O partial write");
endtask

// an owner's copy to home after SnpFwdShared, then another agent's request or an I/O read
task automatic test_data_copy_home_next(bit io, longint base);
  int kinds[$];
  string what;
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 20;
  wait_home_ready();
  if (io) kinds = '{-1};
  else kinds = '{int'(CMD_RD_SHARED), int'(CMD_RD_UNIQUE), int'(CMD_RD_ONCE)};
  foreach (kinds[k]) begin
    data_offsets.delete();
    what = io ? "copy to home then I/O read" :
        $sformatf("copy to home then %s", cmd_name(cmd_op_e'(kinds[k])));
    for (int batch = 0; batch < 8; batch++) begin
      int owners[$];
      logic [39:0] lines[$];
      logic [511:0] values[$];
      for (int i = 0; i < 8; i++) begin
        owners.push_back(i);
        lines.push_back(line_of_slice(base + longint'(64 * k + 8 * batch + i)));
      end
      data_own(owners, lines, values);
      for (int i = 0; i < 8; i++) begin
        int gap;
        int first;
        int second;
        int next_reader;
        string step;
        bz_tb_io_pkg::bz_tb_io_txn t;
        gap     = 8 * batch + i - 4;
        first   = 16 + i;
        second  = 24 + i;
        next_reader = 32 + i;
        step    = $sformatf("%s, gap %0d", what, gap);
        data_watch_start(lines[i], i, second, io ? WATCH_IO_READ : WATCH_REQUEST);
        if (gap < 0) push(first, CMD_WAIT, lines[i], -gap);
        push(first, CMD_RD_SHARED, lines[i]);
        if (io) begin
          if (gap > 0) repeat (gap) @(posedge clk);
          t = io_read(i, lines[i]);
        end else begin
          if (gap > 0) push(second, CMD_WAIT, lines[i], gap);
          push(second, cmd_op_e'(kinds[k]), lines[i]);
        end
        io_wait_all();
        wait_idle();
        data_watch_end(step);

        data_expect_done(first, CMD_RD_SHARED, lines[i], step);
        expect_value(first, values[i], step);
        if (io) begin
          expect_io_resp(t, `BZ_AXI_RESP_OKAY, step);
          expect_io_read(t, values[i], step);
        end else begin
          data_expect_done(second, cmd_op_e'(kinds[k]), lines[i], step);
          expect_value(second, values[i], step);
        end
        op(next_reader, CMD_RD_SHARED, lines[i]);
        expect_value(next_reader, values[i], {step, ", next reader"});
        expect_memory(lines[i], values[i], step);
      end
    end
    data_expect_offsets('{0, 1}, what);
  end
endtask

// partial writes merged with the owner's dirty line, one at a time and eight at once
task automatic test_data_io_partial_strobes();
  wait_home_ready();
  bz_tb_io_pkg::io_seed(longint'(rnd(32'h7fff_ffff)) + 1);
  for (int round = 0; round < 6; round++) begin
    int owners[$];
    logic [39:0] lines[$];
    logic [511:0] values[$];
    logic [63:0] strobes[8];
    logic [63:0] zero;
    bz_tb_io_pkg::bz_tb_io_txn t[8];
    string what;
    mesh_fixed = round < 2;
    mesh_delay_max = 4;
    for (int i = 0; i < 8; i++) begin
      owners.push_back(8 * (round % 2) + i);
      lines.push_back(line_of_slice(9600 + longint'(8 * round + i)));
      strobes[i] = data_strobes(8 * round + i);
    end
    // all-zero strobes, a partial write that keeps the dirty line, and all ones
    zero = '0;
    if (round == 2) strobes[3] = zero;
    if (round == 3) strobes[5] = '1;
    data_own(owners, lines, values);
    for (int i = 0; i < 8; i++) begin
      if (round == 0) begin
        t[i] = io_write(i, lines[i], io_pattern(lines[i], 300 + i), strobes[i]);
        io_wait_all();
      end else begin
        t[i] = io_write(i, lines[i], io_pattern(lines[i], 300 + 8 * round + i), strobes[i]);
      end
    end
    io_wait_all();
    wait_idle();
    for (int i = 0; i < 8; i++) begin
      logic [511:0] merged;
      what   = $sformatf("partial write round %0d line %0d strobes %h", round, i, strobes[i]);
      merged = bz_tb_io_pkg::merge(values[i], io_pattern(lines[i], round == 0 ? 300 + i : 300 + 8 * round + i),
                                   strobes[i]);
      expect_io_resp(t[i], `BZ_AXI_RESP_OKAY, what);
      expect_state(owners[i], lines[i], ST_I, what);
      expect_io_line(lines[i], merged, {what, ", I/O read after B"});
      op(40 + i, CMD_RD_SHARED, lines[i]);
      expect_value(40 + i, merged, {what, ", next reader"});
      expect_memory(lines[i], merged, what);
    end
  end
endtask

// many lines of data back to back at the home, from write-backs, copies to home,
// partial writes and I/O reads launched in one cycle
task automatic test_data_back_to_back(bit reorder);
  wait_home_ready();
  bz_tb_io_pkg::io_seed(longint'(rnd(32'h7fff_ffff)) + 1);
  mem_fixed      = 1;
  mem_latency    = 20;
  mesh_delay_max = 6;
  data_stats_clear();
  for (int round = 0; round < 6; round++) begin
    int owners[$];
    logic [39:0] lines[$];
    logic [511:0] values[$];
    logic [63:0] strobes[16];
    bz_tb_io_pkg::bz_tb_io_txn t[16];
    int roles[16];
    mesh_fixed = 1;
    for (int j = 0; j < 16; j++) begin
      owners.push_back(j);
      lines.push_back(line_of_slice((reorder ? 10400 : 10000) + longint'(16 * round + j)));
      roles[j]   = round % 2 == 0 ? 0 : (j + round) % 4;
      strobes[j] = data_strobes(16 * round + j);
    end
    data_own(owners, lines, values);
    mesh_fixed = !reorder;

    // launch
    for (int j = 0; j < 16; j++) begin
      case (roles[j])
        0: push(j, CMD_WRITEBACK, lines[j]);
        1: push(16 + j, CMD_RD_SHARED, lines[j]);
        2: t[j] = io_write(j % 8, lines[j], io_pattern(lines[j], 700 + 16 * round + j), strobes[j]);
        default: t[j] = io_read(8 + j % 8, lines[j]);
      endcase
    end
    io_wait_all();
    wait_idle();
    mesh_fixed = 1;

    for (int j = 0; j < 16; j++) begin
      logic [511:0] expect_line;
      string what;
      what = $sformatf("round %0d line %0d role %0d", round, j, roles[j]);
      expect_line = values[j];
      case (roles[j])
        0: data_expect_done(j, CMD_WRITEBACK, lines[j], what);
        1: begin
          data_expect_done(16 + j, CMD_RD_SHARED, lines[j], what);
          expect_value(16 + j, values[j], what);
        end
        2: begin
          expect_io_resp(t[j], `BZ_AXI_RESP_OKAY, what);
          expect_line = bz_tb_io_pkg::merge(values[j], io_pattern(lines[j], 700 + 16 * round + j), strobes[j]);
        end
        default: begin
          expect_io_resp(t[j], `BZ_AXI_RESP_OKAY, what);
          expect_io_read(t[j], values[j], what);
          expect_state(j, lines[j], ST_M, {what, ", owner after SnpCopy"});
        end
      endcase
      if (roles[j] == 2) expect_io_line(lines[j], expect_line, {what, ", I/O read after B"});
      op(40 + j % 24, CMD_RD_SHARED, lines[j]);
      expect_value(40 + j % 24, expect_line, {what, ", next reader"});
      expect_memory(lines[j], expect_line, what);
    end
  end
  data_report(reorder ? "reordered mesh" : "fixed mesh");
  if (data_run_max < 2) tb_error("no two data flits reached the home in consecutive cycles");
  if (reorder && data_beat1_first == 0) tb_error("no line arrived with beat 1 first");
  if (reorder && data_interleaved == 0) tb_error("no beats of different lines interleaved at the home");
endtask

// an atomic and the owner's WriteBack of the same line at every spacing
task automatic test_data_atomic_writeback_same_line();
  data_offsets.delete();
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 20;
  wait_home_ready();
  for (int batch = 0; batch < 8; batch++) begin
    int owners[$];
    logic [39:0] lines[$];
    logic [511:0] values[$];
    for (int i = 0; i < 8; i++) begin
      owners.push_back(i);
      lines.push_back(line_of_slice(10800 + longint'(8 * batch + i)));
    end
    data_own(owners, lines, values);
    for (int i = 0; i < 8; i++) begin
      int gap;
      int requester;
      data_atomic_t x;
      logic [511:0] after;
      string step;
      gap       = 8 * batch + i - 4;
      requester = 16 + i;
      x         = data_atomic_pick(gap + 4, values[i]);
      after     = data_atomic_line(x, values[i]);
      step      = $sformatf("atomic %0d wide %0d offset %0d and WriteBack, gap %0d", x.aop, x.wide, x.offset, gap);
      bz_tb_agent_pkg::models[requester].atomic_data_hold = i % 4;
      data_watch_start(lines[i], i, requester, WATCH_ATOMIC_DATA);
      if (gap < 0) push(i, CMD_WAIT, lines[i], -gap);
      push(i, CMD_WRITEBACK, lines[i]);
      if (gap > 0) push(requester, CMD_WAIT, lines[i], gap);
      push_atomic(requester, lines[i], x.aop, x.wide, x.offset, x.operand, x.compare);
      wait_idle();
      bz_tb_agent_pkg::models[requester].atomic_data_hold = 0;
      data_watch_end(step);

      data_expect_done(i, CMD_WRITEBACK, lines[i], step);
      expect_atomic(requester, lines[i], get_bytes(values[i], x.offset, x.wide ? 8 : 4), step);
      expect_line(lines[i], after, step);
      op(32 + i, CMD_RD_SHARED, lines[i]);
      expect_value(32 + i, after, {step, ", next reader"});
    end
  end
  data_expect_near(1, "atomic and WriteBack of one line");
endtask

// atomics on some lines while WriteBacks of others arrive, in one burst of data
task automatic test_data_atomic_writeback_other_lines();
  int near;
  wait_home_ready();
  mem_lat_min    = 10;
  mem_lat_max    = 40;
  mesh_delay_max = 4;
  near           = 0;
  for (int round = 0; round < 8; round++) begin
    int owners[$];
    logic [39:0] lines[$];
    logic [511:0] values[$];
    logic [39:0] atomic_lines[8];
    logic [511:0] atomic_before[8];
    data_atomic_t x[8];

    // lines 0 to 7 are written back, and the even atomic lines are modified at agents 32 and up
    mesh_fixed = 1;
    for (int j = 0; j < 8; j++) begin
      owners.push_back(j);
      lines.push_back(line_of_slice(11200 + longint'(16 * round + j)));
      atomic_lines[j] = line_of_slice(11208 + longint'(16 * round + j));
    end
    for (int j = 0; j < 8; j += 2) begin
      owners.push_back(32 + j);
      lines.push_back(atomic_lines[j]);
    end
    data_own(owners, lines, values);
    for (int j = 0; j < 8; j++) begin
      atomic_before[j] = j % 2 == 0 ? values[8 + j / 2] : mem_line(atomic_lines[j]);
      x[j] = data_atomic_pick(8 * round + j, atomic_before[j]);
      bz_tb_agent_pkg::models[16 + j].atomic_data_hold = (3 * round + j) % 6;
    end

    // launch
    mesh_fixed = round % 2 == 0;
    data_stats_clear();
    for (int j = 0; j < 8; j++) begin
      push(j, CMD_WRITEBACK, lines[j]);
      push_atomic(16 + j, atomic_lines[j], x[j].aop, x[j].wide, x[j].offset, x[j].operand, x[j].compare);
    end
    wait_idle();
    mesh_fixed = 1;
    foreach (data_atomic_cycles[a])
    foreach (data_line_cycles[l])
    if (data_line_cycles[l] - data_atomic_cycles[a] inside {-1, 1}) near++;

    for (int j = 0; j < 8; j++) begin
      logic [511:0] after;
      string what;
      what = $sformatf("round %0d WriteBack %0d", round, j);
      data_expect_done(j, CMD_WRITEBACK, lines[j], what);
      expect_memory(lines[j], values[j], what);
      what  = $sformatf("round %0d atomic %0d on a %s line", round, j, j % 2 == 0 ? "modified" : "clean");
      after = data_atomic_line(x[j], atomic_before[j]);
      expect_atomic(16 + j, atomic_lines[j], get_bytes(atomic_before[j], x[j].offset, x[j].wide ? 8 : 4), what);
      expect_line(atomic_lines[j], after, what);
      if (j % 2 == 0) expect_state(32 + j, atomic_lines[j], ST_I, what);
      op(48 + j, CMD_RD_SHARED, atomic_lines[j]);
      expect_value(48 + j, after, {what, ", next reader"});
      bz_tb_agent_pkg::models[16 + j].atomic_data_hold = 0;
    end
  end
  $display("AtomicData flits in the cycle before or after a flit of line data: %0d", near);
  if (near == 0) tb_error("no AtomicData reached the home next to a flit of line data");
endtask

// AtomicData arriving late against the memory data and against the dirty line
task automatic test_data_atomic_operand_late();
  data_offsets.delete();
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 30;
  wait_home_ready();

  // line at home, AtomicData held from 0 to 63 cycles
  for (int hold = 0; hold < 64; hold++) begin
    logic [39:0] la;
    logic [511:0] initial_line;
    data_atomic_t x;
    string step;
    la     = line_of_slice(11600 + longint'(hold));
    initial_line = mem_line(la);
    x      = data_atomic_pick(hold, initial_line);
    step   = $sformatf("atomic on a line at home, AtomicData held %0d cycles", hold);
    bz_tb_agent_pkg::models[hold % 8].atomic_data_hold = hold;
    data_watch_start(la, hold % 8, hold % 8, WATCH_MEMORY_DATA);
    push_atomic(hold % 8, la, x.aop, x.wide, x.offset, x.operand, x.compare);
    wait_idle();
    bz_tb_agent_pkg::models[hold % 8].atomic_data_hold = 0;
    data_watch_end(step);
    expect_atomic(hold % 8, la, get_bytes(initial_line, x.offset, x.wide ? 8 : 4), step);
    expect_line(la, data_atomic_line(x, initial_line), step);
  end
  data_expect_offsets('{0, 1}, "AtomicData after the memory data");

  // dirty line from the owner, with the owner's answer or the AtomicData held back
  data_offsets.delete();
  for (int batch = 0; batch < 8; batch++) begin
    int owners[$];
    logic [39:0] lines[$];
    logic [511:0] values[$];
    for (int i = 0; i < 8; i++) begin
      owners.push_back(i);
      lines.push_back(line_of_slice(11700 + longint'(8 * batch + i)));
    end
    data_own(owners, lines, values);
    for (int i = 0; i < 8; i++) begin
      int skew;
      data_atomic_t x;
      string step;
      skew = 8 * batch + i - 32;
      x    = data_atomic_pick(skew + 35, values[i]);
      step = $sformatf("atomic on a modified line, AtomicData skewed by %0d cycles", skew);
      snoop_delay_extra[i] = skew < 0 ? -skew : 0;
      bz_tb_agent_pkg::models[16 + i].atomic_data_hold = skew > 0 ? skew : 0;
      data_watch_start(lines[i], i, 16 + i, WATCH_ATOMIC_DATA);
      push_atomic(16 + i, lines[i], x.aop, x.wide, x.offset, x.operand, x.compare);
      wait_idle();
      snoop_delay_extra[i] = 0;
      bz_tb_agent_pkg::models[16 + i].atomic_data_hold = 0;
      data_watch_end(step);
      expect_atomic(16 + i, lines[i], get_bytes(values[i], x.offset, x.wide ? 8 : 4), step);
      expect_line(lines[i], data_atomic_line(x, values[i]), step);
      expect_state(i, lines[i], ST_I, step);
    end
  end
  data_expect_offsets('{1}, "AtomicData against the dirty line");
endtask

// I/O reads answered by SnpCopy with the owner's line
task automatic test_data_io_read_snoop_copy();
  wait_home_ready();
  bz_tb_io_pkg::io_seed(longint'(rnd(32'h7fff_ffff)) + 1);
  mem_fixed   = 1;
  mem_latency = 20;

  // one read at a time, the owner answering after 0 to 31 cycles
  for (int batch = 0; batch < 4; batch++) begin
    int owners[$];
    logic [39:0] lines[$];
    logic [511:0] values[$];
    mesh_fixed = 1;
    for (int i = 0; i < 8; i++) begin
      owners.push_back(i);
      lines.push_back(line_of_slice(12000 + longint'(8 * batch + i)));
    end
    data_own(owners, lines, values);
    for (int i = 0; i < 8; i++) begin
      string step;
      bz_tb_io_pkg::bz_tb_io_txn t;
      step = $sformatf("I/O read of a modified line, owner answers after %0d cycles", 8 * batch + i);
      snoop_delay_extra[i] = 8 * batch + i;
      t = io_read(i, lines[i]);
      io_wait_all();
      wait_idle();
      snoop_delay_extra[i] = 0;
      expect_io_resp(t, `BZ_AXI_RESP_OKAY, step);
      expect_io_read(t, values[i], step);
      expect_state(i, lines[i], ST_M, step);

      // the owner writes again and the next read sees it
      op(i, CMD_STORE, lines[i]);
      data_store(i, lines[i], io_pattern(lines[i], 7100 + 8 * batch + i));
      t = io_read(i, lines[i]);
      io_wait_all();
      wait_idle();
      expect_io_read(t, last_value[lines[i]], {step, ", after a second store"});
    end
  end

  // an exclusive clean owner returns the memory line
  for (int i = 0; i < 8; i++) begin
    logic [39:0] la;
    bz_tb_io_pkg::bz_tb_io_txn t;
    la = line_of_slice(12040 + longint'(i));
    op(i, CMD_RD_UNIQUE, la);
    snoop_delay_extra[i] = 3 * i;
    t = io_read(i, la);
    io_wait_all();
    wait_idle();
    snoop_delay_extra[i] = 0;
    expect_io_read(t, mem_line(la), $sformatf("I/O read of an exclusive line, owner %0d", i));
    expect_state(i, la, ST_E, "exclusive owner after SnpCopy");
  end

  // eight reads at once, their lines coming back interleaved
  data_stats_clear();
  for (int round = 0; round < 6; round++) begin
    int owners[$];
    logic [39:0] lines[$];
    logic [511:0] values[$];
    bz_tb_io_pkg::bz_tb_io_txn t[8];
    mesh_fixed = 1;
    for (int i = 0; i < 8; i++) begin
      owners.push_back(16 + i);
      lines.push_back(line_of_slice(12100 + longint'(8 * round + i)));
    end
    data_own(owners, lines, values);
    mesh_fixed = round % 2 == 1;
    for (int i = 0; i < 8; i++) t[i] = io_read(i, lines[i]);
    io_wait_all();
    wait_idle();
    mesh_fixed = 1;
    for (int i = 0; i < 8; i++) begin
      expect_io_resp(t[i], `BZ_AXI_RESP_OKAY, $sformatf("I/O read %0d of round %0d", i, round));
      expect_io_read(t[i], values[i], $sformatf("I/O read %0d of round %0d", i, round));
    end
  end
  data_report("eight I/O reads at once");
  if (data_interleaved == 0) tb_error("no SnpData beats of different lines interleaved at the home");
endtask

// more lines of data in flight than the data buffer holds, with the memory stalled
task automatic test_data_buffer_full();
  longint stalled_flits;
  wait_home_ready();
  bz_tb_io_pkg::io_seed(longint'(rnd(32'h7fff_ffff)) + 1);
  mem_lat_min    = 10;
  mem_lat_max    = 60;
  mesh_delay_max = 4;
  for (int round = 0; round < 3; round++) begin
    int owners[$];
    logic [39:0] lines[$];
    logic [511:0] values[$];
    logic [39:0] fresh[8];
    logic [63:0] strobes[8];
    bz_tb_io_pkg::bz_tb_io_txn t[8];
    longint base;
    base = 12400 + 64 * longint'(round);
    mesh_fixed = 1;
    mem_bp_pct = 0;
    for (int a = 0; a < 56; a++) begin
      if (a >= 40 && a < 48) continue;
      owners.push_back(a);
      lines.push_back(line_of_slice(base + longint'(a)));
    end
    data_own(owners, lines, values);
    for (int i = 0; i < 8; i++) begin
      fresh[i]   = line_of_slice(base + 56 + longint'(i));
      strobes[i] = data_strobes(8 * round + i + 3);
    end

    // the memory takes nothing while the data arrives
    mesh_fixed = round == 0;
    mem_bp_pct = 100;
    data_stats_clear();
    for (int k = 0; k < owners.size(); k++) begin
      int a;
      a = owners[k];
      if (a < 32) push(a, CMD_WRITEBACK, lines[k]);
      else if (a < 40) push(a + 8, CMD_RD_SHARED, lines[k]);
      else t[a - 48] = io_write(a - 48, lines[k], io_pattern(lines[k], 900 + a), strobes[a - 48]);
    end
    for (int i = 0; i < 8; i++) push(56 + i, CMD_RD_UNIQUE, fresh[i]);
    repeat (1500) @(posedge clk);
    stalled_flits = data_flits;
    $display("round %0d: %0d SendData for 32 WriteBacks while the memory was stalled", round, data_send_data);
    mem_bp_pct = round == 2 ? 30 : 0;
    io_wait_all(60000);
    wait_idle(100000);
    mem_bp_pct = 0;
    mesh_fixed = 1;
    $display("round %0d: %0d data flits reached the home while the memory was stalled, %0d in all", round,
             stalled_flits, data_flits);
    data_report($sformatf("data buffer full, round %0d", round));
    if (stalled_flits == 0) tb_error($sformatf("round %0d: no data flit reached the home while the memory was stalled",
                                               round));

    for (int i = 0; i < 8; i++) begin
      data_expect_done(56 + i, CMD_RD_UNIQUE, fresh[i], "ReadUnique miss while the memory was stalled");
      expect_value(56 + i, mem_line(fresh[i]), "ReadUnique miss while the memory was stalled");
    end
    for (int k = 0; k < owners.size(); k++) begin
      int a;
      logic [511:0] expect_line;
      string what;
      a = owners[k];
      what = $sformatf("round %0d agent %0d", round, a);
      expect_line = values[k];
      if (a < 32) begin
        data_expect_done(a, CMD_WRITEBACK, lines[k], what);
      end else if (a < 40) begin
        data_expect_done(a + 8, CMD_RD_SHARED, lines[k], what);
        expect_value(a + 8, values[k], what);
      end else begin
        expect_line = bz_tb_io_pkg::merge(values[k], io_pattern(lines[k], 900 + a), strobes[a - 48]);
        expect_io_resp(t[a - 48], `BZ_AXI_RESP_OKAY, what);
        expect_io_line(lines[k], expect_line, {what, ", I/O read after B"});
      end
      op(56 + k % 8, CMD_RD_ONCE, lines[k]);
      expect_value(56 + k % 8, expect_line, {what, ", next reader"});
      expect_memory(lines[k], expect_line, what);
    end
  end
endtask

// random agent, atomic and I/O traffic on a few lines with a fast mesh
task automatic test_data_random_dense();
  random_traffic(12, 60, 0, 0, 12800);
  store_pct       = 85;
  atomic_pct      = 8;
  mesh_delay_max  = 3;
  snoop_delay_max = 4;
  u_io.w_gap_pct  = 10;
  bz_tb_io_pkg::io_seed(longint'(rnd(32'h7fff_ffff)) + 1);
  data_stats_clear();
  wait_home_ready();
  io_random_stream(240, 12, 12800, 40);
  io_wait_all(60000);
  wait_idle(300000);
  atomic_pct = 0;
  data_report("dense random traffic");
  if (data_run_max < 2) tb_error("no two data flits reached the home in consecutive cycles");
endtask
