localparam longint CHECKS_BASE = 64'h4_0100;
localparam longint CHECKS_ECC_BASE = 64'h4_0400;

// snoop kinds that meet a write-back in flight
localparam int WBB_FWD_SHARED = 0;
localparam int WBB_FWD_ONCE = 1;
localparam int WBB_FWD_UNIQUE = 2;
localparam int WBB_COPY = 3;
localparam int WBB_INV_FULL = 4;
localparam int WBB_INV_PARTIAL = 5;
localparam int WBB_RECALL_ATOMIC = 6;
localparam int WBB_RECALL_DRAIN = 7;
localparam int WBB_RECALL_VICTIM = 8;
localparam int WBB_KINDS = 9;

// the drained owner is the only agent of its cluster that ever holds a line
localparam int WBB_DRAIN_OWNER = 60;
localparam logic [15:0] WBB_DRAIN_MASK = 16'h8000;

function automatic string wbb_kind_name(int kind);
  case (kind)
    WBB_FWD_SHARED:    return "SnpFwdShared of a ReadShared";
    WBB_FWD_ONCE:      return "SnpFwdOnce of a ReadOnce";
    WBB_FWD_UNIQUE:    return "SnpFwdUnique of a ReadUnique";
    WBB_COPY:          return "SnpCopy of an I/O read";
    WBB_INV_FULL:      return "SnpInv of an I/O full write";
    WBB_INV_PARTIAL:   return "SnpInv of an I/O partial write";
    WBB_RECALL_ATOMIC: return "SnpRecall of an atomic";
    WBB_RECALL_DRAIN:  return "SnpRecall of a drain request";
    default:           return "SnpRecall of a victim recall";
  endcase
endfunction

function automatic logic [2:0] wbb_snoop_op(int kind);
  case (kind)
    WBB_FWD_SHARED:                  return `BZ_SNP_FWD_SHARED;
    WBB_FWD_ONCE:                    return `BZ_SNP_FWD_ONCE;
    WBB_FWD_UNIQUE:                  return `BZ_SNP_FWD_UNIQUE;
    WBB_COPY:                        return `BZ_SNP_COPY;
    WBB_INV_FULL, WBB_INV_PARTIAL:   return `BZ_SNP_INV;
    default:                         return `BZ_SNP_RECALL;
  endcase
endfunction

// Completed tracker lookups of the snooping transaction and of the WriteBack. Only the
// answers to SnpFwdShared, SnpFwdOnce and SnpCopy add the second lookup that removes the
// owner. The WriteBack then hits SharedPtr {R} after SnpFwdShared and Unique R after
// SnpFwdUnique, and misses where the line was left Invalid.
function automatic void wbb_lookups(int kind, output int hits, output int misses);
  case (kind)
    WBB_FWD_SHARED:    begin hits = 3; misses = 0; end
    WBB_FWD_ONCE:      begin hits = 2; misses = 1; end
    WBB_FWD_UNIQUE:    begin hits = 2; misses = 0; end
    WBB_COPY:          begin hits = 2; misses = 1; end
    WBB_RECALL_VICTIM: begin hits = 0; misses = 2; end
    default:           begin hits = 1; misses = 1; end
  endcase
endfunction

// the one snoop of the line since mark went to the owner, answered from its buffer
function automatic void wbb_expect_snoop(logic [39:0] la, logic [2:0] snoop_op, int owner, bit data_home, int mark,
                                         string what);
  int found;
  found = 0;
  for (int i = mark; i < proto_snoops.size(); i++) begin
    if (proto_snoops[i].la != la) continue;
    found++;
    if (proto_snoops[i].op != int'(snoop_op) || proto_snoops[i].target != owner)
      tb_error($sformatf("%s: snoop opcode %0d to agent %0d, expected opcode %0d to agent %0d", what,
                         proto_snoops[i].op, proto_snoops[i].target, snoop_op, owner));
    else if (proto_snoops[i].answered < 0) tb_error($sformatf("%s: snoop never answered", what));
    else if (!proto_snoops[i].wbb || proto_snoops[i].data_home != data_home)
      tb_error($sformatf("%s: answer with wbb %0d data_home %0d, expected wbb 1 data_home %0d", what,
                         proto_snoops[i].wbb, proto_snoops[i].data_home, data_home));
  end
  if (found != 1) tb_error($sformatf("%s: %0d snoops of the line, expected 1", what, found));
endfunction

// A later request shows the entry that the answer left: SnpInv to R alone after
// SnpFwdShared, SnpFwdShared to R after SnpFwdUnique, and no snoop where the line is Invalid.
task automatic wbb_probe_entry(int kind, logic [39:0] la, int requester, int reader, logic [511:0] value,
                               string what);
  int mark;
  string probe;
  probe = {what, ", later request"};
  mark = proto_snoops.size();
  case (kind)
    WBB_FWD_SHARED: begin
      op(reader, CMD_RD_UNIQUE, la);
      expect_grant(reader, `BZ_GRANT_E, probe);
      if (proto_snoop_count(la, mark) != 1 || proto_targets(la, `BZ_SNP_INV, mark) != agent_mask('{requester}))
        tb_error($sformatf("%s: %0d snoops, SnpInv to %h, expected one SnpInv to agent %0d alone", probe,
                           proto_snoop_count(la, mark), proto_targets(la, `BZ_SNP_INV, mark), requester));
      expect_state(requester, la, ST_I, probe);
    end
    WBB_FWD_UNIQUE: begin
      op(reader, CMD_RD_SHARED, la);
      expect_grant(reader, `BZ_GRANT_S, probe);
      if (proto_snoop_count(la, mark) != 1 ||
          proto_targets(la, `BZ_SNP_FWD_SHARED, mark) != agent_mask('{requester}))
        tb_error($sformatf("%s: %0d snoops, SnpFwdShared to %h, expected one to agent %0d", probe,
                           proto_snoop_count(la, mark), proto_targets(la, `BZ_SNP_FWD_SHARED, mark), requester));
      expect_state(requester, la, ST_S, probe);
    end
    default: begin
      op(reader, CMD_RD_SHARED, la);
      expect_grant(reader, `BZ_GRANT_E, probe);
      if (proto_snoop_count(la, mark) != 0)
        tb_error($sformatf("%s: %0d snoops of a line that should be Invalid", probe, proto_snoop_count(la, mark)));
    end
  endcase
  expect_value(reader, value, probe);
endtask

task automatic wbb_case(int kind);
  logic [7:0] codes[8];
  longint counts[8];
  logic [39:0] la;
  logic [39:0] fresh;
  logic [511:0] value;
  logic [511:0] expected;
  logic [511:0] pattern;
  logic [63:0] strobes;
  logic [63:0] old;
  logic [63:0] operand;
  bz_tb_io_pkg::bz_tb_io_txn t;
  longint start;
  longint took;
  int owner;
  int requester;
  int reader;
  int hits;
  int misses;
  int mark;
  int set;
  string what;
  what = $sformatf("%s meeting a WriteBack", wbb_kind_name(kind));
  owner = kind == WBB_RECALL_DRAIN ? WBB_DRAIN_OWNER : kind;
  requester = 50 + kind;
  reader = 9 + kind;
  set = 32'h540;
  la = kind == WBB_RECALL_DRAIN ? line_in_set(5, 1) :
      kind == WBB_RECALL_VICTIM ? line_in_set(set, 0) : line_of_slice(CHECKS_BASE + longint'(kind));
  fresh = line_in_set(set, 16);
  io_own_modified(owner, la, value);
  if (kind == WBB_RECALL_VICTIM) fill_set_shared(set, 1, 15, 16);
  pattern = io_pattern(la, 11 + kind);
  strobes = kind == WBB_INV_PARTIAL ? io_bytes(8, 20) : '1;
  operand = 64'h0000_0042_0000_0107;
  old = get_bytes(value, 8, 8);

  codes = '{8'h0F, 8'h10, 8'h14, 8'h0D, 8'h12, 8'h20, 8'h16, 8'h17};
  counters_arm(codes);
  port_events_clear();
  port_event_on = 1;
  mark = proto_snoops.size();
  start = cycle;

  // the owner's WriteBack is held in the mesh while the snoop meets its buffer
  req_delay_extra[owner] = kind == WBB_RECALL_DRAIN ? 600 : 80;
  push(owner, CMD_WRITEBACK, la);
  repeat (3) @(posedge clk);
  case (kind)
    WBB_FWD_SHARED:    push(requester, CMD_RD_SHARED, la);
    WBB_FWD_ONCE:      push(requester, CMD_RD_ONCE, la);
    WBB_FWD_UNIQUE:    push(requester, CMD_RD_UNIQUE, la);
    WBB_COPY:          t = io_read(2, la);
    WBB_INV_FULL, WBB_INV_PARTIAL: t = io_write(3, la, pattern, strobes);
    WBB_RECALL_ATOMIC: push_atomic(requester, la, 0, 1, 8, operand);
    WBB_RECALL_DRAIN: begin
      drain_start(WBB_DRAIN_MASK);
      drain_wait_done(WBB_DRAIN_MASK, what, took);
    end
    default: push(requester, CMD_RD_SHARED, fresh);
  endcase
  if (kind inside {WBB_COPY, WBB_INV_FULL, WBB_INV_PARTIAL}) io_wait_all();
  wait_idle(100000);
  if (kind == WBB_RECALL_DRAIN) drain_stop(what);
  req_delay_extra[owner] = 0;
  port_event_on = 0;
  counters_read(counts);

  // ports
  wbb_expect_snoop(la, wbb_snoop_op(kind), owner, kind != WBB_FWD_UNIQUE, mark, what);
  if (last_result(owner).op != CMD_WRITEBACK) tb_error($sformatf("%s: WriteBack result missing", what));
  else expect_no_data(owner, 0, {what, ", WriteBack"});
  expect_state(owner, la, ST_I, what);
  expected = value;
  case (kind)
    WBB_FWD_SHARED: begin
      expect_grant(requester, `BZ_GRANT_S, what);
      expect_value(requester, value, what);
      expect_memory(la, value, what);
    end
    WBB_FWD_ONCE: begin
      expect_grant(requester, `BZ_GRANT_COPY, what);
      expect_value(requester, value, what);
      expect_memory(la, value, what);
    end
    WBB_FWD_UNIQUE: begin
      expect_grant(requester, `BZ_GRANT_M, what);
      expect_value(requester, value, what);
      expect_state(requester, la, ST_M, what);
      expect_no_memory_write(la, start, what);
    end
    WBB_COPY: begin
      expect_io_resp(t, `BZ_AXI_RESP_OKAY, what);
      expect_io_read(t, value, what);
      expect_memory(la, value, what);
    end
    WBB_INV_FULL, WBB_INV_PARTIAL: begin
      expect_io_resp(t, `BZ_AXI_RESP_OKAY, what);
      expected = kind == WBB_INV_FULL ? pattern : bz_tb_io_pkg::merge(value, pattern, strobes);
      expect_memory(la, expected, what);
    end
    WBB_RECALL_ATOMIC: begin
      expected = put_bytes(value, 8, 8, old + operand);
      expect_atomic(requester, la, old, what);
      expect_line(la, expected, what);
    end
    WBB_RECALL_DRAIN: expect_memory(la, value, what);
    default: begin
      expect_grant(requester, `BZ_GRANT_E, what);
      expect_value(requester, mem_line(fresh), what);
      expect_memory(la, value, what);
    end
  endcase

  // counters
  wbb_lookups(kind, hits, misses);
  count_expect(8'h0F, counts[0], hits, hits, what);
  count_expect(8'h10, counts[1], misses, misses, what);
  count_expect(8'h14, counts[2], 1, 1, what);
  count_expect(8'h0D, counts[3], 2, 2, what);
  count_expect(8'h12, counts[4], port_event[6'h12], port_event[6'h12], what);
  count_expect(8'h20, counts[5], longint'(kind == WBB_RECALL_DRAIN), longint'(kind == WBB_RECALL_DRAIN), what);
  count_expect(8'h16, counts[6], port_event[6'h16], port_event[6'h16], what);
  count_expect(8'h17, counts[7], port_event[6'h17], port_event[6'h17], what);

  // filter
  wbb_probe_entry(kind, la, requester, reader, expected, what);
endtask

task automatic test_wbb_every_snoop();
  mesh_fixed = 1;
  wait_home_ready();
  for (int kind = 0; kind < WBB_KINDS; kind++) wbb_case(kind);
  counters_stop();
endtask

// Stray responses of every opcode and stray data of every opcode, each logged with the
// node and the 7-bit hid of the flit, for HIDs of trackers, recall entries and beyond.
task automatic test_err_protocol_hid();
  logic [31:0] data;
  logic [2:0] rsp_kinds[7];
  int hids[6];
  int agents[6];
  int injected;
  longint count;
  mesh_fixed = 1;
  wait_home_ready();
  u_refmodel.model.stray_ok = 1;
  rsp_kinds = '{`BZ_RSP_SNP_RESP, `BZ_RSP_COMP_ACK, 3'd3, `BZ_RSP_COMP, `BZ_RSP_SEND_DATA, `BZ_RSP_CREDIT, 3'd7};
  hids = '{0, 5, `BZ_TRK_N - 1, `BZ_TRK_N + 2, 100, 127};
  agents = '{0, 17, 38, 63, 44, 9};
  count_event(0, 8'h1D);
  injected = 0;

  for (int kind = 0; kind < 11; kind++) begin
    for (int h = 0; h < 6; h++) begin
      int cause;
      int a;
      string what;
      a = agents[(kind + h) % 6];
      apb_wr(12'h030, 32'h0);
      apb_wr(12'h040, 32'h0000_0008);
      if (kind < 7) begin
        cause = 5;
        what = $sformatf("response opcode %0d from agent %0d with HID %0d", rsp_kinds[kind], a, hids[h]);
        inject_rsp(a, rsp_kinds[kind], 7'(hids[h]));
      end else begin
        cause = 6;
        what = $sformatf("data opcode %0d from agent %0d with HID %0d", kind - 7, a, hids[h]);
        inject_dat(a, 2'(kind - 7), 7'(hids[h]), 1'(h));
      end
      injected++;
      repeat (60) @(posedge clk);
      apb_rd(12'h030, data);
      if (data != perr_value(cause, a, hids[h]))
        tb_error($sformatf("%s: PERR_LOG reads %h (cause %0d agent %0d HID %0d), expected %h", what, data, data[3:0],
                           data[9:4], data[22:16], perr_value(cause, a, hids[h])));
      expect_reg(12'h034, 32'h0, {what, ", PERR_ADDR_LO"});
      expect_reg(12'h038, 32'h0, {what, ", PERR_ADDR_HI"});
      expect_reg(12'h040, 32'h0000_0008, {what, ", INT_STATUS"});
    end
  end
  read_count(0, count);
  $display("%0d strays injected, %0d protocol errors counted", injected, count);
  if (count != longint'(injected)) tb_error($sformatf("%0d protocol errors counted, %0d injected", count, injected));
  u_refmodel.model.stray_ok = 0;
  apb_wr(12'h030, 32'h0);
  apb_wr(12'h040, 32'hFFFF_FFFF);

  // the links still carry traffic
  op(3, CMD_RD_UNIQUE, line_of_slice(CHECKS_BASE + 64));
  expect_grant(3, `BZ_GRANT_E, "ReadUnique after the strays");
  op(4, CMD_RD_SHARED, line_of_slice(CHECKS_BASE + 64));
  expect_grant(4, `BZ_GRANT_S, "ReadShared after the strays");
  expect_reg(12'h030, 32'h0, "PERR_LOG after traffic");
endtask

// ECC_INJ rewritten while a stream of allocating lookups takes the previous injection
localparam int ECC_STREAM = 12;
localparam int ECC_SPACING = 3;

// Every line of the test takes a set of its own, so each lookup allocates way 0 of an empty set.
// The layout size has room for 21 offsets.
localparam int ECC_OFFSETS = SETS / ECC_STREAM < 40 ? SETS / ECC_STREAM : 40;
localparam logic [31:0] ECC_ARM_SINGLE = 32'h8000_0001;
localparam logic [31:0] ECC_ARM_DOUBLE = 32'h8000_0003;

longint ecc_rearm_access = -1;

// access phase of every ECC_INJ transfer
always @(posedge clk)
  if (rst_n && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_paddr == 12'h028) ecc_rearm_access = cycle;

task automatic test_ecc_inj_rearm();
  int merged;
  int separate;
  int last_second;
  longint injection;
  longint written_at[ECC_OFFSETS];
  longint armed_until[ECC_OFFSETS];
  longint cleared_from[ECC_OFFSETS];
  bit separate_at[ECC_OFFSETS];
  mesh_fixed = 1;
  mem_fixed = 1;
  mem_latency = 40;
  wait_home_ready();
  merged = 0;
  separate = 0;
  last_second = -1;
  injection = -1;

  for (int offset = 0; offset < ECC_OFFSETS; offset++) begin
    logic [39:0] line[ECC_STREAM];
    logic [31:0] data;
    logic [31:0] polls[$];
    longint pushed;
    longint written;
    longint cleared;
    int singles[$];
    int doubles[$];
    string what;
    what = $sformatf("ECC_INJ rewritten %0d cycles into the stream", offset);
    foreach (line[k]) line[k] = line_of_slice(CHECKS_ECC_BASE + longint'(offset * ECC_STREAM + k));

    // first arm, single-bit mask, before the stream
    apb_wr(12'h028, ECC_ARM_SINGLE);
    expect_reg(12'h028, ECC_ARM_SINGLE, {what, ", ECC_INJ after the first arm"});

    // allocating lookups every few cycles, and the second arm, double-bit mask, at the offset
    for (int k = 0; k < ECC_STREAM; k++) begin
      if (k > 0) push(k, CMD_WAIT, line[k], ECC_SPACING * k);
      push(k, CMD_RD_SHARED, line[k]);
    end
    pushed = cycle;
    repeat (offset) @(posedge clk);
    apb_wr(12'h028, ECC_ARM_DOUBLE);
    written = cycle;
    cleared = -1;
    written_at[offset]   = ecc_rearm_access - pushed;
    armed_until[offset]  = -1;
    cleared_from[offset] = -1;
    separate_at[offset]  = 0;

    // ARM must read 1 until the injection, then 0, with the second mask throughout
    for (int n = 0; n < 40; n++) begin
      apb_rd(12'h028, data);
      polls.push_back(data);
      if (data[31]) armed_until[offset] = ecc_rearm_access - 1 - pushed;
      if (!data[31]) begin
        cleared = cycle;
        cleared_from[offset] = ecc_rearm_access - 1 - pushed;
        break;
      end
    end
    wait_idle();
    foreach (polls[n]) begin
      if (polls[n][6:0] != ECC_ARM_DOUBLE[6:0] || (n > 0 && polls[n][31] && !polls[n-1][31]))
        tb_error($sformatf("%s: ECC_INJ read %0d gives %h after %h", what, n, polls[n], n > 0 ? polls[n-1] : 32'h0));
    end
    apb_rd(12'h028, data);
    if (data != {25'd0, ECC_ARM_DOUBLE[6:0]}) begin
      tb_error($sformatf("%s: ECC_INJ reads %h after the stream, the second arm was not applied", what, data));
      apb_wr(12'h028, 32'h0);
    end

    // each entry read again by its holder's Evict
    apb_wr(12'h020, 32'h0);
    apb_wr(12'h024, 32'h0);
    for (int k = 0; k < ECC_STREAM; k++) begin
      op(k, CMD_EVICT, line[k]);
      apb_rd(12'h020, data);
      if (data == 32'h0) continue;
      if (data == 32'h0000_0001) singles.push_back(k);
      else if (data == 32'h0001_0000) doubles.push_back(k);
      else tb_error($sformatf("%s: ECC_COUNT reads %h after the Evict of entry %0d", what, data, k));
      expect_reg(12'h024, {1'b1, 6'd0, data[16], 4'd0, 4'd0, 4'd0, set_of(line[k])},
                 $sformatf("%s, ECC_LAST after the Evict of entry %0d", what, k));
      apb_wr(12'h020, 32'h0);
      apb_wr(12'h024, 32'h0);
    end
    apb_wr(12'h040, 32'h0000_0003);
    $display("%s: stream at cycle %0d, written at %0d, ARM 0 at %0d, single-bit errors in %p, double-bit in %p",
             what, pushed, written, cleared, singles, doubles);

    // Before the first injection the second write only replaces the mask. From the cycle
    // of the first injection on it arms a second one for a later entry.
    if (singles.size() == 0 && doubles.size() == 1 && doubles[0] == 0) begin
      merged++;
      if (separate > 0)
        tb_error($sformatf("%s: second mask taken by the first entry after a smaller offset was not", what));
    end else if (singles.size() == 1 && singles[0] == 0 && doubles.size() == 1 && doubles[0] > 0) begin
      separate++;
      separate_at[offset] = 1;
      if (injection < 0) injection = written_at[offset];
      if (doubles[0] < last_second)
        tb_error($sformatf("%s: second injection in entry %0d, before entry %0d of a smaller offset", what,
                           doubles[0], last_second));
      last_second = doubles[0];
    end else begin
      tb_error($sformatf("%s: single-bit errors in %0d entries, double-bit in %0d, expected one per arm", what,
                         singles.size(), doubles.size()));
    end
  end
  $display("second arm merged into the first injection at %0d offsets, injected on its own at %0d", merged, separate);
  if (merged == 0 || separate == 0) begin
    tb_error("the offsets did not span the cycle of the first injection");
    return;
  end

  // A mask replaced before the first injection is taken by it, so ARM reads 1 up to the cycle
  // after the injection and 0 from the next. A write from the injection cycle on is not cleared
  // by it and arms an injection made at the earliest in the cycle after the write.
  $display("first injection in cycle %0d of the stream", injection);
  for (int offset = 0; offset < ECC_OFFSETS; offset++) begin
    bit wrong;
    if (separate_at[offset]) wrong = cleared_from[offset] >= 0 && cleared_from[offset] <= written_at[offset] + 2;
    else wrong = cleared_from[offset] < injection + 2 || armed_until[offset] > injection + 1;
    if (wrong)
      tb_error($sformatf("ECC_INJ rewritten in cycle %0d of the stream: ARM last read as 1 in cycle %0d, 0 in %0d",
                         written_at[offset], armed_until[offset], cleared_from[offset]));
  end
endtask

task automatic run_test_checks(string name, output bit found);
  found = 1;
  case (name)
    "wbb_every_snoop": test_wbb_every_snoop();
    "err_protocol_hid": test_err_protocol_hid();
    "ecc_inj_rearm": test_ecc_inj_rearm();
    default: found = 0;
  endcase
endtask
