Bludenz-HN layout
=================

The slice is laid out with the stock OpenROAD flow on the ASAP7 platform at the
layout size, which has 256 filter sets and 16 trackers (define
``BZ_SIZE_LAYOUT``). At that size ``bz_home`` synthesizes to 165,169 cells
(``make synth-layout`` on commit 446a545), well past the 40,000 cells that one flow is expected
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

The units are the modules instantiated in ``bz_home``, 15 of them. The event
decoder ``bz_ctrl_events`` is one, although it has no register. The glue logic
of ``bz_home`` belongs to no unit and is not laid out.

Constraints
-----------

The clock ``clk`` has a period of 1,876 ps (533 MHz). Every input port has a
maximum input delay of 30% of the period and a minimum of 5%, and every output
port has a maximum output delay of 30% and a minimum of 5%. A unit port gets
exactly the delays of a block port, so a path from a unit input to a unit
output has 40% of the period. This budget holds only where a signal between
units leaves a flip-flop. The exceptions (the tracker's lookup port, the event
decoder and its inputs formed in ``bz_home``, ``req_err_valid`` and the drain
engine's state decodes) are listed in the architecture, Unit outputs, and only
``make synth`` times their paths. A unit without a clock port is timed against
a virtual clock of the same period.

Every port of a unit, a block port of ``bz_home`` included, is driven and
captured by a register of a neighbouring unit or block on the same balanced
clock tree, whose clock arrives at about the insertion delay of this unit's own
registers. Up to clock-tree synthesis the port delays are taken from the ideal
clock edge. Once the tree is built, ``syn/port_latency.tcl`` (run as
``PRE_CTS_TCL``, ahead of the hold and setup repair of that step) finds the
register or macro clock pin with the earliest clock arrival at the fast corner
and takes every input and output delay, minimum and maximum, from the clock
arrival at that pin (``-reference_pin``). The delay values stay those above.
The step prints the pin and its arrival at both corners in its log
(``port_latency:``). ``syn/report.sh`` quotes the two arrivals in the summary
line and fails a unit whose ``6_final.sdc`` has a port delay without the
reference pin. Before this change the ports were timed from the ideal edge, and
the hold repair put thousands of buffers behind block inputs that write
registers or register files directly (2,324 in the mesh ingress, 3,722 in the
memory port).

The clock insertion delay at the slow corner is about twice that at the fast
corner, and the hold repair of the flow works on both corners. The flow's
``cts`` target for the drain engine on commit e3359e1, with the earlier
configuration, stopped its hold repair at the 5 ps margin at the slow corner,
and its database, timed again in OpenSTA with its ``4_cts.sdc``, had a worst
hold slack of 5.0 ps at the slow corner and 48.6 ps at the fast one. A source
latency of a virtual clock cannot be set per corner in this OpenSTA, so one
latency would either time the fast corner with the slow corner's clock or
leave the slow corner's hold repair behind every input. The reference pin
carries the arrival of each corner instead, and the constraint is written with
the reference pin into ``4_cts.sdc``, which the later steps read and pass on
to ``6_final.sdc`` and to ``syn/pnr_check.tcl``. OpenSTA keeps one reference
pin per port, so the minimum and the maximum delays share the earliest pin.
Against the other registers of the unit this is pessimistic for the input hold
and the output setup checks and optimistic by the skew of the unit for the
input setup and the output hold checks, which are still tighter than from the
ideal edge. The event decoder has no register and keeps the delays from the
ideal edge.

With the port delays taken from the ideal edge and a 5 ps hold margin, the
hold repair after clock-tree synthesis had inserted 2,324 buffers in the mesh
ingress, 702 in the trackers and 1,584 in the filter pipeline. With this
configuration and its 20 ps margin, the two hold repairs together inserted
1,558, 19 and 554 (Results).

The mesh ingress takes the block input ``s_dat_flit`` into a register before
its data FIFO, so that the block input no longer writes the register file and
the head register of the FIFO directly. The register adds one cycle to inbound
data and needs no credit, because a flit in it always enters the FIFO in the
next cycle. The request and response FIFOs of the ingress still take their
block inputs directly, because a register in front of the request FIFO would
add a cycle to the request-to-AXI latency target.

The clock of a register file arrives later than that of the earliest register,
and its write port holds for 50 ps, so the inputs that write register files
still need hold buffers. ``syn/port_latency.tcl`` keeps the cap of new buffers
of the repair after clock-tree synthesis at the instance count of the unit,
because the mesh ingress needed more than the flow's default cap before this
change. The repair after global routing keeps the default cap.

The last hold repair of the flow works on the parasitics of global routing, and
the check reads those extracted from the routed wires. On paths from a register
into a register file the estimate was up to 14.3 ps optimistic (see Hold
estimate), so the repairs keep a hold margin of 20 ps (``HOLD_SLACK_MARGIN``).
The flow passes the variable to every call of ``repair_timing``, which is the
repair after clock-tree synthesis, the one after global routing and the
setup-only repair of the floorplan step, where it has no effect. The margin
therefore applies to both hold repairs.

The die of a unit is sized from its cells at 40% core utilization, which leaves
the mesh units with more port bits than the die edge takes at the default pin
spacing of two tracks (1,363 pins against 1,224 places for the mesh egress).
Pins are therefore placed one track apart. The data buffer is sized at 30%,
because its global routing overflowed at 40% (see Results). The trackers, the
request buffer and the filter pipeline are sized at 30% as well, because their
detailed routing still had 1,244, 3,951 and an unknown number of violations
open in the first pass at 40%.

The macro placer put the register files of the data buffer against the left die
edge, and the pin placer then packed 1,672 of the unit's 2,755 pins along that
edge, where global routing overflowed at the inner corners of the macro rows.
For this unit ``syn/data_buf_macros.tcl`` (run as ``MACRO_PLACEMENT_TCL``)
places the register files itself, one centred row per RAM with 8 um between
neighbouring macros for the wires from their pins, and the rows keep about 16
um from every core edge. The macro placer then finds every macro fixed and
places none. A fence for the macro placer (``RTLMP_FENCE_*``, 15 um inside the
core edges) was tried first, and the placer put the rows against the top and
bottom edges regardless. Floorplanning with the script (the flow's
``floorplan`` target) placed the output RAM's five register files between 69.1
and 102.7 um and the line RAM's four between 17.5 and 51.1 um in a core from
1.1 to 119.1 um, but the unit was not run further.

The pin placer put the clock pin near a corner of several units (the memory
port, the data buffer, the mesh ingress). In the clock-tree reports of the
memory port, the I/O port, the data buffer, the mesh ingress and the trackers,
the wire from there to the root buffer in the middle of the unit took 24 to 39
ps at the fast corner, and its slow edge made the root buffer take 26 to 63 ps.
All of this is clock insertion delay that the hold repair behind the block
inputs had to make up. ``syn/clock_pin.tcl`` therefore keeps the clock pin
within 1 um of the middle of the bottom edge. Placement and clock-tree
synthesis of the mesh ingress from the floorplan of an earlier run, once with
each pin position, gave an earliest clock arrival of 93.7 ps instead of 111.5
ps and 2,324 hold buffers instead of 2,769. The first attempts below ran before
this change.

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

The table gives the figures of ``make pnr`` for every unit, from the run on the
commit in the last column, whose RTL of that unit (with the RAM wrappers it
uses) is the RTL of this tree. The cell count is that of the unit's own
synthesis, which keeps logic that the whole-block synthesis removes behind
constant or unused ports. The area is that of the placed standard cells and
macros, and the utilization is that area over the core. The run time is the
wall time of the flow, or for a run resumed from its global-routing database
the sum of the times of its steps, on a shared machine that ran five to ten
flows at once on 8 cores, with two threads each, so the times are several times
those of an idle machine.

The runs on commits 9bc2a62, aa24f10 and 05e5186 used the configuration of
this tree, which differs on the last two only in the pin spacing of the data
buffer, a setting that no other unit reads. The rows of the event decoder
(commit 519bf91) and of the units of commit 02053f3 come from runs before the
clock pin constraint (``syn/clock_pin.tcl``), which does not apply to the
event decoder, because it has no clock port. A unit that did not finish is listed
with the hold buffers of its repair after clock-tree synthesis and, as its
peak memory, the memory of the detailed router when it was stopped.

.. list-table::
   :header-rows: 1

   * - unit
     - result
     - cells
     - area (um2)
     - utilization
     - routed nets
     - router violations
     - setup WNS, WC
     - setup TNS, WC
     - hold WNS, BC
     - hold buffers
     - run time
     - peak memory
     - commit
   * - ``bz_resp_collect``
     - pass
     - 283
     - 45
     - 53%
     - 485 of 485
     - 0
     - 953.3 ps
     - 0.0 ps
     - 50.5 ps
     - 0
     - 4,963 s
     - 1.5 GB
     - 9bc2a62
   * - ``bz_drain``
     - pass
     - 685
     - 142
     - 52%
     - 1,144 of 1,144
     - 0
     - 993.1 ps
     - 0.0 ps
     - 48.9 ps
     - 122
     - 908 s
     - 1.7 GB
     - 9bc2a62
   * - ``bz_ctrl_events``
     - pass (second attempt)
     - 47
     - 6
     - 70%
     - 106 of 106
     - 0
     - 616.2 ps
     - 0.0 ps
     - 187.6 ps
     - 0
     - 289 s
     - 0.9 GB
     - 519bf91
   * - ``bz_mesh_egress``
     - pass (second attempt)
     - 1,980
     - 381
     - 52%
     - 3,902 of 3,902
     - 0
     - 743.2 ps
     - 0.0 ps
     - 50.5 ps
     - 1
     - 2,677 s
     - 3.3 GB
     - 05e5186
   * - ``bz_mesh_ingress``
     - pass (resumed from global routing)
     - 3,398
     - 3,058
     - 44%
     - 7,904 of 7,904
     - 0
     - 795.5 ps
     - 0.0 ps
     - 6.6 ps
     - 2,412
     - 5,458 s
     - 3.7 GB
     - aa24f10
   * - ``bz_atomic``
     - pass
     - 5,467
     - 1,406
     - 43%
     - 6,954 of 6,954
     - 0
     - 564.2 ps
     - 0.0 ps
     - 7.0 ps
     - 522
     - 7,782 s
     - 3.5 GB
     - aa24f10
   * - ``bz_snoop_gen``
     - pass (resumed from global routing)
     - 3,813
     - 531
     - 42%
     - 4,067 of 4,067
     - 0
     - 149.0 ps
     - 0.0 ps
     - 51.4 ps
     - 9
     - 6,665 s
     - 3.5 GB
     - aa24f10
   * - ``bz_recall``
     - pass (resumed from global routing)
     - 5,388
     - 786
     - 43%
     - 5,715 of 5,715
     - 0
     - 483.9 ps
     - 0.0 ps
     - 46.8 ps
     - 6
     - 7,072 s
     - 2.8 GB
     - aa24f10
   * - ``bz_ctrl``
     - pass
     - 7,294
     - 993
     - 43%
     - 8,016 of 8,016
     - 0
     - 604.3 ps
     - 0.0 ps
     - 48.1 ps
     - 86
     - 2,815 s
     - 2.8 GB
     - 9bc2a62
   * - ``bz_io_port``
     - pass (second attempt)
     - 12,332
     - 3,170
     - 45%
     - 16,204 of 16,204
     - 0
     - 162.5 ps
     - 0.0 ps
     - 11.3 ps
     - 2,275
     - 11,487 s
     - 5.2 GB
     - 9bc2a62
   * - ``bz_mem_port``
     - unfinished in detailed routing (second attempt)
     - 13,931
     -
     -
     -
     -
     -
     -
     -
     - 3,770
     -
     - 7.0 GB
     - 9bc2a62
   * - ``bz_data_buf``
     - failed in global routing on three attempts, total overflow of 14 tracks on the first (given here), 85 and 1,577 on the others
     - 12,719
     -
     -
     -
     -
     -
     -
     -
     - 3,411
     - 7,804 s
     - 0.8 GB
     - 02053f3
   * - ``bz_tracker``
     - not finished, detailed routing stopped on both attempts (first pass at 40% on the second)
     - 22,600
     -
     -
     -
     -
     -
     -
     -
     - 702
     -
     - 6.5 GB
     - 02053f3
   * - ``bz_req_buffer``
     - not finished, detailed routing stopped on both attempts (first pass at 70% on the second)
     - 36,683
     -
     -
     -
     -
     -
     -
     -
     - 131
     -
     - 11.0 GB
     - 02053f3
   * - ``bz_sf_pipe``
     - not finished, detailed routing stopped on both attempts (first pass at 10% on the second)
     - 38,156
     -
     -
     -
     -
     -
     -
     -
     - 1,584
     -
     - 9.4 GB
     - 02053f3

The detailed router needs far more memory than the other steps on the larger
units. With two threads it held 6.2 GB at 40% of the first pass on the
trackers, 9.6 GB at 70% on the request buffer and 4.8 GB at 10% on the filter
pipeline (11.0 GB and 9.4 GB of resident memory when the last two were
stopped), while their global routing took 1.0 to 1.7 GB. Each of the three
units therefore needs most of a 24 GB machine for itself, and none of them
finished.

- The trackers, the request buffer and the filter pipeline ran first on commit
  02053f3 and were still in detailed routing when the time set for these runs
  ran out. The second attempt resumed each of them from its global-routing
  database of that run. The kernel killed the trackers' router when the
  machine ran out of memory, at 40% of the first pass with 1,244 violations
  open. The request buffer (at 70% of the first pass, 3,951 violations open)
  and the filter pipeline (at 10%) were stopped to keep the memory for the
  other units. The repair after global routing of the filter pipeline found
  181 endpoints failing setup at the slow corner by up to 42.9 ps (the victim
  sharer and address registers), where clock-tree synthesis had left 13.1 ps
  of setup slack, and repaired them to a worst setup slack of +1.6 ps before
  detailed routing.
- The data buffer failed in global routing on three attempts. The first, at
  30% utilization with the pins one track apart, left a total overflow of 14
  tracks at 19% use of the routing resources (a run at 40% before it left 50).
  Every overflowing cell of the routing grid lies within 6 um of the left die
  edge, at the inner corners of the two rows of register files that the macro
  placer put against that edge, where the pin placer had packed 1,672 of the
  unit's 2,755 pins. The second attempt placed the pins two tracks apart,
  which filled the whole left edge, and left 85 tracks around the macro rows.
  The third, on this tree's RTL with the clock pin constraint, kept every pin
  off the left edge (``-exclude left:*``) and left 1,577 tracks on the layers
  M2 to M7 at 26% use, after 2,841 hold buffers. The configuration keeps the
  pins of the first attempt, and the table gives its figures. Moving the
  macros away from the edge was not tried.
- The memory port's first attempt, on commit 02053f3, was killed by the kernel
  when the machine ran out of memory, 19 minutes into detailed routing. The
  second attempt, on this tree, repaired 48 hold endpoints after global routing
  and was still in detailed routing when the table was written, in its third
  optimization pass with 188 violations open at 80% of it and 7.0 GB in use.
- The I/O port's first attempt was stopped in floorplanning to free the machine
  for other runs, and the row gives its second.
- The mesh ingress, the snoop generator and the recall entries were in detailed
  routing when the time set for their first runs ran out, and were resumed from
  their global-routing databases. The mesh ingress was stopped once more by
  the kernel at 70% of the first pass, when the machine ran out of memory, and
  passed when resumed again from the same database.
- The event decoder stopped in clock-tree synthesis on commit e5125bc, because
  ``syn/unit_inputs.tcl`` found no register clock pin to take the insertion
  delay from and stopped the flow. Its inputs now keep the stated delays, and
  the second attempt passed. A run on the RTL before its ports were narrowed
  stopped in pin placement, with 464 pins for 300 places.
- The mesh egress was queued behind the data buffer and the control block, and
  its run was stopped 8 s into synthesis together with that queue, so the
  second attempt is its first complete run.

Hold estimate
~~~~~~~~~~~~~

The last hold repair of the flow works on the parasitics of global routing,
and the check reads those extracted from the routed wires. The atomic unit
passed with 7.0 ps of hold slack, but an earlier run without a hold margin
failed by 3.8 ps, so the error of the estimate was measured on copies of the
finished databases of the response collector, the drain engine, the event
decoder, the mesh egress, the control block, the snoop generator, the recall
entries and the atomic unit. The hold slack at the fast corner of every
endpoint under 60 ps was timed once with the estimate of the global-routing
step and once with the extracted parasitics of ``syn/pnr_check.tcl``.

.. list-table::
   :header-rows: 1

   * - path
     - estimate minus extracted slack
     - cause
   * - register to register
     - +0.4 to +5.6 ps
     - the estimate's wire capacitance is 1.4 to 1.9 times the extracted one,
       which delays launch and capture clock alike and the data path by 1.6
       to 2.9 ps
   * - block or unit input to register or RAM
     - -16.5 to -0.1 ps
     - the input delay is fixed, and the estimate's capture clock arrives 4.9
       to 14.2 ps late
   * - register to register file (atomic unit)
     - +9.5 to +14.3 ps
     - clock-tree synthesis builds one tree for the registers and one for the
       register files, and the estimate delays the first by 13.9 ps but the
       register-file clock pins by only 4.8 to 6.1 ps

These runs were made with the earlier 5 ps margin (``HOLD_SLACK_MARGIN``),
which does not cover the register-file paths. Repairing copies of the
global-routing databases with a margin of 20 ps had added 136 buffers in the
mesh ingress, 55 in the atomic unit and 40 or fewer in each of the other units
tried, with no negative setup slack, so the configuration of this tree keeps
20 ps in both hold repairs (Constraints).

Full-size timing
----------------

``make synth`` on commit aaa0f94 meets the 1,876 ps clock at the slow corner
with a worst setup slack of +162.9 ps and no negative total, timed on the
synthesized netlist before placement and with ideal clocks. Eight of the ten
worst paths start at a set bit of the filter's F2 line register (``f2_slice_addr_reg``),
which fans out into the trackers, pass through the set compare of the tracker
entries and the count of the entries that wait for a way in that set, and end
in the way-count bits of the F3 copy registers of the tracker groups
(``u_f3_entry``), and the other two of the ten it lists run from the filter's F4 set
register to its F4 row register. The filter's lookup ready leaves a flip-flop
(``lookup_ready_reg``). At the fast corner the hold slack is -2.0 ps (total
-883.8 ps) before clock-tree synthesis, which the full size has not been run
through. The run took 5,337 s with ``CORES=2`` at a load average of 20 to 48.
``make synth`` was not run on the RTL of this tree, whose units were proved
equal to those of commit aaa0f94 by eqy at the layout size.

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

``make synth-layout`` on the RTL of this tree (commit 446a545) gave a netlist
of 165,169 cells and 21,897 flip-flops outside macros, with a worst setup slack
of +217.0 ps at the slow corner and a hold slack of -2.0 ps (total -880.7 ps)
at the fast corner before clock-tree synthesis. ``make gate`` on that netlist
printed ``gate: PASS, 19 control outputs (17 unknown before reset) known in
every cycle from reset to edge 601, reset 1 cycles, first credit at edge 257``.
The same lines came from the netlist of commit aaa0f94 (165,257 cells) before
the names of this tree. The check was also seen to fail on an X forced onto
``s_apb_pready`` for one cycle, in a run of the same testbench on the RTL that
is not part of the target, and on a failed immediate assertion planted in a
scratch copy of ``bz_gate_tb.v``.

Layout-size netlist in the top-level testbench
----------------------------------------------

``make gate-top`` runs one top-level test on the layout-size netlist of
``make synth-layout``, the netlist that ``make gate`` simulates. Yosys
replaces every cell by the function of its TT liberty model and flattens the
netlist (``build/gate_top/bz_home_cells.v``), and Verilator builds the
layout-size top-level testbench (``make test-top-layout``) around it with the
macro stand-ins above. The bound checkers are left out, because they attach to
RTL modules, so the run is judged by the reference model, the scoreboard and
the invariant checker of the testbench. The test is ``GATE_TOP_TEST``
(``rs_flows`` by default) on its seed from ``dv/tests/top_layout.list``. The
filter back door of the drain and protocol tests reads RAM wrappers that the
netlist does not keep, so those tests fail in this build.

``make gate-top`` on the netlist of ``make synth-layout`` on commit aaa0f94,
printed ``PASS gate-top rs_flows``. Cell replacement
and flattening, Verilator, the C++ compile at ``-O0`` with two jobs and the
test took 2,866 s together at a load average of 14 to 48. Earlier runs printed
the same line on the netlists of commits 305f140 and 55d0ff8. ``make gate-top`` was not run on the
netlist of this tree.
