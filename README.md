# Bludenz-HN

Bludenz-HN is one directory home-node slice of a 64-core coherent mesh. Sixteen
slices share the physical address space by an address hash. Each slice keeps a
sparse, inclusive snoop filter of 65,536 lines (4,096 sets of 16 ways, 50-bit
entries holding two agent pointers or a 16-bit coarse vector, SECDED protected),
orders every request to a line in a 96-entry request buffer without retries,
runs up to 64 transactions at once, forwards data directly from owner to
requester, and reads and writes memory through one AXI4 master. The RTL is
Verilog-2005 and the testbench is module-based SystemVerilog.

```
  mesh REQ/RSP/DAT in                                  mesh SNP/RSP/DAT out
          |                                                     ^
  +-------v---------+                                 +---------+--------+
  | bz_mesh_ingress |-------------------------------->|  bz_mesh_egress  |
  +--+---------+----+  responses   +-----------------+ +--^------^------^-+
     |         +------------------>| bz_resp_collect |    |      |      |
     |                             +--------+--------+    |      |      |
  +--v------------+ dispatch +-------------v+  lookups  +-+----------+   |
  | bz_req_buffer +--------->|  bz_tracker  |<--------->| bz_sf_pipe |   |
  +---------------+          +--+--------+--+           +-----+------+   |
        ^ recall lines          |        | snoop jobs         | victims  |
        |                       |   +----v---------+    +-----v-----+    |
        +-----------------------+---+ bz_snoop_gen |<---+ bz_recall |    |
                                |   +--------------+    +-----------+    |
  AXI4 master  +-------------+  |  +-------------+                       |
  <----------->| bz_mem_port |<-+->| bz_data_buf |-----------------------+
               +-------------+     +-------------+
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
  bypasses, background scrub and check-bit error injection.
- Eight recall entries that back-invalidate victims and drain dirty data.
- 64 transaction trackers for ReadShared, ReadUnique, Upgrade, ReadOnce,
  WriteBack and Evict, with invalidation ack counting, owner-to-requester
  forwarding with the dirty copy to home, the crossing write-back rules, and a
  hold on the line until the requester's completion ack.
- Snoop generator (pointer and coarse-group expansion, one snoop per cycle),
  response collector, 32-line data buffer, and an AXI4 memory port with
  same-line ordering and out-of-order returns.
- APB control block: identification, ECC and error logs, interrupt, scrub,
  drain registers and eight 48-bit event counters (register header
  `sw/bz_regs.h`).

Not built yet: the AXI4 I/O port (its slave ports accept nothing) and the
tracker flows of atomics and drain requests. The atomic unit (bz_atomic), the
drain engine (bz_drain) and the filter walk are built, but an Atomic request
still completes with an error response and drain requests do not yet reach the
request buffer.

## Layout

| path | contents |
|---|---|
| `rtl/` | RTL, `bz_home.f` (full size) and `bz_home_layout.f` (layout size) |
| `rtl/include/bz_defs.vh` | widths, encodings and flit formats for both sizes |
| `dv/tb/`, `dv/tests/` | top-level testbench, reference model and test list |
| `dv/unit/` | unit testbenches of the filter, request buffer, memory port, data buffer and control block |
| `dv/chk/` | bound assertion checkers |
| `formal/rb/` | request-buffer ordering proof |
| `model/` | Murphi models of the protocol and of the filter pipeline |
| `doc/` | specification (`interface.rst`), architecture, design review, test plan, models |
| `syn/` | synthesis and layout flow for ASAP7 |
| `sw/bz_regs.h` | register header |

## Build and test

The test command is `make ci`, which runs `make lint test elab mutants`.
`.ci/run` installs what is missing and calls it. Verilator, slang, Yosys and
the OpenROAD flow are expected on the machine.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the layout build |
| `make test` | unit tests (`test-sf`, `test-rb`, `test-mp`, `test-db`, `test-ctrl`) and top-level tests (`test-top`) |
| `make elab` | Yosys elaboration with no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutants of `dv/mutants.tsv` of the units listed in `dv/mutants_enabled.txt`, each against its test |
| `make formal` | request-buffer ordering proof (SymbiYosys) |
| `make model` | the protocol models under rumur (outside CI) |
| `make synth` | full-size synthesis and timing on ASAP7 (outside CI) |
| `make pnr` | layout-size flow to a routed design (outside CI, not run yet) |

## Measured results

| item | target | measured | make target |
|---|---|---|---|
| request flit to AXI read address, unloaded miss | at most 7 cycles | 7 cycles | `make test-top` (`tgt_latency`) |
| request flit to forwarded snoop, owned line | at most 7 cycles | 7 cycles | `make test-top` (`tgt_latency`) |
| 64 agents reading distinct missing lines, 100-cycle memory, 20,000 cycles | at least 0.45 lines per cycle | 0.468 | `make test-top` (`tgt_throughput`) |
| same, memory latency 60 to 140 cycles | reported only | 0.452 | `make test-top` (`tgt_throughput_jitter`) |
| same as the 0.45 row, scrub enabled at interval 0 | at least 0.45 lines per cycle | 0.468 | `make test-top` (`tgt_throughput_scrub`) |
| 64 agents ReadUnique on one line | no request overtaken | none overtaken, longest wait 3,019 cycles | `make test-top` (`tgt_fairness`) |
| same, line under recall | no request overtaken | none overtaken, longest wait 3,084 cycles | `make test-top` (`tgt_fairness_recall`) |
| bits per filter entry | 50 | 50 | `make test-sf` (stored words checked against an independent encoder) |
| background read start with a lookup offered in every cycle | within 20 cycles, 40 with scrub and drain walk both due | scrub 17, walk 20, both 34 | `make test-sf` (`scrub_under_load`, `walk_under_load`, `walk_and_scrub_under_load`) |
| flip-flops outside macros, full size | under 30,000 | 29,451 (see note) | `make synth` |
| clock, slow corner | 1.876 ns (533 MHz), no negative slack | worst setup slack -2,275 ps, -1,310 ps on an earlier netlist (see note) | `make synth` |
| hold, fast corner | no negative slack | -1.5 ps before clock-tree synthesis | `make synth` |

The synthesis figures come from `make synth` runs on the RTL before the last
changes to the trackers, data buffer and memory port. Those changes add about
450 flip-flops by the designers' Yosys counts, which were not measured by
`make synth`, so the final count may be close to the limit. The two timing
figures come from two such runs, and neither run reflects the final RTL.
The other rows come from `make test` on the landed RTL.

The mutant table `dv/mutants.tsv` holds 30 one-line faults drawn by
`make mutants-draw`. These are deliberate test bugs, applied only to a copy of
the tree. The 12 rows of the filter pipeline, request buffer, memory port and
control block are in CI and every one is killed by its unit test. The 18 rows
of the units tested only at the top level were run once against the
`dv/mutant.list` tests and are not in CI yet (see the known issues).

## Known issues

Each line gives the item and its reason.

- Clock target missed: at the slow corner the worst setup slack is -2,275 ps against the 1,876 ps period (`make synth`, best figure -1,310 ps on an earlier netlist), and hold shows -1.5 ps at the fast corner before clock-tree synthesis. The longest paths run from the filter's F2 result through the tracker's 64-way selects, from the tracker's finish arbiter into the request buffer's dispatch queue, through the data buffer's free count, and from the lookup arbiter into the filter bank select. Paths that start and end inside the filter pipeline had 209 ps of slack on the earlier netlist. The failing paths must be fixed in the RTL, and the clock stays at its target. The tracker and the request buffer now send every output from a register, which `make synth` has not measured yet.
- Flip-flops outside macros: 29,451 at full size (`make synth`) before the last changes, which add about 450 by estimate, so the 30,000 limit is not confirmed for the landed RTL.
- `make pnr` has not been run. The layout size still synthesizes to about 188,000 cells, which is past the whole-block limit of 40,000 cells, so layout has to go unit by unit.
- The gate-level test of the synthesized netlist has not been run.
- The AXI4 I/O port is not built. Its slave ports accept nothing, and `io_smoke` and `dr08_io_first_cycle` fail (listed in `dv/tests/known_issues.txt`).
- The atomic unit is not connected to the tracker, the data buffer and the egress yet. An Atomic request completes with an error response.
- Drain requests are not entered into the request buffer yet, because the trackers do not run them yet. A drain whose walk finds a masked holder therefore stops at that entry and DRAIN_STATUS.DONE never sets. The reference model has no drain, so `drain_copy_error` runs with the model switched off and checks through the agents and the scoreboard only.
- Events 0x0C (request appended to a wait chain) and 0x21 (outbound flit held for a link credit) have no source in this build and count nothing, because the request buffer and the mesh egress do not report them yet. Event 0x20 counts nothing until drain requests reach the request buffer.
- Coverage and SymbiYosys targets other than the request-buffer proof are not in CI yet, because the I/O port, atomics and drain walk are not built.
- Top-level mutants are not in CI. Run once, M01, M03, M04, M15, M19, M22, M23, M27 and M30 were killed and M05, M07, M08, M12, M17, M21, M25 and M26 survived (M29 was not finished). M05, M07, M08 and M12 change values that are never observed (defaults that every path overwrites, or an index past the end) and need equivalence proofs. M17 (wake-up history reset value), M21 (waiter position count), M25 (event 0x1A) and M26 (read-out count reset of the data buffer) need tests that the suite lacks. The lines of M03, M04, M08, M19, M20 and M22 were rewritten with the recall entries, data buffer and memory port, so these rows now name the matching new statements. M20 is killed by `make test-mp`, and the other five have not been run since.
- CI takes longer than its ten-minute aim because the top-level testbench build and the 40 top-level tests take most of it.
- The top-level testbench is built with `-Wno-fatal` because the bound checkers have width warnings. The RTL itself is lint clean.
- At layout size the filter has one bank, so every F4 write stalls the F0 read and back-to-back lookups run at about half rate.
- The filter pipeline needs at least two recall entries. With one, the can-allocate count can leave a miss waiting for a recall entry that nothing will free (found by the pipeline model, see `doc/protocol_model.rst`). The shipped size has eight.
- The pipeline model does not model oldest-first service of waiters, and the model run never reaches a wait for a free recall entry with the pipeline model's sizes.
