// ECC_INJ written with ARM = 0 around the cycle of an armed injection
localparam longint ECC_RACE_BASE = 64'h4_0800;
localparam int ECC_RACE_STREAM = 6;
localparam int ECC_RACE_STRIDE = 16;
localparam int ECC_RACE_READS = 40;
localparam int ECC_RACE_POLLS = 12;
localparam int ECC_RACE_SWEEP = 4;
localparam int ECC_RACE_FIRST = -2;
localparam int ECC_RACE_LAST = 2;
localparam logic [31:0] ECC_RACE_DISARM = 32'h0000_0003;
localparam logic [31:0] ECC_RACE_SINGLE = 32'h0000_0001;
localparam logic [31:0] ECC_RACE_DOUBLE = 32'h0001_0000;

logic [39:0] race_watch_line[ECC_RACE_STREAM] = '{default: '0};
longint      race_req_cycle[ECC_RACE_STREAM] = '{default: -1};
longint      race_pushed = -1;
longint      race_access_cycle = -1;
longint      race_launch_delay = -1;
bit          race_arm_seen[longint];

// first request flit of each line, and the access phase of every ECC_INJ transfer
always @(posedge clk) begin
  if (rst_n && s_req_valid)
    foreach (race_watch_line[k])
      if (s_req_flit[`BZ_REQ_LA] == race_watch_line[k] && race_req_cycle[k] < 0) race_req_cycle[k] = cycle;
  if (rst_n && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_paddr == 12'h028)
    race_access_cycle = cycle;
end

// Runs start 16 sets apart, so that any bank interleave of the filter is the same in every run.
function automatic logic [39:0] ecc_race_line(int run, int k);
  return line_of_slice(ECC_RACE_BASE + longint'(run * ECC_RACE_STRIDE + k));
endfunction

// arm a single-bit injection, then one allocating ReadShared per line
task automatic race_start(int run, output longint pushed);
  foreach (race_watch_line[k]) begin
    race_watch_line[k] = ecc_race_line(run, k);
    race_req_cycle[k]  = -1;
  end
  apb_wr(12'h028, ECC_ARM_SINGLE);
  @(posedge clk);
  for (int k = 0; k < ECC_RACE_STREAM; k++) begin
    if (k > 0) push(k, CMD_WAIT, ecc_race_line(run, k), ECC_SPACING * k);
    push(k, CMD_RD_SHARED, ecc_race_line(run, k));
  end
  pushed      = cycle;
  race_pushed = pushed;
endtask

// each entry read again by its holder's Evict, with the log of every error it reports
task automatic race_entries(int run, string what, output logic [31:0] first, output int later_singles,
                            output int later_doubles, output int later_entry);
  logic [31:0] count;
  string seen;
  seen          = "";
  first         = 32'h0;
  later_singles = 0;
  later_doubles = 0;
  later_entry   = -1;
  expect_reg(12'h020, 32'h0, {what, ", ECC_COUNT before the Evicts"});
  expect_reg(12'h024, 32'h0, {what, ", ECC_LAST before the Evicts"});
  expect_reg(12'h040, 32'h0, {what, ", INT_STATUS before the Evicts"});
  for (int k = 0; k < ECC_RACE_STREAM; k++) begin
    op(k, CMD_EVICT, ecc_race_line(run, k));
    apb_rd(12'h020, count);
    if (count == 32'h0) continue;
    seen = {seen, $sformatf(" entry %0d ECC_COUNT %h", k, count)};
    if (k > 0) later_entry = k;
    if (k == 0) first = count;
    else if (count == ECC_RACE_SINGLE) later_singles++;
    else if (count == ECC_RACE_DOUBLE) later_doubles++;
    else tb_error($sformatf("%s: ECC_COUNT reads %h after the Evict of entry %0d", what, count, k));
    expect_reg(12'h024, {1'b1, 6'd0, count[31:16] != 16'd0, 4'd0, 4'd0, 4'd0, set_of(ecc_race_line(run, k))},
               $sformatf("%s, ECC_LAST after the Evict of entry %0d", what, k));
    expect_reg(12'h040, {30'd0, count[31:16] != 16'd0, count[15:0] != 16'd0},
               $sformatf("%s, INT_STATUS after the Evict of entry %0d", what, k));
    apb_wr(12'h020, 32'h0);
    apb_wr(12'h024, 32'h0);
    apb_wr(12'h040, 32'h0000_0003);
  end
  expect_reg(12'h024, 32'h0, {what, ", ECC_LAST after the Evicts"});
  expect_reg(12'h040, 32'h0, {what, ", INT_STATUS after the Evicts"});
  $display("%s: errors seen at the Evicts:%s", what, seen == "" ? " none" : seen);
endtask

// ECC_INJ read back to back from the push, one run on each cycle parity
task automatic race_read(int run, int phase, output longint req_offset);
  longint pushed;
  longint launched;
  logic [31:0] data;
  logic [31:0] first;
  int later_singles;
  int later_doubles;
  int later_entry;
  string what;
  what = $sformatf("ECC_INJ read from cycle %0d of the stream", phase);
  race_start(run, pushed);
  repeat (phase) @(posedge clk);
  launched = cycle;
  for (int n = 0; n < ECC_RACE_READS; n++) begin
    apb_rd(12'h028, data);
    if (n == 0) begin
      if (race_launch_delay >= 0 && race_access_cycle - launched != race_launch_delay)
        tb_error($sformatf("%s: read launched at %0d reached its access phase at %0d", what, launched,
                           race_access_cycle));
      race_launch_delay = race_access_cycle - launched;
      if (!data[31]) tb_error($sformatf("%s: ARM already 0 at the first read", what));
    end
    if (data != ECC_ARM_SINGLE && data != {25'd0, ECC_ARM_SINGLE[6:0]})
      tb_error($sformatf("%s: ECC_INJ read %0d gives %h", what, n, data));
    race_arm_seen[race_access_cycle-1-pushed] = data[31];
    if (!data[31]) break;
  end
  wait_idle();
  req_offset = race_req_cycle[0] - pushed;
  race_entries(run, what, first, later_singles, later_doubles, later_entry);
  if (first != ECC_RACE_SINGLE || later_singles + later_doubles != 0)
    tb_error($sformatf("%s: one single-bit error in entry 0 expected", what));
endtask

// ECC_INJ written with its access phase in the given cycle of the stream, then read after gap idle cycles.
// The setup cycles of the last read with ARM = 1 and the first with ARM = 0 are returned, -1 for none.
task automatic race_write(int run, longint target, logic [31:0] value, int gap, longint req_offset, string what,
                          output longint armed_until, output longint cleared_from);
  longint pushed;
  longint written;
  longint setup;
  int wait_cycles;
  logic [31:0] data;
  armed_until  = -1;
  cleared_from = -1;
  race_start(run, pushed);
  wait_cycles = int'(target - race_launch_delay);
  if (wait_cycles < 0) begin
    tb_error($sformatf("%s: the write would have to start before the stream", what));
    return;
  end
  repeat (wait_cycles) @(posedge clk);
  apb_wr(12'h028, value);
  written = race_access_cycle - pushed;
  if (written != target) tb_error($sformatf("%s: access phase in cycle %0d of the stream", what, written));
  repeat (gap) @(posedge clk);

  // the written mask throughout, ARM = 0 written never read as 1, and ARM never set again once it reads 0
  for (int n = 0; n < ECC_RACE_POLLS; n++) begin
    apb_rd(12'h028, data);
    setup = race_access_cycle - 1 - pushed;
    if (n == 0 && setup != target + 1 + gap)
      tb_error($sformatf("%s: first read set up in cycle %0d of the stream, not %0d", what, setup, target + 1 + gap));
    if (data[30:0] != {24'd0, value[6:0]} || (data[31] && (cleared_from >= 0 || !value[31])))
      tb_error($sformatf("%s: ECC_INJ read %0d, set up in cycle %0d, gives %h", what, n, setup, data));
    if (data[31]) armed_until = setup;
    else if (cleared_from < 0) cleared_from = setup;
  end
  wait_idle();
  expect_reg(12'h028, {25'd0, value[6:0]}, {what, ", ECC_INJ after the stream"});
  if (race_req_cycle[0] - pushed != req_offset)
    tb_error($sformatf("%s: request flit in cycle %0d of the stream, not %0d", what, race_req_cycle[0] - pushed,
                       req_offset));
endtask

// ARM = 1 in every read set up by the bound cycle and ARM = 0 in every later one
function automatic void race_expect_clear(string what, longint armed_until, longint cleared_from, longint bound);
  if (cleared_from < 0 || cleared_from <= bound || armed_until > bound)
    tb_error($sformatf("%s: ARM last read as 1 in cycle %0d and first as 0 in cycle %0d, expected 0 from cycle %0d",
                       what, armed_until, cleared_from, bound + 1));
endfunction

// An ARM = 1 write from the injection cycle on is not cleared by that injection. Its own injection
// comes at the earliest in the cycle after the write, and no earlier than the request flit of its
// entry, so ARM must read 1 up to the later of the two bounds below.
function automatic void race_expect_rearm(string what, longint target, longint armed_until, longint cleared_from,
                                          int later_entry);
  longint entry_request;
  longint bound;
  entry_request = later_entry > 0 ? race_req_cycle[later_entry] - race_pushed : -1;
  bound = target + 2 > entry_request + 1 ? target + 2 : entry_request + 1;
  if (armed_until < 0 || (cleared_from >= 0 && cleared_from <= bound))
    tb_error($sformatf("%s: ARM last read as 1 in cycle %0d and first as 0 in cycle %0d, expected 1 up to cycle %0d",
                       what, armed_until, cleared_from, bound));
  $display("%s: second injection in entry %0d, requested in cycle %0d, ARM read as 1 until cycle %0d and 0 from %0d",
           what, later_entry, entry_request, armed_until, cleared_from);
endfunction

// ARM = 1 written from the injection cycle on, so a second injection is made in a later entry
task automatic race_rearm(int run, longint target, int gap, longint req_offset);
  longint armed_until;
  longint cleared_from;
  logic [31:0] first;
  int later_singles;
  int later_doubles;
  int later_entry;
  string what;
  what = $sformatf("ARM = 1 written in cycle %0d of the stream, read %0d idle cycles later", target, gap);
  race_write(run, target, ECC_ARM_DOUBLE, gap, req_offset, what, armed_until, cleared_from);
  race_entries(run, what, first, later_singles, later_doubles, later_entry);
  if (first != ECC_RACE_SINGLE || later_singles != 0 || later_doubles != 1)
    tb_error($sformatf("%s: ECC_COUNT %h in entry 0 and a double-bit error in %0d later entries, expected %h and one",
                       what, first, later_doubles, ECC_RACE_SINGLE));
  race_expect_rearm(what, target, armed_until, cleared_from, later_entry);
endtask

// ARM = 0 written in the given cycle of the injection, which withdraws it only before that cycle
task automatic race_disarm(int run, longint injection, int delta, int gap, longint req_offset);
  longint armed_until;
  longint cleared_from;
  logic [31:0] expected;
  logic [31:0] first;
  int later_singles;
  int later_doubles;
  int later_entry;
  string what;
  what = $sformatf("ARM = 0 written in cycle %0d of the stream, %0d from the injection, read %0d idle cycles later",
                   injection + delta, delta, gap);
  race_write(run, injection + delta, ECC_RACE_DISARM, gap, req_offset, what, armed_until, cleared_from);
  race_entries(run, what, first, later_singles, later_doubles, later_entry);
  expected = delta < 0 ? 32'h0 : ECC_RACE_SINGLE;
  if (first != expected || later_singles + later_doubles != 0)
    tb_error($sformatf("%s: ECC_COUNT %h in entry 0 and errors in %0d later entries, expected %h and none", what,
                       first, later_singles + later_doubles, expected));
endtask

task automatic test_ecc_inj_disarm_race();
  longint req_offset[2];
  longint last_armed;
  longint injection;
  longint armed_until;
  longint cleared_from;
  longint merged_armed_until[longint];
  longint merged_cleared_from[longint];
  bit cleared_seen;
  logic [31:0] first;
  int later_singles;
  int later_doubles;
  int later_entry;
  int run;
  string what;
  mesh_fixed  = 1;
  mem_fixed   = 1;
  mem_latency = 40;
  wait_home_ready();

  // ARM read in every cycle, from two runs one cycle apart
  race_arm_seen.delete();
  race_read(0, 0, req_offset[0]);
  race_read(1, 1, req_offset[1]);
  if (req_offset[0] != req_offset[1])
    tb_error($sformatf("request flit in cycles %0d and %0d of the two reading runs", req_offset[0], req_offset[1]));
  last_armed   = -1;
  cleared_seen = 0;
  foreach (race_arm_seen[setup]) begin
    if (race_arm_seen[setup] && cleared_seen)
      tb_error($sformatf("ECC_INJ reads ARM = 1 in cycle %0d of the stream after it read 0", setup));
    if (race_arm_seen[setup]) last_armed = setup;
    else cleared_seen = 1;
  end
  if (last_armed < 0 || !race_arm_seen.exists(last_armed + 1) || race_arm_seen[last_armed+1]) begin
    tb_error("the reads of ECC_INJ did not find the cycle in which ARM clears");
    return;
  end

  // The cycle of the injection is found by the ARM = 1 rule, because ARM clears later than the
  // injection. A rewrite before that cycle replaces the mask that the injection takes, and one in
  // it or after it arms a second injection for a later entry.
  injection = -1;
  run = 2;
  for (longint target = last_armed - ECC_RACE_SWEEP; target <= last_armed; target++) begin
    bit merged;
    what = $sformatf("ARM = 1 written in cycle %0d of the stream", target);
    race_write(run, target, ECC_ARM_DOUBLE, 0, req_offset[0], what, armed_until, cleared_from);
    race_entries(run, what, first, later_singles, later_doubles, later_entry);
    run++;
    merged = first == ECC_RACE_DOUBLE && later_singles + later_doubles == 0;
    if (!merged && (first != ECC_RACE_SINGLE || later_singles != 0 || later_doubles != 1))
      tb_error($sformatf("%s: neither the replaced mask nor a second injection", what));
    else if (merged && injection >= 0) tb_error($sformatf("%s: mask replaced after a second injection was armed", what));
    else if (!merged && injection < 0) injection = target;
    if (merged) begin
      merged_armed_until[target]  = armed_until;
      merged_cleared_from[target] = cleared_from;
    end else begin
      race_expect_rearm(what, target, armed_until, cleared_from, later_entry);
    end
  end
  if (injection <= last_armed - ECC_RACE_SWEEP) begin
    tb_error("the ARM = 1 writes did not find the cycle of the injection");
    return;
  end
  $display("request flit in cycle %0d of the stream, injection in cycle %0d, ARM read as 1 until cycle %0d",
           req_offset[0], injection, last_armed);

  // reads set up in the injection cycle or the next return ARM = 1, and later ones ARM = 0
  for (longint setup = injection; setup <= injection + 2; setup++) begin
    if (!race_arm_seen.exists(setup)) tb_error($sformatf("no read of ECC_INJ set up in cycle %0d", setup));
    else if (race_arm_seen[setup] != (setup <= injection + 1))
      tb_error($sformatf("ECC_INJ read set up in cycle %0d, %0d after the injection, gives ARM = %0d", setup,
                         setup - injection, race_arm_seen[setup]));
  end
  if (last_armed != injection + 1)
    tb_error($sformatf("ECC_INJ reads ARM = 1 until cycle %0d, expected %0d", last_armed, injection + 1));

  // a replaced mask is taken by the injection, which clears ARM on the same rule
  foreach (merged_cleared_from[target])
    race_expect_clear($sformatf("ARM = 1 written in cycle %0d of the stream", target), merged_armed_until[target],
                      merged_cleared_from[target], injection + 1);

  // ARM = 0 withdraws the injection only before its cycle, and the injection keeps the earlier mask
  for (int delta = ECC_RACE_FIRST; delta <= ECC_RACE_LAST; delta++) begin
    race_disarm(run, injection, delta, 0, req_offset[0]);
    run++;
  end

  // writes in the injection cycle read in the cycle from which its clear shows
  race_rearm(run, injection, 1, req_offset[0]);
  run++;
  race_disarm(run, injection, 0, 1, req_offset[0]);
  run++;

  // ARM = 1 written in the cycle after the injection, when the sweep stopped short of it, and in the cycle after that
  if (injection + 1 > last_armed) begin
    race_rearm(run, injection + 1, 0, req_offset[0]);
    run++;
  end
  race_rearm(run, injection + 2, 0, req_offset[0]);
endtask

task automatic run_test_ecc_race(string name, output bit found);
  found = 1;
  case (name)
    "ecc_inj_disarm_race": test_ecc_inj_disarm_race();
    default: found = 0;
  endcase
endtask
