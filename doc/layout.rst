Bludenz-HN layout
=================

The slice is laid out with the stock OpenROAD flow on the ASAP7 platform at the
layout size, which has 256 filter sets and 16 trackers (define
``BZ_SIZE_LAYOUT``). At that size ``bz_home`` synthesizes to 180,683 cells
(``make synth-layout`` on the RTL of commit 3ca78a8), well past the 40,000
cells that one flow is expected to take, so ``make pnr`` lays out each unit of
``bz_home`` as a block of its own. Every unit is run from the same configuration
(``syn/config.mk``) and the same constraints (``syn/constraints.sdc``). The
configuration variable ``BZ_UNIT`` names the module that is made the top of the
flow.

Running the flow
----------------

``make pnr`` runs every unit in turn, fewest cells first, and prints one
summary line per unit at the end. ``UNIT`` restricts a run to the listed
modules and ``CORES`` sets the threads of each flow, for example
``make pnr UNIT="bz_drain bz_mem_port" CORES=3``. Each unit is run from an
empty directory ``build/pnr/<module>/``, which holds the flow's own tree, the
flow log ``flow.log``, the check log ``check.log`` and ``summary.txt``.

The units are the modules instantiated in ``bz_home``, 16 of them. The event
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

Each port also sees the neighbouring unit or block. Every input is driven by a
BUFx2 of the platform (``set_driving_cell``), and every output carries a load
of 3.97 fF (``set_load``), which is the input of a BUFx2 (0.51 fF) behind 20 um
of signal wire at the platform's 0.173 fF/um. The flow keeps both in every
constraint file that it writes, ``6_final.sdc`` included.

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
1,524, 31 and 901 in the runs of Results.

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
because its global routing overflowed at 40%. The trackers, the request buffer
and the filter pipeline are sized at 30% as well, because their detailed
routing still had 1,244, 3,951 and an unknown number of violations open in the
first pass at 40%.

The macro placer put the register files of the data buffer against the left die
edge, and the pin placer then packed 1,672 of the unit's 2,755 pins along that
edge, where global routing overflowed at the inner corners of the macro rows.
For this unit ``syn/data_buf_macros.tcl`` (run as ``MACRO_PLACEMENT_TCL``)
places the register files itself, one centred row per RAM with a channel of
10.8 um between neighbouring macros for the wires from their pins. The macro
placer then finds every macro fixed and places none. A fence for the macro
placer (``RTLMP_FENCE_*``, 15 um inside the core edges) was tried first, and
the placer put the rows against the top and bottom edges regardless.

The channel is two pitches of the M5 power straps (5.4 um) wide. With the
8 um channels of the second attempt, the 2 um halos of the macros left 4 um
for standard cells, and where no strap fell into that width the cells had no
ground connection (Earlier attempts). A channel of 10.8 um leaves 6.8 um,
which is more than one strap pitch. The five register files of the output RAM,
8.36 um wide each, then make a row of 85.0 um, and the core is about 118 um
wide at 30% utilization, so the row keeps about 16 um from the left and right
core edges. The two rows, 18 um apart, keep about as much from the top and
bottom edges.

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
ps and 2,324 hold buffers instead of 2,769.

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
   * - worst setup slack, slow corner (WC, SS libraries) and fast corner (BC, FF libraries)
     - ``pnr_check.tcl``
     - not negative at either corner
   * - worst hold slack, slow and fast corners
     - ``pnr_check.tcl``
     - not negative at either corner

A unit that fails any row, whose flow stops, or whose check cannot run is
reported as failed, and ``make pnr`` then exits with an error after the other
units have run. The summary line also gives the cell count of the unit's
synthesis, the placed area and utilization of the final database, the total
negative setup and hold slack at each corner, the hold buffers inserted by the
repairs after clock-tree synthesis and after global routing, the wall time of
the flow and the peak memory of its largest step.

Results
-------

The table below gives the units laid out with the configuration of this
tree, with the driving cell and output load of Constraints and setup and hold
judged at both corners. Every row comes from the RTL of this tree, every unit
passes, and every total negative slack was 0.0 ps. The first twelve rows used
``make pnr-unit`` with three threads (two for the event decoder), up to
three flows at once beside the test suite, on copies of commits 8a4b6d2 and
39a53f2 and, for the recall entries and the
atomic unit, of commit 80c8578 with the RTL of those two units from commit
18cc410. In each copy the RTL of the unit and its submodules and the ``syn/``
files that the flow and ``syn/pnr_check.tcl`` read equal those of this tree.
The recall entries and the response collector were run again later, as given
below.
Since those runs ``syn/report.sh`` only rejects a slack figure of a corner
that timed no path, which none of them printed.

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
     - setup WNS, BC
     - hold WNS, WC
     - hold WNS, BC
     - hold buffers
     - run time
     - peak memory
   * - ``bz_ctrl_events``
     - pass
     - 51
     - 6
     - 63%
     - 111 of 111
     - 0
     - 589.9 ps
     - 676.1 ps
     - 200.1 ps
     - 193.6 ps
     - 0
     - 174 s
     - 0.9 GB
   * - ``bz_resp_collect``
     - pass
     - 289
     - 45
     - 52%
     - 491 of 491
     - 0
     - 866.7 ps
     - 1116.4 ps
     - 103.8 ps
     - 50.4 ps
     - 0
     - 331 s
     - 1.6 GB
   * - ``bz_drain``
     - pass
     - 1,392
     - 238
     - 46%
     - 1,928 of 1,928
     - 0
     - 828.4 ps
     - 1091.2 ps
     - 100.6 ps
     - 50.8 ps
     - 0
     - 1,357 s
     - 2.0 GB
   * - ``bz_sync``
     - pass
     - 2,218
     - 621
     - 43%
     - 2,797 of 2,797
     - 0
     - 391.1 ps
     - 886.3 ps
     - 99.0 ps
     - 41.1 ps
     - 0
     - 1,502 s
     - 2.1 GB
   * - ``bz_mesh_egress``
     - pass
     - 1,945
     - 380
     - 52%
     - 3,865 of 3,865
     - 0
     - 622.3 ps
     - 982.5 ps
     - 104.0 ps
     - 51.5 ps
     - 0
     - 2,043 s
     - 2.1 GB
   * - ``bz_mesh_ingress``
     - pass
     - 3,400
     - 2,993
     - 44%
     - 7,021 of 7,021
     - 0
     - 601.1 ps
     - 990.0 ps
     - 77.0 ps
     - 22.5 ps
     - 1,524
     - 2,755 s
     - 3.7 GB
   * - ``bz_snoop_gen``
     - pass
     - 3,813
     - 531
     - 42%
     - 4,063 of 4,063
     - 0
     - 46.8 ps
     - 706.9 ps
     - 103.7 ps
     - 51.4 ps
     - 0
     - 1,095 s
     - 3.8 GB
   * - ``bz_recall``
     - pass
     - 5,344
     - 757
     - 43%
     - 5,700 of 5,700
     - 0
     - 418.6 ps
     - 906.5 ps
     - 94.2 ps
     - 49.8 ps
     - 0
     - 1,200 s
     - 2.4 GB
   * - ``bz_atomic``
     - pass
     - 5,552
     - 1,677
     - 43%
     - 7,190 of 7,190
     - 0
     - 379.8 ps
     - 900.5 ps
     - 90.5 ps
     - 17.6 ps
     - 59
     - 1,361 s
     - 3.2 GB
   * - ``bz_ctrl``
     - pass
     - 8,111
     - 1,092
     - 42%
     - 8,854 of 8,854
     - 0
     - 387.7 ps
     - 885.5 ps
     - 103.8 ps
     - 51.1 ps
     - 0
     - 1,409 s
     - 3.3 GB
   * - ``bz_io_port``
     - pass
     - 12,287
     - 3,004
     - 42%
     - 13,932 of 13,932
     - 0
     - 104.4 ps
     - 751.5 ps
     - 82.8 ps
     - 16.5 ps
     - 19
     - 1,919 s
     - 5.3 GB
   * - ``bz_mem_port``
     - pass
     - 13,931
     - 4,209
     - 42%
     - 16,380 of 16,380
     - 0
     - 234.3 ps
     - 824.5 ps
     - 62.7 ps
     - 24.9 ps
     - 6
     - 3,151 s
     - 6.8 GB

   * - ``bz_tracker``
     - pass
     - 24,724
     - 10,375
     - 31%
     - 28,837 of 28,837
     - 0
     - 161.5 ps
     - 439.6 ps
     - 44.5 ps
     - 29.2 ps
     - 36
     - 2,409 s
     - 15.2 GB
   * - ``bz_data_buf``
     - pass
     - 13,751
     - 4,671
     - 32%
     - 17,308 of 17,308
     - 0
     - 59.4 ps
     - 672.8 ps
     - 81.6 ps
     - 32.2 ps
     - 0
     - 2,021 s
     - 8.1 GB
   * - ``bz_req_buffer``
     - pass
     - 38,624
     - 6,191
     - 31%
     - 38,449 of 38,449
     - 0
     - 71.9 ps
     - 673.8 ps
     - 101.8 ps
     - 29.3 ps
     - 0
     - 4,373 s
     - 14.1 GB
   * - ``bz_sf_pipe``
     - pass
     - 46,804
     - 15,985
     - 31%
     - 47,893 of 47,893
     - 0
     - 7.3 ps
     - 763.6 ps
     - 86.9 ps
     - 4.6 ps
     - 901
     - 5,777 s
     - 19.3 GB

The request buffer ran from a copy of commit 4a7ca55 with ``make pnr-unit``
and four threads, beside the testbench builds of the test suite. The filter
pipeline ran from a copy of commit 41f4c4e with the flow's Makefile and the
variables of ``make pnr-unit``, to clock-tree synthesis with three threads
beside the request buffer's flow, and then to the end with four threads as
the only large flow on the machine, followed by ``syn/pnr_check.tcl`` and
``syn/report.sh`` as ``make pnr-unit`` runs them. Its run time is the sum of
the wall times of the two parts. The recall entries ran from a copy of
commit 66741a1 with ``make pnr-unit`` and two threads, beside another unit's
flow, ``make synth-layout`` and ``make gate``. The response collector ran
from a copy of commit 861dbb0 with ``make pnr-unit`` and two threads. The
trackers ran from a copy of commit 3ca78a8 with ``make pnr-unit`` and four
threads until the kernel stopped their detailed routing for lack of memory
after 20 minutes, while another build was running. The flow was then taken up
again from its global-routing database with the flow's Makefile and six
threads, followed by ``syn/pnr_check.tcl`` and ``syn/report.sh`` as ``make
pnr-unit`` runs them. The run time of the trackers is the 593 s of the steps
kept from the first part plus the 1,816 s of the second, and the summary line
of the run gives only the second. Their hold buffers were inserted after
clock-tree synthesis in the first part, and the peak memory is that of the
second detailed routing. In these copies the RTL of the unit and its
submodules and the ``syn/`` files equal this tree's. The data buffer ran from
a copy of commit c134883, to global routing with one thread and then to the
end with four
threads, its run time the sum of the wall times of the steps. The rows below, from ``Results on the earlier constraints`` on, come
from the configuration before the driving cell and output load were added,
with setup judged at the slow corner and hold at the fast corner only, and are
void for this tree.

Results on the earlier constraints
----------------------------------

The table below is that of release 1.0. Every row comes from the
configuration of this tree (the ``syn/`` files) and from the RTL of release
1.0, which is that of commit c606dbd, and gives the latest attempt of its
unit. The rows of the units whose RTL has changed since are void for this
tree, and their runs on its RTL are given in Units changed after release 1.0. The twelve units whose RTL has not
changed since commit 446a545 were run from copies of the commits 84f501b,
ec6c68a, 0f1c6e6, 2d8fbbf and 446a545, the filter pipeline from a copy of
commit 7951f6d, the request buffer from a copy of commit c606dbd and the data
buffer's third attempt from a copy of commit d0deb3d. In every
copy the RTL of the unit, its submodules, the RAM wrappers, ``rtl/include``
and the ``syn/`` files that the unit reads are those of this tree. The copies
older than commit d0deb3d have 8 um channels in ``syn/data_buf_macros.tcl``,
which only the data buffer reads.

The runs called the flow's Makefile with the variables of ``make pnr-unit``
(``BZ_SIZE=layout``, ``BZ_UNIT``), stage by stage, and then
``syn/pnr_check.tcl`` and ``syn/report.sh`` as ``make pnr-unit`` does. The
smaller units ran with two threads each. The trackers and the first attempts
of the request buffer and the filter pipeline ran to global routing with three
or four threads, and then detailed routing and the last steps one at a time
with eight threads, each resumed from its own global-routing database, because
their detailed router needs 11 to 18 GB. The second attempts of the filter
pipeline and the request buffer ran to global routing with three threads and
the data buffer's third attempt with two, and each then ran detailed routing
with eight as the only detailed router on the machine.
The run time is the sum of the wall times of the steps on a machine that ran up
to eight flows and the test suite at once, so it is several times that of an
idle machine. The hold buffers are those of the hold repairs after clock-tree
synthesis and after global routing, and the port clock is the arrival of the
clock at the register that ``syn/port_latency.tcl`` took the port delays from,
at the fast and at the slow corner.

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
     - port clock, BC / WC
     - run time
     - peak memory
   * - ``bz_resp_collect``
     - pass
     - 283
     - 45
     - 53%
     - 485 of 485
     - 0
     - 878.6 ps
     - 0.0 ps
     - 50.5 ps
     - 0
     - 34.7 / 76.7 ps
     - 1,351 s
     - 1.6 GB
   * - ``bz_drain``
     - pass
     - 685
     - 133
     - 48%
     - 1,022 of 1,022
     - 0
     - 906.1 ps
     - 0.0 ps
     - 49.0 ps
     - 0
     - 56.7 / 125.0 ps
     - 664 s
     - 1.7 GB
   * - ``bz_ctrl_events``
     - pass
     - 47
     - 6
     - 70%
     - 106 of 106
     - 0
     - 616.2 ps
     - 0.0 ps
     - 187.6 ps
     - 0
     - ideal edge
     - 173 s
     - 0.9 GB
   * - ``bz_mesh_egress``
     - pass
     - 1,945
     - 380
     - 52%
     - 3,863 of 3,863
     - 0
     - 661.2 ps
     - 0.0 ps
     - 51.6 ps
     - 0
     - 64.4 / 133.6 ps
     - 2,931 s
     - 3.3 GB
   * - ``bz_mesh_ingress``
     - pass
     - 3,398
     - 2,995
     - 44%
     - 7,050 of 7,050
     - 0
     - 722.7 ps
     - 0.0 ps
     - 20.7 ps
     - 1,558
     - 93.7 / 154.5 ps
     - 3,839 s
     - 3.3 GB
   * - ``bz_atomic``
     - pass
     - 5,467
     - 1,368
     - 42%
     - 6,434 of 6,434
     - 0
     - 438.7 ps
     - 0.0 ps
     - 27.6 ps
     - 2
     - 91.6 / 165.8 ps
     - 4,716 s
     - 3.5 GB
   * - ``bz_snoop_gen``
     - pass
     - 3,813
     - 531
     - 42%
     - 4,060 of 4,060
     - 0
     - 64.1 ps
     - 0.0 ps
     - 51.4 ps
     - 0
     - 70.7 / 144.2 ps
     - 3,596 s
     - 3.5 GB
   * - ``bz_recall``
     - pass
     - 5,388
     - 786
     - 43%
     - 5,707 of 5,707
     - 0
     - 388.3 ps
     - 0.0 ps
     - 49.8 ps
     - 0
     - 69.1 / 128.6 ps
     - 1,730 s
     - 2.4 GB
   * - ``bz_ctrl``
     - pass
     - 7,294
     - 984
     - 42%
     - 7,926 of 7,926
     - 0
     - 424.2 ps
     - 0.0 ps
     - 50.8 ps
     - 0
     - 72.7 / 137.6 ps
     - 4,700 s
     - 3.3 GB
   * - ``bz_io_port``
     - pass
     - 12,287
     - 3,003
     - 42%
     - 13,929 of 13,929
     - 0
     - 151.3 ps
     - 0.0 ps
     - 25.0 ps
     - 18
     - 114.5 / 203.3 ps
     - 5,508 s
     - 5.9 GB
   * - ``bz_mem_port``
     - pass
     - 13,931
     - 4,210
     - 42%
     - 16,389 of 16,389
     - 0
     - 276.7 ps
     - 0.0 ps
     - 24.5 ps
     - 17
     - 132.6 / 221.1 ps
     - 4,536 s
     - 8.5 GB
   * - ``bz_data_buf``
     - pass
     - 13,665
     - 4,661
     - 32%
     - 17,329 of 17,329
     - 0
     - 60.4 ps
     - 0.0 ps
     - 19.8 ps
     - 63
     - 130.7 / 226.1 ps
     - 1,899 s
     - 9.0 GB
   * - ``bz_tracker``
     - pass
     - 22,702
     - 5,173
     - 31%
     - 23,912 of 23,912
     - 0
     - 120.1 ps
     - 0.0 ps
     - 35.1 ps
     - 19
     - 169.2 / 280.6 ps
     - 2,345 s
     - 11.4 GB
   * - ``bz_req_buffer``
     - pass
     - 37,734
     - 6,097
     - 31%
     - 37,672 of 37,672
     - 0
     - 56.8 ps
     - 0.0 ps
     - 51.4 ps
     - 0
     - 193.3 / 306.8 ps
     - 3,020 s
     - 15.5 GB
   * - ``bz_sf_pipe``
     - pass
     - 38,206
     - 15,025
     - 31%
     - 41,608 of 41,608
     - 0
     - 10.2 ps
     - 0.0 ps
     - 29.0 ps
     - 168
     - 167.2 / 277.5 ps
     - 4,855 s
     - 17.5 GB

- The filter pipeline's second attempt, on the RTL with the early same-set
  flags, the hold table's outcome of a hit and the registered drain mask,
  passes with a worst setup slack of +10.2 ps at the slow corner. Its first
  attempt is under Earlier attempts.
- The request buffer's second attempt, on the RTL that selects the accepted
  request by the ready registers, passes with a worst setup slack of +56.8 ps
  at the slow corner and needs no hold buffer.
- The data buffer's third attempt, with 10.8 um channels between its register
  files, runs the flow to its end and passes with a worst setup slack of
  +60.4 ps at the slow corner and a hold slack of 19.8 ps after 63 hold
  buffers.
- The memory port's detailed routing was stopped in its third pass when the
  machine was needed elsewhere, and the row is that of the run resumed from its
  global-routing database with eight threads.

Every unit passes, the data buffer on its third attempt with
this configuration, the request buffer and the filter pipeline on their second
and the other twelve units on their first.

Units changed after release 1.0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The synchronization words added bz_sync and changed the RTL of the mesh
ingress, the filter pipeline, the trackers, the atomic unit, the drain engine,
the control block and the event decoder, which voids their rows above. The
rows below are those of the units laid out again on the RTL of this tree, with
the configuration of release 1.0 (the ``syn/`` files of this tree, whose only
change is the unit list of ``syn/Makefile``). Each ran ``make pnr-unit
BZ_UNIT=<unit>`` from start to end on a copy of the commit given, in which the
RTL of the unit, its submodules, the RAM wrappers and ``rtl/include`` equal
those of this tree: commit c4b4ec0 for bz_sync, the event decoder and the mesh
ingress, three at once with two threads each, commit 09da634 for the filter
pipeline with four threads and the drain engine with one, beside each other,
and commit 4eb3ba2 for the atomic unit with two threads and the trackers with
four. The control block also ran on commit 09da634, but its detailed routing
was stopped to leave the filter pipeline's router the memory it needs, and the
flow was then resumed from its own global-routing database with two threads,
so its run time is the sum of the wall times of its steps.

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
     - port clock, BC / WC
     - run time
     - peak memory
   * - ``bz_sync``
     - pass
     - 2,218
     - 621
     - 43%
     - 2,802 of 2,802
     - 0
     - 387.1 ps
     - 0.0 ps
     - 42.5 ps
     - 0
     - 82.5 / 154.6 ps
     - 511 s
     - 1.8 GB
   * - ``bz_ctrl_events``
     - pass
     - 51
     - 6
     - 63%
     - 111 of 111
     - 0
     - 610.7 ps
     - 0.0 ps
     - 187.6 ps
     - 0
     - ideal edge
     - 108 s
     - 1.0 GB
   * - ``bz_mesh_ingress``
     - pass
     - 3,400
     - 2,997
     - 44%
     - 7,032 of 7,032
     - 0
     - 598.4 ps
     - 0.0 ps
     - 23.5 ps
     - 1,538
     - 93.4 / 154.1 ps
     - 1,153 s
     - 4.6 GB
   * - ``bz_drain``
     - pass
     - 1,392
     - 239
     - 46%
     - 1,929 of 1,929
     - 0
     - 832.2 ps
     - 0.0 ps
     - 48.9 ps
     - 0
     - 61.1 / 124.5 ps
     - 2,525 s
     - 1.8 GB
   * - ``bz_ctrl``
     - pass
     - 8,111
     - 1,089
     - 42%
     - 8,859 of 8,859
     - 0
     - 451.3 ps
     - 0.0 ps
     - 51.1 ps
     - 0
     - 73.8 / 139.1 ps
     - 2,128 s
     - 3.0 GB
   * - ``bz_atomic``
     - pass
     - 5,703
     - 1,690
     - 43%
     - 7,317 of 7,317
     - 0
     - 607.7 ps
     - 0.0 ps
     - 24.5 ps
     - 58
     - 96.1 / 150.1 ps
     - 1,570 s
     - 3.0 GB
   * - ``bz_tracker``
     - pass
     - 19,010
     - 7,950
     - 31%
     - 22,335 of 22,335
     - 0
     - 216.9 ps
     - 0.0 ps
     - 18.4 ps
     - 177
     - 157.6 / 239.4 ps
     - 2,826 s
     - 12.4 GB
   * - ``bz_sf_pipe``
     - FAIL
     - 38,764
     - 14,959
     - 31%
     - 40,264 of 40,264
     - 0
     - -17.8 ps
     - -92.8 ps
     - 34.5 ps
     - 541
     - 275.9 / 431.4 ps
     - 6,646 s
     - 16.4 GB

The filter pipeline fails setup at the slow corner on both attempts with this
configuration after the victim choice change. The first attempt ran on a copy
of commit 34eb973 and missed by 5.2 ps (total -19.7 ps), with 38,649 cells,
every net routed, no router violation, a hold slack of 31.1 ps after 396 hold
buffers, 4,029 s and 16.2 GB. Its worst path ran from the F3 row bypass select
(``f3_row_bypass_reg``), which drove every bit of the row ahead of the
victim choice, through the entry update into the victim address register
(``victim_slice_addr``). The RTL of this tree gives each entry and the
pseudo-LRU field its own copy of that select, and the second attempt (the row
above, commit 09da634) misses by 17.8 ps. Its worst path starts at one of the
copies and takes 1,855 ps: about 260 ps through the copy and the row
multiplexer, 800 ps through the victim choice, 380 ps in the buffer tree of the
chosen way, which selects both the new row and the victim tag, and 320 ps
through the tag multiplexer. The launch clock arrives 153 ps later than the
capture clock. The path is a single cycle from the bypassed row to the victim
address by design, and no further change was made after two attempts.

Every unit changed after release 1.0 has a row on the RTL of this tree, and
every one of them passes except the filter pipeline. The trackers ran as the
only large flow on the machine, beside the atomic unit and the test suite.

Earlier attempts
~~~~~~~~~~~~~~~~

The first attempts of the request buffer, the filter pipeline and the data
buffer with this configuration ran on the RTL of commit 446a545 and missed
setup at the slow corner. The RTL of each of these units was then changed
(Architecture, Request buffer, Filter pipeline and Data paths), which voids
its row. The rows are kept here with their cause and the change that answered
it.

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
     - port clock, BC / WC
     - run time
     - peak memory
   * - ``bz_req_buffer``
     - fail
     - 37,310
     - 6,247
     - 32%
     - 38,616 of 38,616
     - 0
     - -31.9 ps
     - -5992.8 ps
     - 46.7 ps
     - 0
     - 173.7 / 288.5 ps
     - 5,002 s
     - 14.5 GB
   * - ``bz_sf_pipe``
     - fail
     - 38,156
     - 14,908
     - 31%
     - 39,807 of 39,807
     - 0
     - -10.6 ps
     - -20.2 ps
     - 27.7 ps
     - 554
     - 292.6 / 451.3 ps
     - 3,854 s
     - 17.6 GB
   * - ``bz_data_buf``
     - fail
     - 12,807
     - 4,525
     - 33%
     - 16,765 of 16,765
     - 0
     - -34.6 ps
     - -1846.4 ps
     - 36.6 ps
     - 23
     - 129.5 / 222.0 ps
     - 5,634 s
     - 7.6 GB

- The request buffer missed setup by 31.9 ps (total -5,992.8 ps). The five
  worst paths that the check listed started at the I/O request input
  ``io_valid`` and ran through the line compare of the wait chains into the
  slot registers of the dispatch queue (``u_dispatch``), about 1.4 ns of logic
  after the 30% input delay. The earlier configuration timed the input from the
  ideal edge and the capturing register from its clock arrival, which credited
  the insertion delay of about 275 ps to these paths. Global routing estimated
  -78.2 ps, and the repairs after clock-tree synthesis and global routing left
  the paths short. The accepted request's index, line and payload are now
  selected by the one-hot ready registers instead of the transfer strobes, so
  the source valids (``io_valid``, ``in_valid``, ``drain_valid``) enter only
  after the line compare, as a late qualifier. The dispatch queue writes an
  accepted request into its slot whether or not it is pushed, and its count
  and write pointer take the compare result through one final select between
  pointers advanced by one, two and three, which are worked out ahead. No port
  timing changed.
- The filter pipeline missed setup by 10.6 ps (total -20.2 ps) on three
  endpoints, two paths from the F3 set register (``f3_set``) into the victim
  address register (``victim_slice_addr``) and one from the drain mask input
  into the drain walk's hit address register (``walk_hit_slice_addr``,
  -6.1 ps). Global routing had estimated +0.9 ps. The same-set compares of F3
  with F2 and F4 are now made a cycle ahead from the next set of each stage and
  registered, the hold table takes the outcome of a hit without the transaction
  table, and the drain walk compares with a registered copy of the drain mask,
  which cannot change while a drain is active. No port timing changed.
- The data buffer's global routing left no overflow with its register files
  placed in rows clear of the core edges by ``syn/data_buf_macros.tcl``, where
  three earlier attempts with the macro placer's rows had overflowed. Its
  detailed router was killed by the kernel once when the machine ran out of
  memory beside the trackers, and stopped once to keep the memory for the
  filter pipeline, and the row is that of the run resumed from its
  global-routing database. It was routed clean but missed setup by 34.6 ps
  (total -1,846.4 ps), on paths from the inbound data flit input
  (``dat_flit``) into the write port of the line register file (``u_ram``),
  which needed more than the 70% of the cycle that the input delay leaves. An
  inbound data flit now waits one cycle in an input register before the line
  lookup and the register-file write. ``dat_ready`` is a register loaded from
  the write arbiter's next grant, so a stream still moves one flit per cycle.
  Inbound data now spends two cycles more in registers, one in the mesh
  ingress and one here, and no latency target covers it.

The data buffer's second attempt ran from a copy of commit eafdd8a, with the
input register. Every net was routed (17,277 of 17,277) with no router
violation, and ``syn/pnr_check.tcl`` on the final database gave a worst setup
slack of +53.8 ps and a worst hold slack of +23.3 ps. The check was run
against ``6_1_fill.sdc``, because the flow stopped before it wrote
``6_final.sdc``. The final report of the flow stopped with PSM-0069 (``Check
connectivity failed on VSS``). Standard cells at x 87.45 um and y 68 to 82 um,
in the 8 um channel between two register files of the output RAM's row, had no
ground connection. The 2 um halos of the macros left 4 um of the channel for
cells, and the M5 power straps, at a pitch of 5.4 um, fell outside it. The
attempt therefore fails on the power-grid check alone, and the input register
removed the setup miss of the first attempt. The channels are now 10.8 um wide
(commit d0deb3d, Constraints).

With the earlier configuration (port delays from the ideal edge, a 5 ps hold
margin, every unit but the data buffer at 40%), 10 of the 15 units had passed
on an earlier RTL, the memory port and the three largest units had not
finished detailed routing, and the data buffer had failed global routing with
an overflow of 14 tracks at best.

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

``make synth`` on the RTL of commit 3ca78a8 meets the 1,876 ps clock for
setup at both corners, timed on the synthesized netlist before placement and
with ideal clocks. The worst setup slack is +124.8 ps at the slow corner and
+744.9 ps at the fast corner, with no negative total at either. The worst
path at the slow corner runs from the input ``s_axi_arlen`` into the I/O
port's ``s_axi_arready`` register, timed from an input delay of 30% of the
clock. The worst path that starts at a register (+229.5 ps) runs from the data
buffer's input flit register (``dat_flit_reg``) into the write mask of its
line register file. The hold slack is +47.8 ps at the slow corner and -2.0 ps
(total -929.1 ps) at the fast corner before clock-tree synthesis, which the
full size has not been run through. The ten worst fast-corner hold paths that
the report lists end at inputs of 128 x 64 register files, which hold for
50 ps, fed straight from flip-flops. The run counts 29,450 flip-flops outside
the macros (limit 30,000) and 125 macros, and it reports 276,699 cells with
the macros included. Commit 0847e6c, before the record of surrendered
write-back buffers, gave +177.5 ps on the same path at the slow corner with
28,965 flip-flops and 119 macros, although the RTL of the I/O port is the same
on both commits. Its worst path that starts at a register (+190.6 ps) ran from
the filter pipeline's slice address register into the trackers'
``u_f3_entry`` registers. Commit c134883 gave
+146.5 ps at the slow corner, -928.8 ps of total hold slack at the fast
corner over 556 register-file inputs and 28,782 flip-flops. Commit 4c1c2ea, before the driving
cells and output loads of the constraints and before changes to the filter
pipeline, trackers, data buffer, request buffer, recall entries and atomic
unit, gave +117.8 ps at the slow corner with 28,717 flip-flops. On commit
09da634 the same target gave +167.0 ps with 263,766 cells, and on commit
c606dbd, before the synchronization words, +179.3 ps, 29,853 flip-flops and
104 macros.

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

``make synth-layout`` on the RTL of commit 3ca78a8 gave a netlist of 180,683
cells with the macros included, 22,921 flip-flops outside macros and 63
macros, with a worst setup slack of +138.5 ps at the slow corner and
+753.0 ps at the fast corner, and a hold slack of +47.8 ps at the slow corner
and -1.9 ps (total -928.0 ps) at the fast corner before clock-tree synthesis.
Its worst setup path at both corners runs from ``s_axi_arlen`` into the I/O
port's ``s_axi_arready`` register.
``make gate`` on that netlist printed ``gate: PASS, 19 control outputs (17
unknown before reset) known in every cycle from reset to edge 601, reset 1
cycles, first credit at edge 257``. The same target passed on the netlists of
commits c134883, 4c1c2ea, 09da634 and 0847e6c. The check was also
seen to fail on an X forced onto ``s_apb_pready`` for one cycle, in a run of
the same testbench on the RTL that is not part of the target, and on a failed
immediate assertion planted in a scratch copy of ``bz_gate_tb.v``.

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

``make gate-top`` on the netlist of ``make synth-layout`` on the RTL of
commit 3ca78a8 printed ``PASS gate-top rs_flows`` (4 scoreboard checks, no
error), and with ``GATE_TOP_TEST=sync_stale_word`` the same build printed
``PASS gate-top sync_stale_word``, a test with deferred reads and their
resumes (18 scoreboard checks, 5 sync reads deferred and 5 sync values sent).
The Verilator run of the build used two threads and reported 7,294 MB
allocated, and the tests then ran in 0.5 s and 1.2 s of wall time. The same
two tests passed on the netlists of commits c134883, 09da634 and 0847e6c,
``sync_stale_word`` on that of commit 4c1c2ea, and
``rs_flows`` on those of commits c606dbd, 305f140, 55d0ff8 and aaa0f94.
