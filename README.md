# Bludenz-HN

Bludenz-HN is one directory home-node slice of a 64-core coherent mesh. Sixteen
slices share the physical address space by an address hash. Each slice keeps a
sparse, inclusive snoop filter of 65,536 lines (4,096 sets of 16 ways, 50-bit
entries holding two agent pointers or a 16-bit coarse vector, SECDED protected),
orders every request to a line in a 96-entry request buffer without retries,
runs up to 64 transactions at once, forwards data directly from owner to
requester, executes 64-bit atomics at home, holds the deferred reads of
full/empty synchronization words at home, reads and writes memory through one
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
  slave          +------+------+         +------+------+   +--+--+-----+
                        |   ^                   |             |  |
                        |   +-------------------+-------------+  |
                        +--> mesh DAT out       +----> AXI4   +--v------+
                                                       master | bz_sync |
                                                              +---------+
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
  until the requester's completion ack. The trackers record the line of every
  write-back buffer surrendered to a snoop, in five slots per agent, so that
  the agent's WriteBack of that line completes with Comp even when a
  miscorrected filter entry names the agent as owner again. Every tracker
  output leaves a register or a register-file read port except the lookup
  port, which passes the dispatch head through to keep the 7-cycle latency.
- Atomics at home (ADD, SMIN, SMAX, UMIN, UMAX, SWAP, CAS on 32 and 64 bits)
  after a recall of every copy, in an atomic unit with four operand slots that
  runs one operation at a time.
- Full/empty synchronization words in ordinary memory (SyncRead, SyncTake,
  SyncWrite, SyncClear). A read of an empty word is deferred at home in a
  64-entry table (one entry per agent) whose entries form a doubly linked list
  per word, with head and tail kept in the word itself. A SyncWrite resumes the
  list in order up to and including the first take, checked links, a sync
  error log with its interrupt, and cancels of the deferred reads of drained
  agents.
- AXI4 slave I/O port with eight write and eight read slots, writes visible in
  AW order per ID, snooping reads returned in AR order per ID, narrow, INCR and
  in-line WRAP bursts, and SLVERR for the bursts the specification rejects.
- Drain of a set of clusters for power-down: a walk of every filter set that
  enters drain requests into the request buffer, and a DONE status.
- Snoop generator (pointer and coarse-group expansion, one snoop per cycle),
  response collector, 32-line data buffer with byte-strobe merge, and an AXI4
  memory port with same-line ordering and out-of-order returns.
- APB control block: identification, ECC, protocol and sync error logs,
  interrupt, scrub, drain and eight 48-bit event counters (register header
  `sw/bz_regs.h`).

## Release

Release 1.0 of Bludenz-HN had every feature listed above except the
synchronization words. This tree adds them with their specification, model,
tests, proofs and mutants, and the ID register reads version 1.1
(0x425A0101). It is not stated as release 1.1, because the synthesized
netlists have negative hold slack at the fast corner before clock-tree
synthesis (Measured results, Known issues).

## Directories

| path | contents |
|---|---|
| `rtl/` | RTL, `bz_home.f` (full size) and `bz_home_layout.f` (layout size) |
| `rtl/include/bz_defs.vh` | widths, encodings and flit formats for both sizes |
| `dv/tb/`, `dv/tests/` | top-level testbench, reference model, test lists of both sizes and known issues |
| `dv/unit/` | unit testbenches of the filter, request buffer, memory port, data buffer, I/O port, control block and sync unit, the recall-entry and drain-engine tests, and the known issues of the unit tests |
| `dv/chk/` | bound assertion checkers |
| `dv/gate/` | gate-level reset test and RAM stand-ins for the ASAP7 macros |
| `formal/` | SymbiYosys proofs, their wrappers and RAM stand-ins |
| `model/` | Murphi models of the protocol, the filter pipeline and the synchronization words |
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

`make synth` synthesizes and times the full size (4,096 filter sets in 16
banks, 64 trackers). `make pnr` takes the layout size from the same
configuration and constraints (define `BZ_SIZE_LAYOUT`: 256 filter sets in one
bank, 16 trackers) and lays out each unit of `bz_home` on its own, because the
whole block is past 40,000 cells even at that size (`doc/layout.rst`).

Every testbench is verilated into separate C++ files (`--output-groups 0`), so
that a compile spreads over `JOBS` cores and gives the same files at any job
count. A file that holds mostly coroutine code (each test group of the
top-level testbench and the initial blocks of the unit testbenches, up to
10 MB each) takes minutes to compile with optimization, so it is compiled at
`-O0`, and the RTL, checkers and models keep `-Os` (the filter unit testbench
compiles every file at `-O0`). Once a testbench is linked, its objects,
libraries and precompiled headers, about 170 MB a build, are deleted unless
`VL_KEEP_OBJECTS` is set. Where ccache is installed, every C++ compile goes
through it with the cache in `build/ccache`, bounded by `CCACHE_MAXSIZE`
(1 GB), and `make mutants` starts after the unmutated builds, so that a mutant
build compiles only the files that its change touches.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the layout build, and on both sizes of the ASAP7 build that `make synth` and `make pnr` read (the ASAP7 RAM wrappers with port stubs of the macros, `syn/asap7_macro_stubs.v`) |
| `make test` | unit tests (`test-sf` at both sizes, `test-rb`, `test-mp`, `test-db`, `test-ctrl`, `test-io`, `test-sync`) and top-level tests at full size (`test-top`, `JOBS` tests at a time) and at the layout size (`test-top-layout`, the short list `dv/tests/top_layout.list`), with every bound checker on and warnings fatal in every testbench build, each waiver in a `.vlt` file with its reason; a failed assertion or any other `%Error` line fails its test, and a row listed as a known issue prints XFAIL or XPASS without failing the target |
| `make test-top-layout-all` | every test of `dv/tests/top.list` on the layout-size build (outside CI) |
| `make elab` | Yosys elaboration of both sizes, each also as the ASAP7 build with the macros as black boxes, with no latch, loop, undriven or multiply driven net |
| `make coverage` | the unit tests and a second top-level build with line coverage and its tests, then line and branch coverage of `rtl/` over every unit and top-level run, with the cover points of the top-level testbench, against 90%, and a top-level test that fails in the coverage build fails the target unless it is a known issue |
| `make formal` | SymbiYosys proofs of request-buffer order, wake-up and dispatch bound, recall-entry accounting and completion bound, the atomic unit's start bound, filter entry ownership and coverage, the tracker entry's acknowledgement count, completion and line release, memory-port write accounting, read order, late accept report and W channel, data-buffer line accounting, I/O response order and the R beats of a burst, and that a deferred read is on at most one list and is resumed or cancelled at most once, one line per property |
| `make mutants` | the mutants of `dv/mutants.tsv`, each against its unit test, its top-level tests or its eqy proof (`doc/test_plan.rst`) |
| `make model` | the protocol models under rumur (outside CI) |
| `make synth` | full-size synthesis, flip-flops and cells by unit, and timing on ASAP7 (outside CI) |
| `make synth-layout` | the same synthesis and counts at the layout size (outside CI) |
| `make pnr` | layout-size flow unit by unit to routed units, each checked for unrouted nets, router violations and slack at both corners (outside CI, `doc/layout.rst`) |
| `make gate` | layout-size netlist from X in Icarus, every control output known after reset, and an `ERROR` or `FATAL` line fails it (outside CI) |
| `make gate-top` | layout-size netlist of `make synth-layout`, cells replaced by their liberty functions, in the layout-size top-level testbench running `rs_flows` or `GATE_TOP_TEST`, where a `%Error` line fails it (outside CI) |

## Measured results

| item | target | measured | make target |
|---|---|---|---|
| request flit to AXI read address, unloaded miss | at most 7 cycles | 7 cycles | `make test-top` (`tgt_latency`) |
| request flit to forwarded snoop, owned line | at most 7 cycles | 7 cycles | `make test-top` (`tgt_latency`) |
| 64 agents reading distinct missing lines, 100-cycle memory, 20,000 cycles | at least 0.45 lines per cycle | 0.468 | `make test-top` (`tgt_throughput`) |
| same, memory latency 60 to 140 cycles | reported only | 0.452 | `make test-top` (`tgt_throughput_jitter`) |
| same as the 0.45 row, scrub enabled at interval 0 | at least 0.45 lines per cycle | 0.467 | `make test-top` (`tgt_throughput_scrub`) |
| 64 agents ReadUnique on one line | no request overtaken | none overtaken, longest wait 3,019 cycles | `make test-top` (`tgt_fairness`) |
| same, line under recall | no request overtaken | none overtaken, longest wait 3,084 cycles | `make test-top` (`tgt_fairness_recall`) |
| bits per filter entry | 50 | 50 as defined (`BZ_ENT_W` in `rtl/include/bz_defs.vh`), not measured | none (`make test-sf` checks the stored words against an independent encoder of the same fields, not their count) |
| background read start with a lookup offered in every cycle | within 20 cycles, 40 with scrub and drain walk both due | scrub 17, walk 20, both 20 (the longest wait of each read) | `make test-sf` (`scrub_under_load`, `walk_under_load`, `walk_and_scrub_under_load`) |
| drain of one cluster under the throughput stream | walk within the bound of the Drain section (87,448 cycles here) | walk 9,390 cycles, DONE after 9,702, unmasked agents 0.460 lines per cycle | `make test-top` (`drain_stream`) |
| scrub pass under the throughput stream | within the bound of SCRUB_CTRL (86,090 cycles here) | 7,730 cycles, injected single-bit error corrected | `make test-top` (`scrub_stream`) |
| I/O W and R beats, full-line bursts back to back | reported only | one per cycle on W and on R (16 beats in 16 cycles with the bursts waiting, 128 in 128 streamed) | `make test-io` (`io_unit_burst_rate`) |
| I/O write and read bandwidth, 512 full lines each, memory read latency 20 to 140 cycles | reported only | writes 0.255 lines per cycle, reads 0.082 | `make test-top` (`io_bandwidth`) |
| unit tests of `make test` | every test passes | every row passes, with no listed known issue (`.ci/run` of commit 02b9f07) | `make test` |
| top-level tests of `dv/tests/top.list` and `dv/tests/top_layout.list` | every test passes | 273 of 283 full-size rows and 65 of 65 layout-size rows pass on their seeds, and the ten that fail are listed known issues (`.ci/run` of commit 02b9f07, Known issues) | `make test-top`, `make test-top-layout` |
| RTL lines and branches covered, unit and top-level runs merged, and cover points of the top-level test plan rows | at least 90% of lines and of branches, every point hit | lines 99.9% (1,901 of 1,902), branches 99.7% (2,779 of 2,787), 126 of 127 cover points (`.ci/run` of commit 02b9f07), the missed one unreachable from the ports (Known issues) | `make coverage` |
| mutants of `dv/mutants.tsv` (44 rows, 30 of release 1.0, 12 on lines of the synchronization words and 2 on lines of the surrendered-buffer record) | every row killed or proved equivalent, at most two waived | 40 killed, 2 proved equivalent, 2 waived, none survived (`.ci/run` of commit 02b9f07) | `make mutants` |
| `.ci/run` on a clean clone, 8 cores, with an empty HOME | about half an hour | 2,891 s on commit 02b9f07, over the aim, because every top-level mutant rebuilds the top-level testbench and runs its tests (`make mutants` 1,986 s of it, of which row M60, among the last to start, took 703 s, nearly all of it in its testbench build). Lint, the unit tests, the top-level tests, elab, coverage, formal and mutants passed | `make ci` |
| flip-flops outside macros, full size | under 30,000 | 29,450 (`make synth`, RTL of commit 3ca78a8), met | `make synth` |
| clock, setup at the slow and fast corners | 1.876 ns (533 MHz), no negative slack | slow corner +124.8 ps, fast corner +744.9 ps, total negative slack 0 at both, on the netlist before placement with ideal clocks (`make synth`, RTL of commit 3ca78a8), met | `make synth` |
| hold at the slow and fast corners | no negative slack | slow corner +47.8 ps, total 0; fast corner -2.0 ps, total -929.1 ps at register-file inputs, before clock-tree synthesis (`make synth`, RTL of commit 3ca78a8), so not met at the fast corner (Known issues) | `make synth` |
| units laid out at the layout size | every net routed, no router violation, no negative setup or hold slack at either corner | 16 of 16 units pass on this RTL and configuration, with setup and hold judged at both corners, the trackers laid out from a copy of commit 3ca78a8. The smallest setup slack at the slow corner is +7.3 ps and the smallest hold slack at the fast corner +4.6 ps, both in the filter pipeline (`doc/layout.rst`, Results) | `make pnr` |
| gate-level reset exit, layout-size netlist from X | every control output 0 or 1 in every cycle after reset | all 19 known in every cycle to edge 601, 17 of them unknown before reset, first credit at edge 257 (`make gate` on the netlist of `make synth-layout`, RTL of commit 3ca78a8: 180,683 cells with 63 macros, 22,921 flip-flops) | `make gate` |
| layout-size netlist in a top-level test | the test passes | `rs_flows` (4 scoreboard checks) and `sync_stale_word` (18 checks) pass, no error (`make gate-top` and `make gate-top GATE_TOP_TEST=sync_stale_word` on the netlist of `make synth-layout`, RTL of commit 3ca78a8) | `make gate-top` |
| proved properties | every property proved | 87 of 87 in 18 proofs (`.ci/run` of commit 02b9f07) | `make formal` |

The figures of `make synth`, `make synth-layout`, `make gate` and `make
gate-top` were measured on the RTL of commit 3ca78a8, which is that of this
tree. `make synth-layout` gave 180,683 cells with the 63 macros included,
22,921 flip-flops outside macros, a worst setup slack of +138.5 ps at the slow
corner and +753.0 ps at the fast corner, and a hold slack of +47.8 ps at the
slow corner and -1.9 ps (total -928.0 ps) at the fast corner before clock-tree
synthesis. `make gate` and `make gate-top` ran on that netlist.

The slowest path of `make synth` at the slow corner, and of `make
synth-layout`, runs from the input `s_axi_arlen`, behind its input delay of
30% of the clock, into the I/O port's `s_axi_arready` register (+124.8 ps at
full size and +138.5 ps at the layout size). The worst hold paths at the fast corner run into inputs of
128 x 64 register files, which hold for 50 ps, driven straight from a
flip-flop with ideal clocks.

`make synth` times the synthesized netlist before placement, without buffering
and with ideal clocks. It prints the flip-flops and cells of every unit, the
number of macros of the whole block, and the worst and total negative setup and
hold slack at the slow (WC) and fast (BC) corners, and `make synth-layout`
prints the same at the layout size. A slack figure that is missing, or a corner
that times no path, fails the target. Negative slack does not fail it: the
last line names the checks with negative slack. Cells are counted by the
instance names that synthesis keeps, and the logic of a small unit that
synthesis flattens into the top level is counted under `bz_home`. The report's
total of 276,699 cells at full size includes the 125 macros, which the cells
columns leave out. The timing run warns that the fast-corner XOR, XNOR and half-adder cells
carry an arc that the slow-corner cells lack. Those cells are timed by the
conditional arcs that both libraries share. The macro columns are read from the
reports of `make synth` and `make synth-layout` by unit. They give the macros that the ASAP7 RAM
wrappers (`rtl/bz_ram_asap7_1rw.v`, `rtl/bz_ram_asap7_1r1w.v`) place for the
RAM instances of each unit, which are 256 x 256, 256 x 128 and 256 x 64 SRAMs
in the filter and one 128 x 64 register file per 64 bits of width elsewhere,
except that an array of up to four rows and 64 bits is built from flip-flops.

| unit | flip-flops, full size | cells, full size | macros, full size | flip-flops, layout size | cells, layout size | macros, layout size |
|---|---|---|---|---|---|---|
| mesh ingress (`u_ingress`) | 720 | 3,400 | 8 | 720 | 3,396 | 8 |
| mesh egress (`u_egress`) | 334 | 1,976 | 0 | 334 | 1,974 | 0 |
| request buffer (`u_req_buffer`) | 6,112 | 39,053 | 2 | 5,816 | 37,803 | 2 |
| filter pipeline (`u_sf_pipe`) | 4,556 | 76,693 | 64 | 3,712 | 46,764 | 4 |
| recall entries (`u_recall`) | 757 | 5,370 | 0 | 757 | 5,445 | 0 |
| trackers (`u_tracker`) | 7,991 | 88,384 | 25 | 2,611 | 24,659 | 25 |
| snoop generator (`u_snoop_gen`) | 541 | 4,113 | 0 | 531 | 3,889 | 0 |
| response collector (`u_resp_collect`) | 35 | 35 | 0 | 35 | 35 | 0 |
| data buffer (`u_data_buf`) | 1,951 | 13,959 | 9 | 1,885 | 13,782 | 9 |
| memory port (`u_mem_port`) | 2,268 | 14,733 | 7 | 2,076 | 13,284 | 7 |
| I/O port (`u_io_port`) | 2,144 | 12,500 | 4 | 2,144 | 12,434 | 4 |
| atomic unit (`u_atomic`) | 510 | 4,263 | 5 | 821 | 5,565 | 3 |
| sync unit (`u_sync`) | 303 | 2,217 | 1 | 303 | 2,273 | 1 |
| drain engine (`u_drain`) | 318 | 1,583 | 0 | 270 | 1,401 | 0 |
| control block (`u_ctrl`) | 910 | 7,756 | 0 | 906 | 7,665 | 0 |
| top level (flattened logic) (`bz_home`) | 0 | 539 | 0 | 0 | 251 | 0 |
| total | 29,450 | 276,574 | 125 | 22,921 | 180,620 | 63 |

## Known issues

Each line gives the item and its reason.

- A deferred read on a list that the home has given up after a list error, or on the list of a word that SyncClear empties, stays in the table, and its agent's sync reads are refused, until a drain of its cluster cancels it (`doc/interface.rst`, Errors of the list).
- The cover point of sync error cause 3 (a resume walk of 64 entries without the TAIL) is never hit, because only a list with a loop reaches it and no sequence at the ports builds one (`dv/coverage_known_miss.txt`).
- The mesh ingress still needs 1,524 hold buffers in `make pnr`, because its request and response FIFOs take block inputs straight into register files, which take the clock later than the register that the port delays are timed from and hold for 50 ps, so `syn/port_latency.tcl` keeps the buffer cap of the hold repair raised.
- Paths between units are timed in `make pnr` only against the port delays of the shared constraints, because each unit is laid out on its own, and the event decoder, `req_err_valid` and the drain engine's `drain_walk` and `drain_done` leave no flip-flop, so only `make synth` times their paths (`doc/architecture.rst`, Unit outputs).
- The requirement of no negative hold slack at the fast corner is not met by the synthesized netlists: the full size shows -2.0 ps (total -929.1 ps in `make synth`) and the layout size -1.9 ps (total -928.0 ps in `make synth-layout`), both on the RTL of commit 3ca78a8, at register-file inputs fed straight from flip-flops, because the flow repairs hold only after clock-tree synthesis, which the full size has not been run through. Setup and the slow-corner hold have no negative slack.
- `make gate` checks only the exit from reset, with idle inputs and one CONFIG read, on the synthesized netlist rather than the netlist after placement and clock-tree synthesis, and its RAM stand-ins start with random rows, so an X read from a row that was never written is not seen.
- I/O reads reach 0.082 lines per cycle and writes 0.255 in `io_bandwidth` (`make test-top`), with a memory read latency drawn for each read from 20 to 140 cycles (AR handshake to first R beat), because the eight I/O entries of the request buffer each complete one read per memory latency and an I/O request is taken at most every other cycle while the mesh holds the turn.
- With RREADY held low, I/O reads can hold up to eight pool lines of the data buffer, because a tighter bound would lower the I/O read rate in the same proportion.
- DRAIN_STATUS.DONE waits for every tracker that is live when the walk ends, not only for those that name a masked agent, so an unrelated transaction can delay DONE.
- The atomic unit runs one operation at a time, and its wait from the execute request is not bounded in cycles, because it includes the requester's AtomicData and the data buffer's grants (`doc/architecture.rst`, RAM mapping).
- Events 0x0F and 0x10 count every completed tracker lookup, including the second lookup that removes an owner which answered a forward from its write-back buffer, so hits plus misses can exceed the requests looked up.
- `sync_sweep_mix` on seeds 7302, 20002, 20020, 20033 and 20034 and `sync_sweep_mem_err` on seeds 20006, 20017 and 20026 (`make test-top`) fail the test's requirement of at least one cancelled read, because on those seeds a racing SyncWrite resumed every deferred read of a masked agent before its drain cancel, or no drain found such a read, which the specification allows. No model, scoreboard or assertion error was seen in them (`dv/tests/known_issues.txt`).
- `wbb_record_again` on seeds 1806 and 1822 (`make test-top`) fails on the reference model's limit of four shared credits per agent, because the model counts a shared credit as held until the Comp of the request that used it, while the specification lets a request that ends with a Comp give up its entry just before that Comp, so that the Credit granting the entry again can leave the home first, as it does on those seeds. No agent, scoreboard value or assertion error is reported.
- A wbb = 1 answer that finds the five records of its agent in use is not recorded, because the home keeps one record for each credit that an agent can hold. The five are all in use only when stale records are among them, each left by an answer that reached the home after its WriteBack had been looked up, which needs an ECC error and a snoop that overtakes the WriteBack's Comp. A later miscorrection that names the agent owner of the unrecorded line again would then hang that agent's WriteBack of the line, whose lookup would send SendData to the surrendered buffer. No test reaches this case, and `a_note_room` of `bz_trk_surrender_chk` stops any run that does (interface specification, Write-back buffer).
- A recall that owes snoops waits at the recall fence while any WriteBack of its set owes SendData or WbData, because the fence compares sets and not lines (the trackers keep their lines in register files), so it can wait for a WriteBack of another line, and the wait is as long as that agent takes to send its data. The fence check takes five cycles from the victim to the line request or job of every recall that owes snoops.
- A drain walk read can report an entry that a lookup started one or two cycles earlier has just removed, and event 0x20 counts the drain request that follows, so the count can exceed the entries drained.
- An APB transfer in progress when `rst_n` falls does not complete after the reset, because PREADY is raised only after a setup phase, so the APB requester must be reset with the slice or abandon the transfer.
- At layout size the filter has one bank, so every F4 write stalls the F0 read and back-to-back lookups run at about half rate.
- The filter pipeline needs at least two recall entries, because with one the can-allocate count can leave a miss waiting for a recall entry that nothing will free (`doc/protocol_model.rst`). The shipped size has eight.
- The proofs of `make formal` run at reduced sizes where induction at full size stayed undecided, and progress is proved only for the request buffer's dispatch, one recall entry and the atomic unit's start, each under wait bounds that it assumes for the units around it (`doc/test_plan.rst`, Formal proofs).
- `.ci/run` took 2,891 s on a clean clone of commit 02b9f07, over the half-hour aim of CI, because each of the top-level mutants of `make mutants` rebuilds the top-level testbench (the 44 rows took 1,986 s, and row M60 alone 703 s, nearly all of it in its build), whose test groups are compiled at -O0, and at most two rows of the filter unit testbench build at once, whose largest file takes about 5.4 GB to compile.
- The limits of the testbench and the reference model, among them the checks that no test makes, are listed in `doc/test_plan.rst` (Testbench, Limits).
