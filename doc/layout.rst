Bludenz-HN layout
=================

The slice is laid out with the stock OpenROAD flow on the ASAP7 platform at the
layout size, which has 256 filter sets and 16 trackers (define
``BZ_SIZE_LAYOUT``). At that size ``bz_home`` synthesizes to 158,197 cells
(``make synth-layout``), well past the 40,000 cells that one flow is expected
to take, so ``make pnr`` lays out each unit of ``bz_home`` as a block of its
own. Every unit is run from the same configuration (``syn/config.mk``) and the
same constraints (``syn/constraints.sdc``). The configuration variable
``BZ_UNIT`` names the module that is made the top of the flow.

Running the flow
----------------

``make pnr`` runs every unit in turn, fewest cells first, and prints one
summary line per unit at the end. ``UNIT`` restricts a run to the listed
modules and ``CORES`` sets the threads of each flow, for example
``make pnr UNIT="bz_drain bz_mem_port" CORES=3``. Each unit is run from an
empty directory ``build/pnr/<module>/``, which holds the flow's own tree, the
flow log ``flow.log``, the check log ``check.log`` and ``summary.txt``.

The units are the modules instantiated in ``bz_home``. The event decoder
``bz_ctrl_events`` has no register, and synthesis merges it into the glue logic
of ``bz_home`` (1,071 cells), which belongs to no unit and is not laid out.

Constraints
-----------

The clock ``clk`` has a period of 1,876 ps (533 MHz). Every input port has a
maximum input delay of 30% of the period and a minimum of 5%, and every output
port has a maximum output delay of 30% and a minimum of 5%, all against
``clk``. A unit port gets exactly the delays of a block port, so a path from
a unit input to a unit output has 40% of the period. This budget holds only
where a signal between units leaves a flip-flop, which the F2 status of the
filter does not (see the known issues of the README). A unit without a clock
port is timed against a virtual clock of the same period.

The port delays are taken from an ideal clock edge, while the unit's own
registers and RAMs see the clock after its insertion delay. For a block input
this is the stated budget, but a unit input that another unit drives is
launched by a register on the same block clock tree, whose clock arrives at
about the insertion delay of this unit's own registers. Timed from the ideal
edge, such an input failed hold by up to 210 ps wherever it was written
straight into a register or a RAM, and the repair needed thousands of buffers
(1,728 failing endpoints in the data buffer, 1,530 in the memory port). After
clock-tree synthesis, ``syn/unit_inputs.tcl`` therefore raises the minimum
delay of every unit input that is not an input of ``bz_home`` to the earliest
clock arrival at any register or macro clock pin of the unit, and never below
5% of the period. It prints the value in the log of that step
(``unit_inputs:``). The maximum delays and the delays of the block inputs
(``rst_n``, ``slice_id``, the mesh inbound channels, the AXI and APB ports and
the outbound credit returns) are unchanged.

The mesh ingress takes the block input ``s_dat_flit`` into a register before
its data FIFO, so that the block input no longer writes the register file and
the head register of the FIFO directly. The register adds one cycle to inbound
data and needs no credit, because a flit in it always enters the FIFO in the
next cycle. The request and response FIFOs of the ingress still take their
block inputs directly, because a register in front of the request FIFO would
add a cycle to the request-to-AXI latency target.

The ingress request and response FIFOs and the data register still take block
inputs, whose minimum delay of 94 ps is shorter than the clock insertion delay
of the unit (112 to 161 ps at the fast corner). The hold repair after clock-tree
synthesis therefore inserts about 2,800 buffers in the ingress, more than the
flow's default cap of new buffers allows, and ``syn/unit_inputs.tcl`` raises
that cap to the instance count of the unit in this repair. The repair after
global routing keeps the default cap.

The last hold repair of the flow works on the parasitics of global routing, and
the check reads those extracted from the routed wires. The repair therefore
keeps a hold margin of 5 ps (``HOLD_SLACK_MARGIN``).

The die of a unit is sized from its cells at 40% core utilization, which
leaves the mesh units with more port bits than the die edge takes at the
default pin spacing of two tracks (1,363 pins against 1,224 places for the
mesh egress). Pins are therefore placed one track apart.

Checks
------

After the flow, ``syn/pnr_check.tcl`` reads the final database with the
parasitics that OpenRCX extracted from the routed wires, propagates the clock
and reports the following, which ``syn/report.sh`` turns into the summary
line:

.. list-table::
   :header-rows: 1

   * - check
     - source
     - pass
   * - every net routed
     - signal and clock nets with two or more pins that carry no wire
     - none
   * - router DRC violations
     - ``5_route_drc.rpt`` of the detailed router
     - none
   * - worst setup slack, slow corner (WC, SS libraries)
     - ``pnr_check.tcl``
     - not negative
   * - worst hold slack, fast corner (BC, FF libraries)
     - ``pnr_check.tcl``
     - not negative

A unit that fails any row, whose flow stops, or whose check cannot run is
reported as failed, and ``make pnr`` then exits with an error after the other
units have run. The summary line also gives the cell count of the unit's
synthesis, the placed area and utilization of the final database, the total
negative setup slack at the slow corner, the hold buffers inserted by the
repairs after clock-tree synthesis and after global routing, the wall time of
the flow and the peak memory of its largest step.

Results
-------

The table gives every unit of ``bz_home`` with its cell count in the
whole-block synthesis of ``make synth-layout`` on commit 88ed692 and, for the
units that were run, the figures of ``make pnr``. The atomic unit was rewritten
by the merge of commit 0704e9c, so its row and the block cell counts describe
the RTL before that merge. Every other unit's RTL is unchanged since. The unit cell count is that
of the unit's own synthesis, which keeps logic that the whole-block synthesis
removes behind constant or unused ports. The run time is the wall time of the
flow on a shared machine with 3 cores per flow and two flows at once.

.. list-table::
   :header-rows: 1

   * - unit
     - cells in the block
     - result
     - cells of the unit
     - routed nets
     - router violations
     - worst setup slack WC
     - worst hold slack BC
     - run time
     - commit
   * - ``bz_resp_collect``
     - 35
     - pass
     - 283
     - 486 of 486
     - 0
     - 973.7 ps
     - 50.4 ps
     - 640 s
     - 88ed692
   * - ``bz_drain``
     - 170
     - pass
     - 685
     - 1,139 of 1,139
     - 0
     - 991.6 ps
     - 49.5 ps
     - 890 s
     - 88ed692
   * - ``bz_mesh_egress``
     - 2,230
     - pass
     - 2,232
     - 4,406 of 4,406
     - 0
     - 769.6 ps
     - 46.7 ps
     - 2,708 s
     - c21058d
   * - ``bz_mesh_ingress``
     - 2,499
     - failed in clock-tree synthesis, hold repair stopped at the buffer cap
     -
     -
     -
     -
     -
     - 363 s
     - c21058d
   * - ``bz_atomic``
     - 3,432
     - failed, negative hold slack
     - 3,582
     - 5,537 of 5,537
     - 0
     - 868.9 ps
     - -3.8 ps
     - 1,187 s
     - c21058d
   * - ``bz_snoop_gen``
     - 3,778
     - pass
     - 3,855
     - 4,126 of 4,126
     - 0
     - 175.8 ps
     - 49.4 ps
     - 601 s
     - 56e4517
   * - ``bz_recall``
     - 5,416
     - not run
     -
     -
     -
     -
     -
     -
     -
   * - ``bz_ctrl``
     - 7,435
     - not run
     -
     -
     -
     -
     -
     -
     -
   * - ``bz_io_port``
     - 12,402
     - not run
     -
     -
     -
     -
     -
     -
     -
   * - ``bz_mem_port``
     - 12,961
     - stopped unfinished in detailed routing with 4 router violations left, after six iterations of the router (commit 93ae99f)
     -
     -
     -
     -
     -
     -
     -
   * - ``bz_data_buf``
     - 12,667
     - not run
     -
     -
     -
     -
     -
     -
     -
   * - ``bz_tracker``
     - 21,117
     - not run
     -
     -
     -
     -
     -
     -
     -
   * - ``bz_req_buffer``
     - 34,400
     - not run
     -
     -
     -
     -
     -
     -
     -
   * - ``bz_sf_pipe``
     - 38,584
     - not run
     -
     -
     -
     -
     -
     -
     -

The response collector and the drain engine were run before the pin spacing
and the cap on hold buffers were set (commits c21058d and 93ae99f) and were not
run again. The mesh ingress writes ``s_dat_flit`` straight into the register
file of its data FIFO. Its hold repair after clock-tree synthesis found 791
endpoints failing by up to 213 ps and stopped at the cap, after 2,331 buffers,
with -99 ps of hold slack left. The atomic unit met
every check except hold at the fast corner, where its worst path runs from the
slot register ``ex_slot_reg`` to the read address of the operand register file
and fails by 3.8 ps. The hold repairs of the flow left this path, whose
clock reaches the register file 10 ps after the slot register, and the macro's
hold time of 50 ps is the same at both corners. Why the repair did not reach
it was not examined. Units marked not run
were not started, or were stopped unfinished, before the time set for this
run ran out. The data buffer was started before the cap on hold buffers was
set, and that run was stopped in floorplanning. A run of the rewritten atomic
unit on commit 0704e9c was stopped unfinished in detailed routing.

Full-size timing
----------------

The worst setup paths of the full-size netlist (``make synth``) start at the
request buffer's line register file and cross the line net of the dispatch head (73 loads, about 0.39 ns), the
tracker's lookup select and the filter's bank-conflict compare into the
filter's lookup ready, and end in the tracker's lookup arbiter. That ready
reaches the tracker without a register. The registered filter action that
follows it fans out to every tracker entry, a net of 129 loads.

Gate-level reset test
---------------------

``make gate`` simulates the layout-size netlist of the whole block
(``1_2_yosys.v`` of ``make synth-layout``, which it runs when the netlist is
missing) in Icarus Verilog with the platform's RVT cell models and
``empty.v``. The macros are replaced by the stand-ins of
``dv/gate/bz_gate_macros.v``, which wrap the project's RAM model
(``rtl/bz_ram_1rw.v``) or, for the register file, follow its two-port
behaviour with a bit mask. The platform's own macro models do not match the
read and write behaviour that the RTL was written against. Like the project's
model, the stand-ins fill their rows with random values, so the test starts
every flip-flop from X but no RAM row.

The testbench ``dv/gate/bz_gate_tb.v`` holds every input idle, samples
``rst_n`` low at one edge (the shortest reset the specification allows,
``+RESET_CYCLES=`` sets more), reads CONFIG once after initialization and runs
600 cycles (``+CYCLES=``). In the middle of every cycle from the first reset
edge on, each of the 19 control outputs must be 0 or 1: ``irq``, the three
inbound credits, the mesh and AXI valid and ready outputs, ``s_apb_pready``
and ``s_apb_pslverr``. In reset cycles every one of them except
``s_apb_pslverr`` must be 0, and the first ``s_req_credit`` pulse must come in
the cycle of edge 257. The run prints one line that starts with
``gate: PASS`` or ``gate: FAIL``, and the target fails without a PASS line.

On commit 2749677, with the netlist of ``make synth-layout`` on commit 88ed692
(before the atomic unit was rewritten), ``make gate`` printed ``gate: PASS, 19
control outputs (17 unknown before reset) known in every cycle from reset to
edge 601, reset 1 cycles, first credit at edge 257``. ``make synth-layout`` and
``make gate`` on commit 0704e9c, whose RTL is that of this tree, gave a netlist
of 157,738 cells (4,139 in the atomic unit) and printed the same line. Compiling the netlist
took about 2 minutes and the run about 2 minutes. The check was also seen to
fail on an X forced onto ``s_apb_pready`` for one cycle, in a run of the same
testbench on the RTL that is not part of the target.

Full-size netlist in the top-level testbench
--------------------------------------------

The top-level testbench is built at full size only, so the layout-size netlist
cannot run a top-level test. ``make gate-top`` takes the full-size netlist of
``make synth`` instead, replaces every cell by the function of its TT liberty
model and flattens it with Yosys, and builds the top-level testbench around it
with the macro stand-ins above and without the bound checkers, which attach to
RTL modules. It then runs one test (``GATE_TOP_TEST``, ``rs_flows`` by default)
on its seed from ``dv/tests/top.list``. The filter back door of the drain
tests reads RAM wrappers that the netlist does not keep, so those tests fail
in this build.

``make gate-top`` has not been run. Only its first two steps were tried, on the
layout-size netlist: the cell replacement and flattening took about 4 minutes,
and a Verilator lint of the flattened netlist alone passed after 1,157 s of
wall time (324 s of CPU on a loaded machine) with 5.4 GB of memory. The
full-size netlist is about 1.6 times larger, so the build did not fit in the
time left, and a run of ``make synth`` for its netlist was stopped unfinished.
