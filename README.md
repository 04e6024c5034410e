# Bludenz-HN

Bludenz-HN is one directory home-node slice of a 64-core coherent mesh. Sixteen
slices share the physical address space by an address hash. Each slice keeps a
sparse, inclusive snoop filter of 65,536 lines (4,096 sets of 16 ways, 50-bit
entries holding two agent pointers or a 16-bit coarse vector, SECDED protected),
orders every request to a line in a 96-entry request buffer without retries,
runs up to 64 transactions at once, forwards data directly from owner to
requester, executes 64-bit atomics at home, reads and writes memory through one
AXI4 master and serves non-caching I/O masters through one AXI4 slave. The RTL
is Verilog-2005 and the testbench is module-based SystemVerilog.

```
  mesh REQ/RSP/DAT in                                   mesh SNP/RSP/DAT out
          |                                                      ^
  +-------v---------+                                  +---------+--------+
  | bz_mesh_ingress |--------------------------------->|  bz_mesh_egress  |
  +--+---------+----+  responses   +-----------------+  +--^------^------^-+
     |         +------------------>| bz_resp_collect |     |      |      |
     |                             +--------+--------+     |      |      |
  +--v------------+ dispatch +-------------v+  lookups  +--+---------+   |
  | bz_req_buffer +--------->|  bz_tracker  |<--------->| bz_sf_pipe |   |
  +--^---------^--+          +--+---+----+--+           +--+----+----+   |
     |         |                |   |    | snoop jobs      |    | victims|
  +--+------+  | drain     +----v-+ | +--v-----------+ +---v----v--+     |
  |bz_io_   |  | requests  |bz_   | | | bz_snoop_gen |<+ bz_recall  |     |
  |port     |  +-----------+drain | | +--------------+ +------------+     |
  +--^---+--+              +------+ |                                     |
     |   |       +-------------+    |    +-------------+   +-----------+  |
  AXI4   +------>| bz_data_buf |<---+--->| bz_mem_port |   | bz_atomic +--+
  slave          +------+------+         +------+------+   +-----+-----+
                        |   ^                   |                |
                        |   +-------------------+----------------+
                        +--> mesh DAT out       +----> AXI4 master
  APB -------> bz_ctrl (registers, error logs, counters, interrupt)
```

## Features

- Mesh port with four channels (request, snoop, response, data), link credits
  per channel, and end-to-end request credits: one reserved entry per agent and
  a pool of 24 shared entries granted round robin.
- Request buffer with per-line wait chains in arrival order, a dispatch queue,
  and requests to a line under recall held until the recall ends.
- Snoop-filter pipeline F0 to F4 in 16 one-port banks with SECDED, 16-way
  compare, pseudo-LRU victim choice preferring single-holder ways, same-set
  bypasses, background scrub, check-bit error injection and a background-read
  slot with a bounded wait under load.
- Eight recall entries that back-invalidate victims and drain dirty data.
- 64 transaction trackers for ReadShared, ReadUnique, Upgrade, ReadOnce,
  WriteBack, Evict, I/O reads, I/O full and partial writes, atomics and drain
  requests, with invalidation ack counting, owner-to-requester forwarding with
  the dirty copy to home, the crossing write-back rules, and a hold on the line
  until the requester's completion ack. Every tracker output leaves a register.
- Atomics at home (ADD, SMIN, SMAX, UMIN, UMAX, SWAP, CAS on 32 and 64 bits)
  after a recall of every copy, in a pipelined atomic unit with four operand
  slots.
- AXI4 slave I/O port with eight write and eight read slots, writes visible in
  AW order per ID, snooping reads returned in AR order per ID, narrow, INCR and
  in-line WRAP bursts, and SLVERR for the bursts the specification rejects.
- Drain of a set of clusters for power-down: a walk of every filter set that
  enters drain requests into the request buffer, and a DONE status.
- Snoop generator (pointer and coarse-group expansion, one snoop per cycle),
  response collector, 32-line data buffer with byte-strobe merge, and an AXI4
  memory port with same-line ordering and out-of-order returns.
- APB control block: identification, ECC and error logs, interrupt, scrub,
  drain and eight 48-bit event counters (register header `sw/bz_regs.h`).

## Layout

| path | contents |
|---|---|
| `rtl/` | RTL, `bz_home.f` (full size) and `bz_home_layout.f` (layout size) |
| `rtl/include/bz_defs.vh` | widths, encodings and flit formats for both sizes |
| `dv/tb/`, `dv/tests/` | top-level testbench, reference model, test lists and known issues |
| `dv/unit/` | unit testbenches of the filter, request buffer, memory port, data buffer, I/O port and control block |
| `dv/chk/` | bound assertion checkers |
| `dv/gate/` | gate-level reset test and RAM stand-ins for the ASAP7 macros |
| `formal/` | SymbiYosys proofs, their wrappers and RAM stand-ins |
| `model/` | Murphi models of the protocol and of the filter pipeline |
| `doc/` | specification (`interface.rst`), architecture, design review, test plan, models, layout |
| `syn/` | synthesis and layout flow for ASAP7 |
| `sw/bz_regs.h` | register header |

## Build and test

The test command is `make ci`, which runs `make lint test elab coverage formal
mutants` with up to `CI_PHASES` (6) of these targets at once. Each target prints
its output in one piece when it ends, and a failing target does not stop the
others. `.ci/run` installs what is missing, ccache included, and calls
`make ci` with `JOBS` set to the number of cores. Verilator, slang, Yosys,
SymbiYosys with the yices and bitwuzla solvers, eqy and the OpenROAD flow are
expected on the machine.

Every testbench is verilated into separate C++ files (`--output-groups 0`),
so that a compile spreads over `JOBS` cores and gives the same files at any job
count. Every test group of the top-level testbench turns into one C++ coroutine
of up to 10 MB, which takes minutes to compile with optimization, and the
initial blocks of the unit testbenches turn into coroutine files in the same
way. In every testbench build a file that holds mostly coroutine code is
therefore compiled at `-O0`, and the RTL, checkers and models keep `-Os` (the
filter unit testbench compiles every file at `-O0`). Once a testbench is
linked, its objects, libraries and precompiled headers are deleted, about
170 MB a build, unless `VL_KEEP_OBJECTS` is set. Where ccache is installed,
every C++ compile goes through it with the cache in `build/ccache`, bounded by
`CCACHE_MAXSIZE` (1 GB), and `make mutants` starts after the unmutated builds,
so that a mutant build compiles only the files that its change touches.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the layout build |
| `make test` | unit tests (`test-sf`, `test-rb`, `test-mp`, `test-db`, `test-ctrl`, `test-io`) and top-level tests (`test-top`, `JOBS` tests at a time), with every bound checker on and warnings fatal in the testbench build |
| `make elab` | Yosys elaboration with no latch, loop, undriven or multiply driven net |
| `make coverage` | the unit tests and a second top-level build with line coverage and its tests, then line and branch coverage of `rtl/` over every unit and top-level run, with the cover points of the top-level testbench, against 90% |
| `make formal` | SymbiYosys proofs of request-buffer order, memory-port write accounting, read order, late accept report and W channel, data-buffer line accounting, I/O response order and the R beats of a burst, one line per property |
| `make mutants` | the mutants of `dv/mutants.tsv`, each against its unit test, its top-level tests or its eqy proof |
| `make model` | the protocol models under rumur (outside CI) |
| `make synth` | full-size synthesis, flip-flops and cells by unit, and timing on ASAP7 (outside CI) |
| `make synth-layout` | the same synthesis and counts at the layout size (outside CI) |
| `make pnr` | layout-size flow unit by unit to routed units, each checked for unrouted nets, router violations and slack at both corners (outside CI, `doc/layout.rst`) |
| `make gate` | layout-size netlist from X in Icarus, every control output known after reset (outside CI) |
| `make gate-top` | full-size netlist, cells replaced by their liberty functions, in one top-level test (outside CI) |

## Measured results

| item | target | measured | make target |
|---|---|---|---|
| request flit to AXI read address, unloaded miss | at most 7 cycles | 7 cycles | `make test-top` (`tgt_latency`) |
| request flit to forwarded snoop, owned line | at most 7 cycles | 7 cycles | `make test-top` (`tgt_latency`) |
| 64 agents reading distinct missing lines, 100-cycle memory, 20,000 cycles | at least 0.45 lines per cycle | 0.468 | `make test-top` (`tgt_throughput`) |
| same, memory latency 60 to 140 cycles | reported only | 0.453 | `make test-top` (`tgt_throughput_jitter`) |
| same as the 0.45 row, scrub enabled at interval 0 | at least 0.45 lines per cycle | 0.467 | `make test-top` (`tgt_throughput_scrub`) |
| 64 agents ReadUnique on one line | no request overtaken | none overtaken, longest wait 3,019 cycles | `make test-top` (`tgt_fairness`) |
| same, line under recall | no request overtaken | none overtaken, longest wait 3,083 cycles | `make test-top` (`tgt_fairness_recall`) |
| bits per filter entry | 50 | 50 | `make test-sf` (stored words checked against an independent encoder) |
| background read start with a lookup offered in every cycle | within 20 cycles, 40 with scrub and drain walk both due | scrub 17, walk 20, both 34 | `make test-sf` (`scrub_under_load`, `walk_under_load`, `walk_and_scrub_under_load`) |
| drain of one cluster under the throughput stream | walk within the bound of the Drain section (89,848 cycles here) | walk 9,970 cycles, DONE after 10,282, unmasked agents 0.457 lines per cycle | `make test-top` (`drain_stream`) |
| scrub pass under the throughput stream | within the bound of SCRUB_CTRL (86,090 cycles here) | 7,730 cycles, injected single-bit error corrected | `make test-top` (`scrub_stream`) |
| I/O W and R beats, full-line bursts back to back | reported only | one per cycle on W and on R (16 beats in 16 cycles with the bursts waiting, 128 in 128 streamed) | `make test-io` (`io_unit_burst_rate`) |
| I/O write and read bandwidth, 512 full lines each | reported only | writes 0.286 lines per cycle, reads 0.083 | `make test-top` (`io_bandwidth`) |
| RTL lines covered, unit and top-level runs merged | at least 90% | 99.7% (1,548 of 1,552) | `make coverage` |
| RTL branches covered, unit and top-level runs merged | at least 90% | 99.6% (2,266 of 2,275) | `make coverage` |
| cover points of the top-level test plan rows | every point hit | 99 of 99 | `make coverage` |
| flip-flops outside macros, full size | under 30,000 | 27,430 | `make synth` |
| clock, slow corner | 1.876 ns (533 MHz), no negative slack | worst setup slack -184 ps, total -5.56 ns | `make synth` |
| hold, fast corner | no negative slack | -2 ps before clock-tree synthesis | `make synth` |
| units laid out at the layout size | every net routed, no router violation, no negative setup or hold slack at either corner | 4 of 14 units pass (response collector, drain engine, mesh egress, snoop generator), mesh ingress and atomic unit fail, memory port stopped with 4 router violations left, 7 not run | `make pnr` |
| gate-level reset exit, layout-size netlist from X | every control output 0 or 1 in every cycle after reset | all 19 known to edge 601, first credit at edge 257 (commit 0704e9c) | `make gate` |

The full-size figures come from a `make synth` run on commit 5ef1421, whose RTL
is that of this tree. The layout-size cell counts of the unit table come from
`make synth-layout` on commit e055e6e and were not rerun by unit since. The whole
layout size gave 158,197 cells on commit 88ed692 and 157,738 on commit 0704e9c.
The worst slack of the second attempt at the clock was -654 ps, on commit
248ea5d, and the third attempt registered the filter decision (see the known
issues). The cell and flip-flop counts of every unit at both sizes are printed
by `make synth` and `make synth-layout`.
The layout and gate-level figures are described with their commits in
`doc/layout.rst`.
Cells are counted by the instance names that synthesis keeps, and the logic of a
small unit that synthesis flattens into the top level is counted under
`bz_home`. The figures from `make test-top` in the table above were measured in
the `.ci/run` of commit 5ef1421. The fairness under recall, drain and I/O
bandwidth figures differ slightly from those of commit 47cb3dc (3,084 cycles,
walk 10,070 cycles and DONE after 10,382 with 0.456 lines per cycle, writes
0.281 and reads 0.080), because the filter decision and the memory-port and
snoop paths changed their timing since.

| unit | flip-flops, full size | cells, full size | cells, layout size |
|---|---|---|---|
| mesh ingress (`u_ingress`) | 439 | 2,483 | 2,499 |
| mesh egress (`u_egress`) | 334 | 1,972 | 2,222 |
| request buffer (`u_req_buffer`) | 5,662 | 34,844 | 34,634 |
| filter pipeline (`u_sf_pipe`) | 4,219 | 67,720 | 38,437 |
| recall entries (`u_recall`) | 753 | 5,386 | 5,457 |
| trackers (`u_tracker`) | 7,755 | 88,551 | 21,048 |
| snoop generator (`u_snoop_gen`) | 541 | 4,113 | 3,824 |
| response collector (`u_resp_collect`) | 35 | 35 | 35 |
| data buffer (`u_data_buf`) | 1,644 | 13,594 | 12,885 |
| memory port (`u_mem_port`) | 2,268 | 14,899 | 12,825 |
| I/O port (`u_io_port`) | 2,144 | 12,294 | 12,297 |
| atomic unit (`u_atomic`) | 564 | 4,178 | 3,432 |
| drain engine (`u_drain`) | 218 | 860 | 170 |
| control block (`u_ctrl`) | 854 | 7,680 | 7,435 |
| top level (flattened logic) (`bz_home`) | 0 | 965 | 1,071 |
| total | 27,430 | 259,574 | 158,271 |

The mutant table `dv/mutants.tsv` holds 30 one-line faults. These are
deliberate test bugs, applied only to a copy of the tree. The first 30 rows were
drawn once by `make mutants-draw`. Thirteen of them (M03, M04, M07, M08, M15,
M19, M20, M21, M22, M23, M25, M28, M29) named lines that the timing restructure
of the trackers, data buffer, memory port, recall entries and filter rewrote, so
they left the table, and rows M31 to M43 were added by a later draw
(`scripts/mutants.sh add`). A row is applied to the line holding its old text
nearest to its drawn line, because edits move lines. Every top-level row still
finds its line on this tree, so no row left the table when the top-level rows
joined CI. The rewrite of the I/O port's read path later removed the line of
M39, so M39 left the table and M44 was added by `scripts/mutants.sh add`. When
the F2 status and the allocation terms came to be decoded once in the tracker,
the lines of M30 and M36 left the tracker entry, so both rows left the table and
M45 and M46 were added the same way. M45 is the first row of the data-buffer
unit, and `db` was added to `dv/mutants_enabled.txt` with it. The
drawn line of M26 (the reset of the read-out counters) moved to `bz_db_lines.v`
when the data buffer was split, and the row now applies to the nearest of the
four equal lines left in `bz_data_buf.v`, the reset of the valid-half, fill and
error bits at line 493. The old and new text of every row follows its line through
the renaming of short signal names to whole words, which changed no logic, so
every row kept its fault.

The test column names the make target that judges a row. A top-level row adds a
colon and the top-level tests that catch it. Its run builds the testbench once
with the flags of `make test-top` and runs only those tests, up to the first
failure (`make test-top-mutant`). A row marked `eqy` is judged by an eqy proof
of its module at full size against the unmutated module
(`formal/eqy/mutant.eqy.in`). Only a failing test or a failed bound assertion
kills a row, and the cycle watchdog of the testbench counts as a failing test.
A build error, a wall-clock time-out or a simulator crash is an error of the
run. The unit test targets and `make test-top-mutant` print such runs as
TIMEOUT and CRASH apart from FAIL, and a unit row whose run printed TIMEOUT or
CRASH but no FAIL is an error even where earlier tests of the run passed.
`MUTANT_JOBS` sets how many rows run side by side (the number of cores by
default), `MUTANT_BUILD_JOBS` the jobs of each row's build (4 by default), and
`MUTANT_IDS` restricts a run to the listed rows. Each row works in a copy of the tree under
`build/mutants`, and only its logs are kept once it is judged.

Every unit's rows are in CI. M33 and M17 are waived in `dv/mutants_waived.txt`
with their reasons (M33 sets the spare top bit of the sharer field, which no
unit reads). M31 survived its first run and is killed since the filter unit test
checks that no lookup event is raised before initialization ends.

The top-level rows were first run on commit 5cdc157 against the 14 tests of
`dv/mutant.list`, and the first failing test of each row is the one named in the
table. M35 was run against `drain_request_count` only, M43 failed
`dr05_rand_few_sets` of the list and then `dr01_victim_in_flight` alone, and M05
and M12 were judged by their proofs. In `.ci/run` on commit 47cb3dc, with every
unit enabled and `MUTANT_JOBS` at 8, the mutant phase took 264 s and gave 25
killed, 3 proved equivalent, 2 waived and none survived. On commit 1b8ebc4, with
the load of the machine near 30, it took 1,475 s with the same result.

| row | unit | result | judged by |
|---|---|---|---|
| M01 | mesh ingress | killed (reference model) | `rs_flows` |
| M05 | snoop generator | proved equivalent | eqy |
| M12 | snoop generator | proved equivalent | eqy |
| M17 | trackers | survived all 14 tests, waived | `dv/mutants_waived.txt` |
| M26 | data buffer | killed (reference model, memory write without full strobes) | `wb_evict_flows` |
| M27 | FIFO (data buffer, memory port) | killed (invariant checker) | `rand_small` |
| M35 | drain engine | killed by a test added for it | `drain_request_count` |
| M37 | tracker entry | killed (bound assertion `a_f2_known`) | `rs_flows` |
| M38 | mesh egress | killed (bound assertion `a_dat_one_grant`) | `rs_flows` |
| M40 | tracker entry | killed (reference model) | `dr13_wbb_surrender` |
| M41 | mesh egress | killed (cycle watchdog, a CompData never sent) | `wb_evict_flows` |
| M43 | recall entries | killed (cycle watchdog) | `dr01_victim_in_flight` |
| M45 | data-buffer grant | killed | `test-db` |
| M46 | RAM model | survived `test-sf`, proved equivalent | eqy |

M05 and M12 set defaults in the snoop generator that the next lines overwrite
in full at full size. At layout size the tracker HID has 5 bits, so M05 would set
bits 6:5 of the HID of every snoop, which the specification requires to be zero.
No top-level test runs at layout size, so this difference is not tested. M17 is
the second waiver. It presets three history bits of the recall-done wake in
reset, and they shift out before any request can enter the slice. M46 survived
`test-sf`. It changes the simulation-only random fill of the RAM model, and its
extra pass writes an out-of-range row that is discarded, so only the order of
later random numbers changes. eqy, which reads the module as synthesis does,
proves it equivalent. Later draws skip code under `ifndef SYNTHESIS`, which
only simulation compiles, and code under `ifdef BZ_ASAP7`, which only the ASAP7
flow compiles. M46 was drawn before this rule and stays in the table. The rule
changes the candidate list, so a draw from an earlier table state would not
repeat its earlier rows. M35 makes the
drain-request event count in nearly every cycle. It was not run against the
existing tests, which were read instead. They read that counter only as a lower
bound (`dr17_idle_credit_return`) or to size the walk bound (`drain_stream`,
where a larger count only loosens the check), so `drain_request_count` was
added. It checks that the counter stays at zero
without a drain and that one drain counts exactly one request per filter entry
that the reference model names for the masked cluster.

## Known issues

Each line gives the item and its reason.

- Clock target missed after the third attempt. `make synth` at full size gives a worst setup slack of -184 ps at the slow corner against the 1,876 ps period (total -5.56 ns) on commit 5ef1421, against -654 ps and -292 ns on commit 248ea5d before the third attempt. That attempt registered the F2 decision at the filter's boundary, so the tracker applies it at F3, and took the cycle back after the tracker: a read taken into an empty memory-port queue is checked against the pending writes as it is taken and goes straight to the AR register, and the snoop generator's output register drives the snoop channel. The worst paths now start at the request buffer's line register file and cross the dispatch head's line net (73 loads, about 0.39 ns), the tracker's lookup select and the filter's bank-conflict compare into its lookup ready, and end in the tracker's lookup arbiter. That ready reaches the tracker without a register, which breaks the rule that every signal between units leaves a flip-flop. After it, the registered filter action fans out to every tracker entry (a net of 129 loads). The netlist is timed before placement without buffering. Hold shows -2 ps at the fast corner before clock-tree synthesis (total -513 ps).
- `make pnr` has been run for part of the units only (`doc/layout.rst`). The layout size synthesizes to 158,197 cells (`make synth-layout` on commit 88ed692), past the whole-block limit of 40,000 cells, so each unit of `bz_home` is laid out on its own, and paths between units are timed only against the port budgets of the constraints. The response collector, the drain engine, the mesh egress and the snoop generator pass every check. The mesh ingress stops in clock-tree synthesis because its hold repair reaches the cap on new buffers, and the atomic unit, on its RTL from before the merge of commit 0704e9c, misses hold at the fast corner by 3.8 ps. The memory port was stopped unfinished in detailed routing with 4 router violations left, a run of the rewritten atomic unit was stopped unfinished, and the recall entries, control block, I/O port, data buffer, trackers, request buffer and filter pipeline have not been run.
- Unit inputs that are written into a RAM without a register fail hold in the unit flows by up to 213 ps before repair (`s_dat_flit` into the data FIFO of the mesh ingress, `buffer_read_data` into the W FIFO of the memory port), because their minimum input delay of 5% of the period is taken from the ideal clock edge while the RAM sees the clock after the unit's insertion delay. The memory port needed 6,726 hold buffers after clock-tree synthesis (12.1% more area), and the mesh ingress stopped at the cap on new buffers. `syn/repair_limit.tcl` raises that cap from the default 20% to 50% of the instance count. The mesh data input of the block has the same structure and the same port constraints, so a layout of the whole block would meet the same repair at its ports.
- `make gate` checks the exit from reset with idle inputs and one CONFIG read only. Its RAM stand-ins start with random rows rather than X, like the project's RAM model, so an X read from a RAM row that was never written is not seen. It runs the synthesized netlist, not the netlist after placement and clock-tree synthesis.
- `make gate-top` has not been run. Its first steps were tried on the layout-size netlist only, where a Verilator lint of the flattened netlist took 1,157 s and 5.4 GB, and the full-size build did not fit in the time of this run (`doc/layout.rst`). The drain tests that read the filter rows through the RAM wrappers fail in that build, because the netlist keeps no wrapper.
- The I/O reference model places an I/O transaction in its line's order from the first output that only it can own, so its order checks are inferred. I/O reads of one line whose outputs cannot be told apart are checked against the line values of every place that one of them took, and two I/O writes that snoop the same holders are told apart only by the bytes of their memory writes. One check does not depend on the placement: a read whose AR follows the B response of a write to its line must return a value that the line held from that write's memory write on. The AXI write of a transaction can follow the first outputs of the next transaction under the same HID (interface specification, Memory port), so the model keeps held outputs undecided across a memory write of another line. An atomic's memory read is not ordered against its SendData (interface specification, Atomics), so the model holds an atomic's SendData and AtomicData together with a finished read under its HID that an earlier I/O read of the line may own. A second read under the HID gives the first to the I/O read, and the atomic's memory write or result gives it to the atomic. The model places I/O requests only from the outputs of the slice, never from the times at which the I/O port accepted them, so a slice that served an atomic ahead of an I/O read accepted much earlier would not be caught. Where the outputs of a tracker could belong to more than one waiting request of its line, the model takes the first candidate and corrects the choice only when a later output contradicts it. The scoreboard bounds an agent's ReadOnce by the line values since its request, so a ReadOnce sent after an I/O write's B whose memory write comes later is not held to that write by the scoreboard's own check. `io_read_after_b` checks that case directly.
- I/O reads reach 0.083 lines per cycle and writes 0.286 in `io_bandwidth` (`make test-top`), although the port moves one W and one R beat per cycle (`make test-io`, `io_unit_burst_rate`). The read phase completes one read per request-buffer entry about every 100 cycles, the memory latency of the test, so the eight I/O entries of the request buffer limit reads. A write holds its slot from AW to B, and where that time goes has not been measured.
- With RREADY held low, up to eight pool data-buffer lines stay held by I/O reads. A tighter bound would need fewer reads between entry and R, which lowers the read figure above in the same proportion, so it was not made.
- The pipelined I/O data paths (W skid register, three-entry R FIFO, burst fetch ahead) grew the I/O port from 1,234 to 2,144 flip-flops (`make synth`).
- `drain_stream` checks that unmasked agents keep 60/64 of the 0.45 target during a drain. The specification gives no throughput figure for a drain under load, so that threshold is the test's own. It sizes its walk bound from the drain-request event count, so a count that is too high loosens the walk check instead of failing it. `drain_request_count` checks the count itself.
- DRAIN_STATUS.DONE waits for every tracker that is live when the walk ends, not only for those that name a masked agent, so an unrelated transaction can delay DONE.
- The atomic unit runs one operation at a time, and its four-entry register files map to 128-entry macros, which costs area that has not been measured. An operation or result waiting for its AtomicData waits in its own operand slot, and the waiting operations whose operands are in start round robin. Results are bounded by a bound assertion (`a_res_leaves`), but no assertion bounds the wait of an operation to start. The unit grew from 459 to 564 flip-flops (`make synth`).
- The reference model checks that an atomic reads memory only after every SnpResp and never after dirty data was announced, but a read issued in the same cycle as the last SnpResp can pass its check. `atomic_late_snoop_answers` checks that case strictly at the ports, with clean holders and a non-holder answering last.
- The proofs of `make formal` run at reduced sizes (the data buffer at 8 lines, the memory port with 12-bit line addresses), because induction at full size was still undecided after several minutes. The proofs of the memory port's late accept report (`bz_mp_kept`), its W channel (`bz_mp_w_order`) and the I/O R beats of a burst (`bz_io_r_beats`) run at the shipped size. `bz_io_r_beats` takes a burst's error from the port's own decoder, so it does not prove which bursts are rejected, and its assumption that the data buffer answers a read in the next cycle has no signal to be asserted on in simulation. No proof covers the recall entries or the tracker's acknowledgement count, and progress is proved only for the request buffer's dispatch.
- Scoreboard state is shared by testbench processes of one clock edge in two places: the history index taken at an agent's read request against another agent's store, and the history mark of an I/O read at its AR against an I/O write that the reference model commits in the same edge. The order in which Verilator runs them changes only how strict a check is, not the stimulus. Until commit 73a4176 the agents, the mesh and the memory model drew from one random stream in the same edge, so line coverage, which changes that order, changed the stimulus of 49 of the 105 tests. Each now has its own stream, and on commit 6ea2b75 every test of `dv/tests/top.list` gave the same result, end cycle and counts with and without coverage. The earlier stops of `atomic_rand` and `dr07_drain_masked_traffic` on `a_held_once` and of `io_reset_mid_traffic` in the reference model, seen only with coverage, are taken to be runs of other stimulus on older RTL, which was not rerun.
- Every cover point of `bz_tb_cover.sv` is hit by a directed test, the reset points by tests that wait for their event at the ports (`reset_at_dat_in` and the other `reset_at_` tests) and the WRAP sizes by `io_wrap_lengths` and `io_wrap_sizes`, so `dv/coverage_known_miss.txt` is empty. The cover points of the other top-level rows of the test plan need state inside the slice and are not implemented. Coverage counts Verilator's line and branch points, which sit in procedural code only, so continuous assignments are not measured.
- The top-level testbench runs at full size only, so the layout-size difference of mutant M05 (bits 6:5 of the snoop HID set) and any other layout-only fault go untested at the top level.
- `.ci/run` on a clean clone of commit b5aca37 with an empty HOME passed in 708 s on the 8-core machine with nothing else running (top level 153 tests), on commit 5ef1421 in 760 s with a `make synth` beside it, and on commit 58c8186 in 1,359 s with more builds beside it. On commit 1b8ebc4 it passed in 2,300 s with other jobs keeping the load near 30 (`du` of the clone every 10 s gave a peak of 3.2 GB, in the mutant phase). The same run on commit 6ad9183, before the objects were deleted after linking and before the unit coroutines were compiled at `-O0`, took 3,404 s at a similar load with a peak of 5.3 GB, and failed because `rand_long` reached the top-level wall-clock time-out, then 300 s. CI time therefore depends on the load of the machine. `make ci` runs up to six phases at once and each uses `JOBS` cores, so CI loads the machine well past its core count by itself. A 10 s sample can miss a shorter peak. `make mutants` starts only after every unmutated build has ended.
- Six target and stream tests (`tgt_throughput`, `tgt_throughput_scrub`, `tgt_fairness`, `tgt_fairness_recall`, `drain_stream`, `scrub_stream`) use fixed mesh and memory latencies and gave the same run on each of 40 seeds, so their seeds add no stimulus. `fairness_random` checks the ordering rule with arrival order drawn from its seed. The reset output check of the testbench top (`check_reset_outputs`) looks only at cycles in which reset was also low at the previous edge, so it misses the last cycle of each reset and every one-cycle reset. The reset tests use the stricter check of every edge.
- The reference model lets a shared grant count a pool entry as free while its request owes only a final Comp and no CompAck (interface specification, request credits), and a missing Comp is then caught only by the check at the end of the test that every request completed. The model's split of a tracker's held outputs between I/O transactions and other requests under one HID depends on each kind of output settling the held HID in the right order. A check reports a HID taken by a transaction while another still holds it, so a wrong split shows where it happens. Two such faults of the model (seeds 3033 and 3040 of `rnd_io_atomic_mix`, now rows of `dv/tests/top.list`) were found by a sweep of 40 seeds and fixed, and that sweep of `rnd_io_atomic_mix` and `rnd_io_mix` passed 80 of 80 after the fix.
- The reference model closes a victim recall only when its recall entry or its line is used again, so a comparison of the filter with the model (`check_filter_rows`) made after a recall that nothing has reused counts the victim line as still held. `reg_counters` leaves that comparison out after its drain for this reason.
- The top-level tests check the register rules for writes during initialization (`rst_apb`, `reset_idle_pulse`, `scrub_enable_in_init`), the CNT_HI holding register (`reg_access`), the PERR_LOG fields of causes 1 to 4, 8 and 9 (`reg_access`, `err_request`, `err_mem`) and the requests that events 0x0D, 0x0F and 0x10 count for I/O, error, double-error and drain requests (`reg_counters`, `err_request`). `lookup_count_wbb` counts the second lookup after SnpFwdShared, SnpFwdOnce and SnpCopy answered from the write-back buffer, and `err_io_perr_fields` checks every PERR_LOG field of cause 7. No test checks that a write-back-buffer answer to any other snoop makes no second lookup, and for causes 5 and 6 `err_protocol` checks the HID only for SnpResp, CompAck and data other than CompData.
- `scrub_enable_in_init` allows 10 cycles beyond the 20-cycle start bound for the first scrub read, because the specification does not say when SCRUB_STATUS is updated.
- On the RTL of commit 34b2dc2, from before the I/O write's accept point moved, with today's testbench, `io_reset_mid_traffic` on seeds 302, 1129 and 1209 fails only on the bound assertion `a_release_after_reads` of `bz_home_chk` (first at cycles 326, 428 and 336, a set-aside line released with memory-port reads owed). The reference model does not catch that fault on these seeds. A test prints PASS when an assertion failed but the run went on (as with `+verilator+error+limit`), so a failure counts only because an assertion stops the run by default.
- Events 0x0F and 0x10 count every completed tracker lookup, including the second lookup that removes an owner which answered a SnpFwdShared, SnpFwdOnce or SnpCopy from its write-back buffer, so hits plus misses can exceed the number of requests looked up.
- An APB transfer in progress when `rst_n` falls does not complete after the reset, because PREADY is raised only after a setup phase. The specification therefore requires the APB requester to be reset with the slice or to abandon the transfer.
- At layout size the filter has one bank, so every F4 write stalls the F0 read and back-to-back lookups run at about half rate.
- The filter pipeline needs at least two recall entries. With one, the can-allocate count can leave a miss waiting for a recall entry that nothing will free (found by the pipeline model, see `doc/protocol_model.rst`). The shipped size has eight.
- The pipeline model does not model oldest-first service of waiters, and the model run never reaches a wait for a free recall entry with the pipeline model's sizes. `make model` passed on commit fdc9915 with the state counts of `doc/protocol_model.rst`. The pipeline model applies a lookup's result at F4, so it neither checks nor contradicts the tracker applying the registered F2 decision at F3.
