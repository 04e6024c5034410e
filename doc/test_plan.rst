Bludenz-HN test plan
====================

The slice is tested at the top level by a module-based SystemVerilog
testbench and, for its hardest units, by unit testbenches, a formal run and two
protocol models. Every test is self-checking, runs on a fixed seed from
``make test``, starts from random initial state (``--x-assign unique``,
``--x-initial unique``, ``+verilator+rand+reset+2``) and runs with every bound
checker assertion enabled. A test that cannot run, crashes or times out fails.

Every test in the tables below is in the suite and runs under its make
target. A test that fails stays in the suite, and its row of the test list
is listed in ``dv/tests/known_issues.txt`` (top level) or
``dv/unit/known_issues.txt`` (unit tests, with the make target) with its seed
and reason. The proofs
run outside ``make test``, under ``make formal``, which ``make ci`` runs beside
it. The protocol models run under ``make model``, outside ``make ci``.

Testbench
---------

The top-level testbench holds 64 MESI agent models, a mesh model, an
out-of-order AXI4 memory, an AXI4 I/O master and an APB driver around
``bz_home``. The agents issue every request type, evict, drop shared lines
silently, keep write-back buffers and answer snoops after a random delay. The
mesh model applies link credits and reorders flits within and across channels.
The memory returns reads out of order with configurable latency and
back-pressure.

A transaction-level reference model, written from the interface specification,
predicts the filter state after every lookup and every snoop owed, including
the snoops of a coarse broadcast. The scoreboard checks that every read returns
the last value written in the home's order of its line, that every accepted
request completes exactly once and that no write is lost. For an atomic the
model predicts the SnpRecall to every holder, the old value and the line written
to memory, and the scoreboard treats the atomic as a read of the old value and
a write of the new one in the home's order. Expected values come from the
reference model and the memory model, never from the design.

The I/O master issues AXI4 bursts of any length, size, type and strobes from
several IDs at once, holds W data back on request, and paces or holds BREADY
and RREADY. It predicts SLVERR from the burst alone and checks B order per
AWID, R order per ARID, unbroken R bursts and zero data on SLVERR. An I/O
request enters its line's order inside the slice, so the reference model
places it there at the first output that only it can own (a SnpCopy, a snoop
the waiting mesh request does not owe, or a memory write of its bytes). An
output that a waiting mesh request could also own is held under its HID until
a later output decides, and is then applied to the chosen transaction. A
tracker can finish an I/O read and take the next transaction of the same line
under the same HID, so an output that no held I/O candidate owes is read in
two ways: the mesh candidate owns every held output, or the I/O candidate owns
those before it and a later transaction the rest. The mesh request's own
response decides for the first reading, and a second memory read or snoop to
the same agent on the HID, a new HID on the line, a memory write of the I/O
bytes or the I/O read's data decides for the second. A write that found no
holder shows nothing before its memory write, which the memory port can issue
after the next transaction of the line has started, so the model may place
such a write ahead of a running transaction that saw the line Invalid and has
not read memory. Two writes that snoop the same holders are told apart by the
bytes of the memory write, and the one whose bytes it carries takes the place
of the other.

The model checks the snoops of each I/O transaction, the filter after it, the
merge of a partial write with the owner's dirty line, the strobes of every
memory write and that no read of the line reaches memory before the write. An
I/O write makes the line's new value at its memory write. An I/O read must
return, under its byte lanes, the line's value at its own place in the line
order, which is the value when its memory read was issued or the SnpData line
of its SnpCopy. I/O reads of one line whose outputs cannot be told apart may
return the value of any place that one of them took. Apart from that place, a
read whose AR was accepted after the B response of a write to its line must
return a value that the line held from that write's memory write on, which
does not depend on how the model placed either of them.

A memory write can leave the memory port after its tracker has started the
next transaction, so a memory write of another line leaves the held outputs
of its HID undecided. The specification does not order an atomic's memory
read against its SendData, and the RTL can issue the read well before
SendData. When an atomic's SendData leaves on a HID that holds a finished
memory read of its line, and an I/O read of the line that ran just before on
the same HID could own that read, the model holds the SendData and AtomicData
with it. A second memory read under the HID gives the first one to the I/O
read, and the atomic's memory write or result gives it to the atomic.

The reference model also follows the drain as software programs it over APB.
It refuses the copy requests of masked agents accepted after START, allows
either outcome for those accepted earlier, and takes a SnpRecall from a tracker
as a drain request of its line, which may only snoop masked holders and leaves
the entry without them. The position of a drain request in its line's chain is
not visible at the ports, so the model places it ahead of the first line
transaction whose outputs it has not yet seen. When DRAIN_STATUS reads DONE, the
model checks that its filter names no masked agent, and the test checks that
no masked agent holds a line. The drain tests then read every filter row
through a back door into the storage of the filter RAM wrappers, which is read
and never written, and compare each valid entry with the model. The protocol
tests read single entries the same way, to check an entry after a transaction
and the way that a miss has taken.

The agents also issue the four Sync operations. A SyncWrite answers SendData
with one AtomicData flit. A sync read keeps its line and its txn until both its
Comp and its value have arrived, in either order, and the agent sends no
CompAck for either. The agent checks that every operation gets one Comp, that a
sync read whose Comp has err = 0 gets exactly one value and every other
operation none, and the fields of every value. In the random mode a test can
mix Sync operations on a list of words into the traffic (``sync_pct``, zero by
default), and the agents' stores and atomics then leave those words alone. The
mesh model can hold the responses to one agent for a set number of cycles
(``rsp_hold``), so that a resume reaches the agent ahead of the Comp of its
deferral. It can also bound the credits that it gives the home on each
outbound channel (``out_credit_limit``), counting those the home holds and
those riding on flits not yet delivered, so that responses wait in the home
for a credit.

The reference model runs a Sync operation, and a drain's sync cancel, through
the recall, memory read and dirty-line checks of an atomic. It keeps its own
deferred-read table and applies each word operation in home order to the word
as the operation finds it in the memory read or the dirty line. From that it
predicts the Comp with err and deferred, the value of a full word, every resume
with its value and txn, the memory write, and the cause and address of every
list error, which SYNC_ERR_LOG, its address registers and INT_STATUS.SYNC_ERR
must show. The resumes of one walk must leave the home in list order. A sync
read of a masked agent accepted before a drain's START may be refused or
served, and the model decides between the two at the first output that tells
them apart. A cancel enters its line's order inside the slice, so the model
places it at its first output that no waiting request owns.

The scoreboard compares every value that reaches an agent with the model's
prediction for that agent and txn, in home order. Tests that set
``sb_sync_account`` give every SyncWrite a value of its own, so that a value
names its write. There a value must come from a SyncWrite of the same word
whose Comp was not an error, a take consumes that write at most once, and at
the end every accepted write must have been taken exactly once, fill its word
or have been cleared. The line that each word operation sees is checked
against the scoreboard's value of the line. The invariant checker counts at the ports one
Comp per Sync operation and one value per sync read whose Comp has err = 0,
accepts the deferred bit only on the Comp of a sync read, and at the end of a
test asks the model about every deferred read that was neither resumed nor
cancelled. A test that turns the model off and leaves such a read fails.

Checkers bound to the RTL assert the invariants: one writer or many readers per
line, a filter entry, live request or recall entry covering every line held,
and exactly-once completion. They also assert the handshake rules of every
port, the link credit limits and that no port accepts a transfer before
initialization has ended. The checker bound to ``bz_home`` counts the
memory-port reads owed on every data-buffer line, from the hand-over of a write
to its two reads, and asserts that no line with a read owed is released,
cleared by a new I/O write, reserved as a set-aside line or written.

Limits
~~~~~~

The model places I/O requests only from the outputs of the slice, never from
the cycle in which the I/O port accepted them, so its I/O order checks are
inferred, and a slice that served an atomic ahead of an I/O read accepted much
earlier would not be caught. Where the outputs of a tracker could belong to
more than one waiting request of its line, the model takes the first candidate
and corrects the choice only when a later output contradicts it. The split of
held outputs between I/O transactions and other requests under one HID depends
on each kind of output settling the held HID in the right order. A check
reports a HID taken by one transaction while another still holds it, so a
wrong split shows where it happens. Two such faults of the model were found
on seeds 3033 and 3040 of ``rnd_io_atomic_mix`` and fixed, and both seeds stay
in ``dv/tests/top.list``. The scoreboard bounds an agent's ReadOnce by the
line values since its request, so a ReadOnce sent after an I/O write's B whose
memory write comes later is not held to that write by the scoreboard.
``io_read_after_b`` checks that case at the ports.

An atomic's memory read must follow every SnpResp and must not follow an
announcement of dirty data, but the model lets a read issued in the same cycle
as the last SnpResp pass. ``atomic_late_snoop_answers`` checks that case at the
ports, with clean holders and a non-holder answering last. A shared grant may
count a pool entry as free while its request owes only a final Comp and no
CompAck (interface specification, Request credits), and so may a copy request
of a masked agent accepted before a drain's START that has shown no output,
because it may still end with the refusal's bare Comp. A missing Comp is caught
only by the check at the end of the test that every request completed. The
model closes a victim recall only when its recall entry or its line is used
again, so ``check_filter_rows`` after a recall that nothing has reused counts
the victim line as still held, and ``reg_counters`` leaves that comparison out
after its drain. A data-buffer line released with memory-port reads still owed
is reported by the bound assertion ``a_release_after_reads`` of
``bz_home_chk`` and not by the model. On RTL that had this fault,
``io_reset_mid_traffic`` failed on that assertion alone on seeds 302, 1129 and
1209.

The agent model stores a line made of one 64-bit word repeated, so both beats
of a dirty line are equal, and a fault that writes one beat of a line into the
other half is not seen by a test that uses the agent's own stores. The
data-path tests (``data_writeback_read_shared`` and the rest of that group)
follow each owner's store with a store of a line whose bytes all differ. Other
tests do not.

A test prints PASS when an assertion failed but the run went on (as with
``+verilator+error+limit``), so an assertion failure counts only because it
stops the run by default. The reset output check of the testbench top
(``check_reset_outputs``) looks only at cycles in which reset was also low at
the previous edge, so it misses the last cycle of each reset and every
one-cycle reset, which the reset tests check at every edge. Scoreboard state is
shared by processes of one clock edge in two places, the history index taken
at an agent's read request against another agent's store and the history mark
of an I/O read at its AR against an I/O write that the model commits in the
same edge. The order in which Verilator runs them changes only how strict a
check is, not the stimulus. Stops of ``atomic_rand`` and
``dr07_drain_masked_traffic`` on ``a_held_once`` and of
``io_reset_mid_traffic`` in the model were seen only in coverage builds, before
every process drew from its own random stream, and their cause was not traced.
In the coverage build of the ``.ci/run`` of commit 978a1d5 (``make coverage``),
with every bound checker on, all three pass on their seeds of
``dv/tests/top.list``.
A line of ``dv/tests/known_issues.txt`` names one row of a test list by its
test and seed, followed by the reason. ``scripts/top_tests.sh`` reports a
listed row as XFAIL whatever makes it fail, so a new assertion failure on that
row shows only as the first ``%Error`` line in its status. The same test on
another seed is not covered by the line and fails as usual. Each row keeps
its own log, status and coverage file, named by test and seed
(``build/top/sync_sweep_mem_err.972.log``), so a test can be listed on
several seeds. A line of the known-issue file that is neither a comment nor a
test, seed and reason fails ``make test-top`` and ``make coverage``, as does a
row given twice in a list.

In the filter unit testbench, the model takes the force bit, the background
set and the background write flag of the scrub and walk slots from the design.
It checks the hold, the ready and F1 against them, but it is not an
independent model of the background slots. The interface specification gives
no lookup latency, so ``ecc_inj_disarm_race`` finds the injection cycle from
the ARM = 1 write rule, and the cycle in which a second injection clears ARM is
bounded from below but not checked.

The six target and stream tests (``tgt_throughput``,
``tgt_throughput_scrub``, ``tgt_fairness``, ``tgt_fairness_recall``,
``drain_stream``, ``scrub_stream``) use fixed mesh and memory latencies and
gave the same run on each of 40 seeds, so their seeds add no stimulus.
``drain_stream`` requires the unmasked agents to keep 60/64 of the 0.45 target
during the drain. The threshold is the test's own, because the interface
specification gives no throughput for a drain under load.
``drain_stream`` sizes its walk bound from the drain-request event count, so a
count that is too high loosens the walk check instead of failing it.
``drain_request_count`` checks the count itself, which must stay at zero
without a drain and grow in one drain by exactly one request per filter entry
that the model names for the masked cluster. That holds only while no lookup
removes a masked entry during the walk, as in that test. ``drain_race`` removes
them during the walk and bounds the count from both sides instead.
A drain request without effect shows at the ports only in that count, so the
test cannot tell one caused by a stale walk read from one whose line was
removed after the walk read and before its own lookup. It separates the two
for its log only, from the walk hits and lookups at the boundary of the filter
pipeline. Its latencies are fixed, and seeds 1, 7001 and 7002 gave the same
run as its list seed at the layout size, as did 7001 at full size. On the
binaries of ``make test-top-build`` and ``make test-top-layout-build``, its
list seed counts 369 drain requests without effect out of 1,426 at both sizes,
and 147 of them at full size and 149 at the layout size are walk hits that
came 4 to 6 cycles after the lookup that removed the entry. With its removals
timed from START instead of from the drain SnpRecalls, the test reached such a
walk hit once at full size and three times at the layout size. The
specification orders a walk read after the accesses of its set that started at
least three cycles before it, and an access starts with its bank read, which
is not seen at the ports. At the boundary of the filter pipeline, 5 of the
walk hits at full size and 13 at the layout size came 6 cycles after the
removing lookup was accepted. A lookup accepted while its bank is written is
held and read later, so these hits can follow such a hold, but the log does
not show the bank read and the rule is not checked by any test.

Cover points exist only for the rows whose cases the ports and the reference
model can show, and Verilator's line and branch points sit in procedural code
only, so neither the cases that need state inside the slice nor the continuous
assignments are measured (Coverage). ``tgt_throughput``,
``tgt_throughput_scrub``, ``drain_stream`` and ``scrub_stream`` are left out of
``dv/tests/top_layout.list``, because 16 trackers reach about 0.117 lines per
cycle against 0.45, a target of the full size, and ``tgt_throughput_jitter``
because it only reports a full-size figure. ``dr16_wait_cause_change`` is left
out because at 16 trackers every way of a full set is held by a tracker, so no
lookup is left to wait for a way (Layout size).

The model prefers a sync cancel when a SnpRecall or memory read of a line
with a cancel to come could also belong to a waiting Sync operation or atomic,
and it hands the outputs back when that operation's SendData appears under the
cancel's HID. A waiting SyncRead, SyncTake or SyncClear sends no SendData, so a
run in which one of them went first is reported as an error. A memory read
that a waiting request of another kind, such as a ReadShared, could also own
goes to that request. It moves to the cancel when the cancel's value or its
memory write of the unlinked word appears before any other output of that
request, or when a second memory read of the line, under the request's HID or
another tracker's, follows the return of the first, because such a request
reads memory once and the line runs one transaction at a time. The second read
is the only sign of a cancel without effect on a line with no holder, whose
memory read is its only output. For the same reason a request that wrongly
read memory twice on a line with a cancel to come would pass as that cancel
followed by the request. A cancel that runs after its read was resumed has no
effect, and the model takes its SnpRecall for a drain request's unless it snoops an agent
outside the mask or the cancel reads memory. The drain may have found the
resumed read's table entry already cleared and entered no cancel for it, so
the memory read or returned dirty line of such a cancel moves to the next
cancel of the line when that cancel's value or memory write appears before
another read or SnpRecall of the line. A memory read that a cancel and a waiting I/O read could
both own is given to the I/O read, which is wrong when the cancel went first,
so the ``sync_sweep`` tests keep the I/O master off the lines with sync words
during a drain. A sync value carries HID 0x7F, so it decides the held HID
that has its Sync operation as a candidate. A memory write of the line under a
held HID decides for a waiting atomic or Sync operation, because an I/O read
that reads memory never writes the line. The interface specification does not order a refusal
against a failed memory read of the same sync read, and the model refuses
first. SYNC_ERR_LOG, its address registers and INT_STATUS.SYNC_ERR are held to
an error only from 200 cycles after the model found it, because the slice logs
it after the inputs that the model acts on. A word operation that writes a
word with its old value may or may not write the line to memory, and the model
accepts both.

Seed sweep
~~~~~~~~~~

The tests that draw their stimulus from the seed were also run on seeds that
the lists do not use. The sweep runs outside CI and ``make test``, on the
binaries of ``make test-top-build`` and ``make test-top-layout-build``, with the
plusargs and the 900 s limit of ``scripts/top_tests.sh`` (``+SEED`` and
``+verilator+seed`` both set to the seed, and ``+verilator+rand+reset+2``). A
run passed only with exit status 0, its PASS line and no ``%Error`` in its log.
The runs below were made on commit 02053f3, two at a time.

.. list-table::
   :header-rows: 1
   :widths: 50 10 20 10 10

   * - tests
     - size
     - seeds
     - runs
     - failed
   * - ``rand_small``, ``rand_large``, ``dr05_rand_few_sets``, ``rand_long``,
       ``atomic_rand``, ``atomic_rand_few_sets``, ``atomic_reset``,
       ``rnd_io_mix``, ``rnd_io_atomic_mix``, ``io_stalls``,
       ``dr07_drain_masked_traffic``, ``dr08_reset_mid_traffic``,
       ``io_reset_mid_traffic``, ``reset_pulse_mid_traffic``,
       ``fairness_random``
     - full
     - 7001 to 7026 or 7027
     - 399
     - 0
   * - ``reset_at_dat_in``, ``reset_at_snoop_out``, ``reset_at_mem_read``,
       ``reset_at_io_w``, ``reset_at_io_b_stall``, ``reset_at_io_r_stall``
     - full
     - 7001, and 7002 to 7026 in steps of 3
     - 60
     - 0
   * - ``tgt_throughput_jitter``, ``drain_several``,
       ``dr17_idle_credit_return``, ``rst_apb``, ``apb_b2b_load``,
       ``err_ecc``, ``io_wrap_sizes``, ``dr15_io_write_data_late``
     - full
     - 7001 to 7008
     - 64
     - 0
   * - ``dr05_rand_few_sets``
     - layout
     - 7001 to 7040
     - 40
     - 0
   * - ``rand_small``, ``rand_large``, ``atomic_rand``,
       ``atomic_rand_few_sets``, ``atomic_reset``, ``rnd_io_mix``,
       ``rnd_io_atomic_mix``, ``dr08_reset_mid_traffic``,
       ``io_reset_mid_traffic``, ``reset_pulse_mid_traffic``,
       ``fairness_random``
     - layout
     - 7001 to 7016 or 7017
     - 179
     - 0

After commit 37ea1d2 changed the control block and its event decoder, the
full-size binary was built again and made 211 more runs, all passing. The
tests of the first row other than ``rand_long`` ran on seeds 7101 to 7113, the
six ``reset_at`` tests, ``rst_apb``, ``apb_b2b_load`` and ``err_ecc`` on 7101
to 7103, ``rand_long`` on 7101 and ``reg_counters`` on its list seed. The
layout-size binary was not built again for that commit.

No run failed, timed out or stopped on an assertion, so the sweep added no row
to the lists or to ``dv/tests/known_issues.txt``. The directed tests and the
target tests with fixed latencies were not swept, and the other tests of
``dv/tests/top_layout.list`` run only on their list seeds.

Unit, formal and model runs
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 16 54 20 10

   * - run
     - scope
     - cover points
     - status
   * - ``make test-sf``
     - filter pipeline against a behavioural filter model: back-to-back
       accesses to one set at spacings 1 to 4, hit, miss, allocation with
       busy ways, victim hand-off, can-allocate check, single and double
       ECC errors and replay, bank conflicts, init walk, drain lookups of
       pointer, coarse and unique entries and of entries naming no masked
       agent, drain walk compared with the model's masked entries with the
       hit register full at random, scrub and walk slots with a lookup
       offered in every cycle against the background-read bound; the model
       chooses a victim among the ways that no tracker holds in the F3 cycle, and
       the hit of an Evict or a WriteBack holds no way.
       ``victim_after_rewrite``: an Evict that empties or narrows a way, a
       WriteBack and a remove that narrow it, an Upgrade that makes it Unique,
       a drain that leaves one pointer and a remove that empties a held way,
       each with its release in F3 or one or two cycles later, then a miss 1
       to 4 cycles behind in a set of two-pointer ways, whose way is expected
       from the Replacement rules. ``sync_decide``: Atomic, Sync and
       SyncCancel lookups on Unique, SharedPtr with two and one pointers,
       SharedCoarse and missing lines, each RecallRd with a snoop to every
       holder, the entry Invalid and the tree touched on a hit, and Sync and
       SyncCancel equal to the Atomic. ``miscorrect_tag_duplicate_lookup``,
       ``_scrub`` and ``_walk``: a check-bit error whose correction gives
       line X's entry the tag of line Y, held in another way of the set,
       found by a lookup of another line, a scrub read or a drain walk read,
       each with either line allocated first, after which the RAM must hold
       one entry of Y in its own way and X's way Invalid, the walk must
       report Y once, and a later ReadShared of Y must hit that way and snoop
       its owner once. ``scrub_off_in_forced_slot``: the
       scrub enabled at INTERVAL 0 and disabled 20 to 40 cycles later in
       120 rounds on one set with a lookup offered in nearly every cycle,
       every other disable put off until the first forced slot whose bank
       is not written, with every checker bound
     - every spacing x hit or miss, every victim class, every syndrome class,
       every drain outcome, rewritten way freed or held at the choice, a
       scrub disabled in its forced slot
     - in the suite, 51 tests in the main run, and the 11 walk and random
       tests at layout size in ``make test-sf-layout``
   * - ``make test-sf`` (``walk_and_scrub_wait_forty``)
     - scrub at INTERVAL 0 and a drain walk whose mask names no agent that
       an entry holds, both due, with a lookup offered in every cycle. After
       each scrub read, four allocating lookups of the bank that the walk
       reads next and, 21 cycles later, four of the bank that the scrub
       reads next are taken, so that their F4 writes meet each forced slot,
       and in 24 further rounds four of the bank that the walk reads next
       are taken 9 cycles after the scrub read. The wait of every scrub and
       walk read but the first walk read is
       measured at the ports, from the moves of ``scrub_set`` and
       ``walk_set``, each read being due from the cycle after the one in
       which the read before it started, and checked against the 40 cycles
       of the Snoop filter section
     - both reads waiting for each other (the longest wait of each at least
       20 cycles, or the test fails as missing its case), no walk hit, a
       lookup offered in every cycle
     - in the suite, longest wait 20 cycles for each read on seeds 1 to 3
   * - ``make test-rb``
     - request buffer and recall engine: line compare against live entries
       and recall entries, wait chains, dispatch queue, reserved and shared
       credits, grant round robin, CreditReturn, 4-per-agent limit,
       round-robin acceptance of mesh, I/O and drain requests with registered
       readies, cycles of a hand-over and of a release by a recall,
       back-to-back dispatch. ``source_waits``: an I/O request offered in a
       cycle whose turn goes to the mesh with no mesh request, then a drain
       request and a mesh request, and then every arrival pattern of the
       three sources over four cycles (4,096 cases) from an idle buffer, with
       the three-cycle bound and the testbench's turn model checked in every
       cycle
     - chain length 1 to 8, blocked head released by recall, pool empty,
       agent at 4 credits, queue empty, filled and draining, a request behind
       a stalled head, every combination of the three sources
     - in the suite, every test on seed 7
   * - ``make test-rb``, ``random`` on seeds 5, 11, 12, 19, 60 and 79
     - the random test of the row above (agent, I/O and drain requests,
       recalls, tracker latency and count, dispatch and credit back-pressure
       at random) on six more seeds, with every checker of the request
       buffer on, among them the three-cycle bound of Request credits for
       each source (``a_mesh_fair``, ``a_io_fair``, ``a_drain_fair``), counted
       from the cycle after ``init_done`` rises, when the readies do
     - as ``random`` on seed 7. On seeds 5 and 19 all three sources wait in
       the first cycle of ``init_done`` and are taken in the next three
       cycles, the drain request last
     - in the suite, every seed passes, and seeds 1 to 200 pass when run
       directly
   * - ``make test-rb``, ``credit_rotation``
     - twelve agents read eight lines each with a tracker latency of 2,000 to
       3,000 cycles, so the pool fills with the first grants, reserved
       credits return in Credit flits while it stays full, and grants resume
       as pool entries free. Every grant is checked against the testbench's
       rotation model: no agent is granted again before an agent that stayed
       eligible since its last grant
     - pool full, reserved credit returned while the pool is full, more
       grants than pool entries
     - in the suite, seed 7
   * - ``make test-rb``, ``recall_snoop_count``
     - recall entries whose snoop jobs go through the snoop generator, with
       victim entries that only a miscorrected entry holds (two equal
       pointers, the spare top bit of the sharer field set). Every snoop the
       generator sends is counted against the holders of its victim, no
       entry is snooped more often than it has holders, and none finishes
       before every holder was snooped and answered
     - a victim with equal pointers and one with the spare bit, each
       required by the test
     - in the suite, seed 7
   * - ``make test-mp``
     - memory port: same-line read-after-write and write-after-write,
       pending-write table full, out-of-order returns, R beats to the egress
       one cycle after the R channel, back-pressure, reads of other lines
       passing reads parked on same-line writes
     - table full, same-line wait, two reads parked at once, skid empty and
       full
     - in the suite
   * - ``make test-db``
     - data buffer: pool reservations and the line kept for the recall
       engine, release behind queued read-outs and in the cycle of a
       read-out, a recall home id taking a line while its previous line
       waits for its memory write, strobed I/O beats, a dirty
       copy merged under the byte mask, dirty data over memory data, operand
       flits, dropped flits, atomic and I/O reads with their one-cycle return,
       strobed atomic writes, write strobes from the byte mask, ownership of
       set-aside lines, every writer and reader at once, random traffic of
       tracker, recall and I/O lines on shared ports with a stalled egress
     - fill before and after a dirty copy, set-aside line reused after a
       clear, egress stalled with a release pending
     - in the suite
   * - ``make test-ctrl``
     - control block: register access, interrupts, error and ECC logs,
       counters, drain registers, injection and scrub control, at both sizes,
       an ECC_INJ write with the report of the earlier injection in its
       access phase and one and two cycles after it,
       and the drain engine with the test playing the request buffer, walk,
       trackers and recall entries (wait for requests live at START, at most
       four drain requests, DONE after the recall entries live at the end of
       the walk, interrupt, STOP)
     - every register, reset in mid-traffic
     - in the suite
   * - ``make test-io``
     - I/O port, with the test playing the request buffer, the trackers and
       the data buffer: full-line, narrow, unaligned and WRAP bursts, every
       SLVERR burst shape, memory read errors, per-ID write and read order
       under random traffic with fast and slow trackers, back-pressure on B
       and R, reset in mid-traffic, and the beat rate of back-to-back
       full-line bursts (``io_unit_burst_rate``)
     - write slots full, W and R held until every burst is ready
     - in the suite, 11 tests
   * - ``make test-sync``
     - deferred-read table and word operations of ``bz_sync``, with the test
       playing the atomic unit, which hands over each word operation with the
       old word from the test's memory, the egress of the value flits and the
       drain engine with its refusal mask and cancel reads: reads and
       takes of a full word and a refused write, lists with resume walks and
       takes at the head, in mid-list and at the tail, cancels of every list
       position and without effect, failing deferral, walk and cancel
       checks, SyncClear cases, refusals and failed memory reads, cancel
       reads during walks with and without value flits held back, reset in
       mid-walk, random operations on corrupted lists, and the grant of a
       cancel read to an idle engine (10 tests). The same tests run again
       with a walk bound of four entries (``-GWALK_MAX=4``), so that a walk
       also stops at the bound, and a second testbench runs ``bz_sync``
       beside ``bz_atomic`` with a data-buffer model (``atomic_full``,
       ``atomic_defer_resume``, ``atomic_read_fail``)
     - list error causes 1 to 5 counted and printed, walk stopped at its
       bound
     - in the suite, 23 tests in three runs
   * - ``make formal``
     - SymbiYosys proofs of request-buffer order, bounded dispatch and
       wake-up, recall-entry accounting and completion bound, atomic start
       bound, memory-port write accounting, W order and same-line read order,
       data-buffer line accounting, I/O write and read order and the R beats
       of an I/O burst, filter entry ownership and coverage and the snoop
       count of a lookup, the tracker's acknowledgement count, completion,
       line release, Sync Comp order and atomic result after SendData, the
       tracker's record of surrendered write-back buffers, and one value per
       entry of the deferred-read table, listed under Formal proofs (``make
       formal-rb``, ``make formal-trk`` and ``make formal-sync`` run the
       request-buffer, tracker and sync proofs alone)
     - not applicable
     - in the suite
   * - ``make model`` (bz_msg, bz_msg_4agent)
     - message model with three and with four agents, one line, write-backs
       and recalls, checking ownership, data, order and deadlock
     - every forwarding race, write-back buffer surrender, snoop meeting a
       surrendered buffer
     - in the suite
   * - ``make model`` (bz_pipe, bz_pipe_2set)
     - filter pipeline model cycle by cycle with its stages, bypasses, claims,
       wait causes and kept wake-ups, oldest-first service not modelled
     - spacings 1 to 4, every wait cause
     - in the suite
   * - ``make model`` (bz_sync, bz_sync_memerr)
     - synchronization words model with three agents, one line holding a
       sync word and another word, the deferred-read table, resume walks,
       SyncClear, a drain with its sync cancel and dirty lines recalled from
       agent 0, checking one Comp per operation and at most one value per
       read, values, soundness of the list, current copies, no lost dirty
       line, that every deferred read can end, and deadlock. In
       ``bz_sync_memerr`` a memory read of any sync operation without dirty
       data can fail, and agent 0 makes no ordinary request
       (Protocol models, Synchronization words model)
     - every overtaking of a Comp, walks of two, a take in mid-list, cancels
       at every list position, failed reads and the corrupted-list paths
       in ``bz_sync_memerr``
     - in the suite

A failed assertion of a bound checker, or any other %Error line, fails the
test it falls in. The unit and top-level runs stop at the first one with exit
status 1, and a top-level test with a %Error line fails even where it exits
with status 0, also in ``make gate-top``. ``make test-sf`` and ``make test-sf-layout`` raise Verilator's
error limit so that every test reports, and count each %Error line against the
test that was running, because the testbench reads the failure count of only
two of its three checkers. A top-level test that fails in the coverage build
fails ``make coverage`` unless it is a known issue, and ``make gate`` fails on
an ERROR or FATAL line, because Icarus goes on past a failed immediate
assertion. To test these runners, faults were planted deliberately in scratch
copies of the tree: ``a_env_fix_no_entry`` of ``bz_sf_update_prop_chk``
inverted, an assertion that fails after reset in one checker of each other
unit testbench, one in ``bz_trk_entry_prop_chk`` that fails at the first
tracker allocation, and a failing immediate assertion in the gate-level
testbench. ``make test-sf`` then failed 8 of its 42 tests on 59 %Error lines,
where the testbench itself printed 42 passed and exited with status 0.
``make test-sf-layout`` failed 1 of 11 tests, and ``make test-rb``,
``test-mp``, ``test-db``, ``test-ctrl`` and ``test-io`` failed every run.
``make test-top`` and ``make test-top-mutant`` failed ``rs_flows`` and
``ru_flows``, and ``make test-top-layout`` failed ``rs_flows``, each with exit
status 1 and the assertion named. ``scripts/coverage.sh``, given those results
in place of the coverage build, which was not built with the fault, failed
both tests. Mutant row M33, waived on the product, was killed by
``ecc_single`` in the copy with the inverted assertion, and ``make gate``
failed although the testbench printed its PASS line. ``make gate-top`` was not
run with a planted fault.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof under ``formal/`` and prints one
line per property with its result, its depth and the run time of its proof,
then the totals. A proof that ends in an error, runs past
``FORMAL_TIMEOUT`` (600 seconds by default) or stays undecided fails every
property it holds, and the target fails. The totals count every labelled
assertion of every wrapper, so a name that two proofs share counts twice. The
18 proofs hold 87 properties, and on commit dbd95ab ``make formal`` proved 87
of 87 in 173 seconds with the machine loaded, the longest proof
(``bz_recall_entries``) taking 40 seconds.

A proof wrapper (``formal/<unit>/*_fv.sv``) instantiates the unit, at a
reduced size where the proof needs one, leaves its inputs free within the assumptions below and keeps the ghost
state that the properties refer to. The labelled assertions of a wrapper are
its properties. The unlabelled ones strengthen the induction and are proved
with them. A size is reduced by a ``bz_defs.vh`` in the proof folder that
includes the shipped header and redefines the size macros. The register-file
wrappers ``bz_ram_1r1w`` and ``bz_ram_1r1w_be`` are replaced by the stand-ins
in ``formal/lib``, whose read data is a free input, so that no property depends
on RAM contents. The two proofs of data order (``bz_mp_w_order`` and
``bz_io_r_beats``) read the shipped ``bz_ram_1r1w`` instead, with ``SYNTHESIS``
defined, because their data passes through RAM rows. The memory-port read proof
and the I/O order proofs follow one AXI or home id that is chosen freely at
reset, so they hold for every id. The data-order proofs follow one write or one
burst that is chosen freely when it is issued or started, and one half-line of
one data-buffer line whose contents are chosen freely at reset and then held,
so they hold for every write, burst and data value.

.. list-table::
   :header-rows: 1
   :widths: 16 24 44 16

   * - proof
     - unit and size
     - assumptions
     - method
   * - ``bz_rb_order``
     - ``bz_rb_chain`` and ``bz_rb_dispatch``, 4 entries, 2 lines, 2 recall
       entries
     - recall entries start and finish at any time, a dispatched request frees
       at any time
     - k-induction, depth 3, yices
   * - ``bz_rb_progress``
     - as ``bz_rb_order``, whose wrapper it contains
     - as ``bz_rb_order``
     - k-induction, depth 3, yices
   * - ``bz_rb_turn``
     - ``bz_req_buffer`` at the shipped size, its chain, dispatch, credit and
       RAM submodules cut to free outputs
     - the three sources offer and withdraw requests at any time, and room for
       them comes and goes freely
     - k-induction, depth 4, yices
   * - ``bz_recall_entries``
     - ``bz_recall`` at the shipped size (8 entries)
     - a victim takes an entry that ``recall_free`` shows free, a snoop response
       names an entry whose job has left and that still owes acks, and sets
       ``data_home`` only for a unique victim, data beats come once each, only
       for a unique victim whose job has left and that holds a data-buffer
       line, and never together with or after a response without
       ``data_home``, the data buffer hands out no line that an entry holds,
       and a write accept names a recall id whose write has left and is not
       yet accepted
     - k-induction, depth 2, yices
   * - ``bz_recall_progress``
     - ``bz_recall``, 2 entries, with the ``bz_recall_entries`` wrapper inside
     - as ``bz_recall_entries``, and the environment bounds of Recall-entry
       progress below
     - k-induction, depth 2, yices
   * - ``bz_atm_start``
     - ``bz_atomic`` at the shipped size (4 slots)
     - the tracker reserves a slot under a home id that holds none, sends one
       execute request per reservation, and sends the result only for a slot
       whose operation has started and ended, never in the cycle of its
       execute request, and the data buffer returns a read in the next cycle
     - k-induction, depth 2, yices
   * - ``bz_mp_write``
     - ``bz_mp_write``, 16 table entries as shipped, 12-bit slice line
       addresses
     - a B names a write whose AW was taken and that has no B yet, a read is
       parked only on an entry whose write is pending
     - k-induction, depth 2, bitwuzla
   * - ``bz_mp_order``
     - ``bz_mem_port`` at the layout size (5-bit home ids, 16 table entries),
       12-bit slice line addresses
     - as ``bz_mp_write``, and the followed home id is taken for a read only
       when its last read is done, and its R beats come after its AR, two per
       line with RLAST on the second
     - k-induction, depth 1, bitwuzla
   * - ``bz_mp_kept``
     - ``bz_mp_write`` at the shipped size, write data tied to zero
     - a line is handed over only once its two reads are done, a home id only
       once its last write has been accepted, the two writers never share a
       line or a home id in one cycle, a B names a table entry
     - k-induction, depth 3, bitwuzla
   * - ``bz_mp_w_order``
     - ``bz_mp_write`` at the shipped size
     - a line is handed over only once its two reads are done, the two
       writers never share a line or a home id in one cycle, a B names a table
       entry, the data buffer returns each read in the next cycle
     - k-induction, depth 3, bitwuzla
   * - ``bz_db_lines``
     - ``bz_data_buf``, 8 lines of which 2 are set aside
     - a release names a held or a set-aside line, no line is released twice
       in a cycle, no read-out of a line is queued in its release cycle,
       read-outs name held or set-aside lines, reservations with
       ``take_db_line_fixed`` and ``io_clear`` name set-aside lines, tracker home ids lie
       below 64 and recall home ids from 64, and a recall id takes a line only
       while it owns none
     - k-induction, depth 3, yices
   * - ``bz_io_wr_order``
     - ``bz_io_port_wr``, 4 write slots, 4 AXI ids
     - none, the AXI master and the slot commands are free
     - k-induction, depth 3, bitwuzla
   * - ``bz_io_rd_order``
     - ``bz_io_port_rd``, 4 read slots, 4 AXI ids
     - none, the AXI master, the ready commands and the data buffer are free
     - k-induction, depth 3, bitwuzla
   * - ``bz_io_r_beats``
     - ``bz_io_port_rd`` at the shipped size (8 read slots, 16 AXI ids)
     - a ready command names a busy slot without a decode error that is not
       yet ready, the data buffer returns each read in the next cycle
     - k-induction, depth 3, bitwuzla
   * - ``bz_sf_entries``
     - ``bz_sf_compare``, ``bz_sf_decide`` and ``bz_sf_update`` on the row of
       one set, 4 ways, 3-bit tags
     - accesses to the set are applied one at a time to its newest row, an
       access with an ECC error is retried and never goes ahead, a miss goes
       ahead only with a way available for it, and lookups, busy ways and
       the other outcomes are free
     - k-induction, depth 6, yices
   * - ``bz_trk_acks``
     - ``bz_trk_entry`` and ``bz_trk_issue``, one entry at the shipped size
     - a free entry is allocated with the allocation terms the tracker
       decodes, the filter answers only a lookup in flight, the port arbiters
       grant only requesting entries, a speculative line reservation goes to
       an entry with its lookup in flight and no line, the response collector
       passes a SnpResp or CompAck only to an entry that expects one, and
       each completion report answers a request the entry has made
     - k-induction, depth 6, yices
   * - ``bz_trk_surrender``
     - ``bz_trk_surrender`` at the shipped size (64 agents, five slots each),
       with the register-file stand-in for the lines, following one agent and
       one line chosen freely at reset
     - a lookup is taken only while no taken lookup waits for F1 or in the
       F1 cycle of the one that waits, F1 comes only for a taken lookup, a
       completion only for a lookup at F3, and a read of the followed agent's
       row returns the row as it was when read. Notes and lookups, with their
       agents, lines and kinds, are otherwise free
     - k-induction, depth 3, bitwuzla
   * - ``bz_sync_entry``
     - ``bz_sync`` at the shipped size (64 table entries), with the
       register-file stand-in for the table
     - the atomic unit holds the fields of a word operation from its
       handshake until the engine is idle again, and the old word, read
       error, value flit ready, refusal mask and cancel reads are free
     - k-induction, depth 3, yices

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - property
     - proof
     - statement
   * - ``arrival_order``
     - ``bz_rb_order``
     - a request is dispatched only when no older request of its line is live
   * - ``dispatch_matches_request``
     - ``bz_rb_order``
     - the dispatched request is live, not yet dispatched, not held by a
       recall and carries its own line
   * - ``completions_bounded``, ``dispatches_bounded``
     - ``bz_rb_order``
     - a request waits for fewer than N completions of its line and then for
       fewer than N other dispatches
   * - ``ready_presented_in_two_cycles``, ``queue_never_full``
     - ``bz_rb_order``
     - a request ready for two cycles is offered for dispatch, and the
       dispatch queue never fills
   * - ``buffered_only_while_transient``
     - ``bz_rb_progress``
     - a new request is chained exactly when a live request of its line
       exists, and goes to the dispatch queue at once exactly when neither a
       live request nor a recall entry holds its line
   * - ``stable_waiter_resumed``, ``oldest_waiter_resumed_only``
     - ``bz_rb_progress``
     - a waiting request is handed to the dispatch queue in the cycle its line
       becomes stable (its last older request of the line frees or its
       recall entry finishes), and no request is handed over while an older
       request of its line is live or a recall entry holds it
   * - ``resumed_never_rebuffered``
     - ``bz_rb_progress``
     - a request is handed to the dispatch queue at most once before it is
       dispatched, and a dispatched request is never handed over again
   * - ``resumed_dispatched_in_bound``
     - ``bz_rb_progress``
     - a request handed to the dispatch queue is dispatched before more than
       N cycles with ``dispatch_ready`` have passed in which it was not dispatched
   * - ``recall_job_once``, ``dirty_job_line_held``
     - ``bz_recall_entries``
     - a snoop job leaves at most once per victim and only for a victim with
       holders, and a unique victim's job leaves only once its entry holds a
       data-buffer line
   * - ``drain_line_once``, ``drain_write_once``
     - ``bz_recall_entries``
     - only a unique victim takes a data-buffer line, once, and its memory
       write leaves at most once, after both data beats and every ack, with
       the victim's line address and data-buffer line, and releases that line
   * - ``clean_line_release_once``
     - ``bz_recall_entries``
     - a data-buffer line given back without a write is held by a busy entry
       that received no data
   * - ``recall_done_once``
     - ``bz_recall_entries``
     - an entry reports done once per victim, after its job and every ack,
       with dirty data written and accepted and its data-buffer line given
       back
   * - ``entry_not_reused_while_owed``, ``victim_covered_while_owed``
     - ``bz_recall_entries``
     - from its victim to its done report an entry is never shown free, and
       it is shown valid with the victim's line address, so requests of that
       line are held
   * - ``entry_done_in_bound``
     - ``bz_recall_progress``
     - an entry reports done within the bound of Recall-entry progress,
       counted in clock cycles from its victim
   * - ``start_when_idle``
     - ``bz_atm_start``
     - an idle atomic unit starts an operation in every cycle in which one has
       its execute request and its AtomicData in
   * - ``start_in_bound``
     - ``bz_atm_start``
     - an operation with its execute request and AtomicData in starts before
       more than 18 cycles (six for each other slot) have passed in which the
       data buffer did not hold the unit
   * - ``write_id_unique``
     - ``bz_mp_write``, ``bz_mp_order``
     - at most one write per home id is outstanding on the AXI master
   * - ``write_line_unique``
     - ``bz_mp_write``, ``bz_mp_order``
     - at most one pending-write entry holds a line, parked reads included
   * - ``write_address_once``
     - ``bz_mp_write``, ``bz_mp_order``
     - every AW names exactly one entry whose address was not yet sent
   * - ``write_response_once``
     - ``bz_mp_write``
     - every B clears exactly one entry
   * - ``read_after_write``
     - ``bz_mp_order``
     - a read is not issued while a write of its line that was pending when
       the read was taken still has no B
   * - ``read_issue_once``, ``read_address_once``
     - ``bz_mp_order``
     - a read taken once is issued once and sent on AR once
   * - ``read_done_once``
     - ``bz_mp_order``
     - ``rd_done`` is raised once per read, after its last beat has left the
       port
   * - ``kept_accept_after_reads``
     - ``bz_mp_kept``
     - ``wr_read`` names a write that leaves its line with the writer, after
       both reads of that line
   * - ``released_accept_once``
     - ``bz_mp_kept``
     - ``wr_acc`` names a write whose line the port releases, once
   * - ``aw_in_issue_order``
     - ``bz_mp_w_order``
     - the n-th AW carries the home id of the n-th write taken into the table
   * - ``w_last_on_second_beat``
     - ``bz_mp_w_order``
     - WLAST is set on every second W beat and on no other
   * - ``w_beat_of_line``
     - ``bz_mp_w_order``
     - W beats 2n and 2n+1 carry the data and strobes of the first and second
       half of the line of the n-th write, as the data buffer returned them
   * - ``line_taken_free``, ``takes_differ``
     - ``bz_db_lines``
     - a pool line is handed out only while free, and the tracker and recall
       takes of one cycle get different lines
   * - ``free_count_exact``
     - ``bz_db_lines``
     - the free count equals the number of free lines
   * - ``line_not_lost``
     - ``bz_db_lines``
     - every pool line is exactly one of free, held or waiting for its
       read-outs, and no set-aside line is any of them
   * - ``owner_unique``
     - ``bz_db_lines``
     - no two owned lines have the same home id, so inbound data finds one
       line at most
   * - ``slot_free_on_accept``, ``response_for_busy_slot``
     - ``bz_io_wr_order``
     - an AW takes a free slot, and a B frees a busy one
   * - ``response_in_order``
     - ``bz_io_wr_order``
     - B responses of an AXI id, SLVERR included, leave in AW order
   * - ``read_slot_free_on_accept``, ``burst_for_busy_slot``
     - ``bz_io_rd_order``
     - an AR takes a free slot, and a burst starts only from a busy one
   * - ``burst_in_order``
     - ``bz_io_rd_order``
     - bursts of an AXI id, SLVERR bursts included, start in AR order
   * - ``r_beat_id``, ``r_last_on_last_beat``
     - ``bz_io_r_beats``
     - the beats of each burst leave together in the order the bursts start,
       with the burst's ID, and RLAST is set on the last beat only
   * - ``r_resp_of_burst``
     - ``bz_io_r_beats``
     - every beat of a burst with a decode or memory error is SLVERR with
       zero data, and every beat of another burst is OKAY
   * - ``r_half_line_in_address_order``
     - ``bz_io_r_beats``
     - beat k of a served burst carries the half-line of the burst's line that
       holds its k-th address, INCR or wrapping, as the wrapper computes it
       apart from ``bz_io_port_beat``
   * - ``owner_alone``
     - ``bz_sf_entries``
     - a Unique entry of a written row names its owner and no other holder
   * - ``sharers_well_formed``
     - ``bz_sf_entries``
     - every entry of a written row has the sharer field of its state, with
       unused bits zero, a second pointer only when valid and unlike the
       first, and a coarse vector with a group marked
   * - ``no_duplicate_line``
     - ``bz_sf_entries``
     - no line has two valid entries in a written row
   * - ``fix_no_duplicate``
     - ``bz_sf_entries``
     - a corrected row written over the stored one, with any check-bit
       error in its entries, has no line with two valid entries
   * - ``alloc_one_entry``
     - ``bz_sf_entries``
     - a miss granted a way leaves exactly one entry for its line, in that way
   * - ``requester_covered``
     - ``bz_sf_entries``
     - a ReadShared, ReadUnique or Upgrade of an agent leaves the entry of its
       line naming the requester
   * - ``snoop_count_targets``
     - ``bz_sf_entries``
     - the snoop count of every action that snoops equals the agents that the
       entry names (every agent of a marked group for a coarse entry), less
       the requesting agent unless the action is a recall
   * - ``ack_count_no_wrap``, ``ack_count_exact``
     - ``bz_trk_acks``
     - the ack count never exceeds the snoops sent for the lookup result and
       equals them less the SnpResps received
   * - ``release_acks_zero``, ``release_comp_ack``
     - ``bz_trk_acks``
     - the bookkeeping grant that frees the request ahead of a final Comp or
       finishes the tracker comes only with no SnpResp owed and, for an agent
       answered with CompData or with the Comp of an Upgrade, after its CompAck
   * - ``line_use_ends_at_free``
     - ``bz_trk_acks``
     - once its request is freed, an entry asks for no lookup, data-buffer
       line, snoop job, memory read or write, read-out or atomic step and
       holds no way
   * - ``exec_once``
     - ``bz_trk_acks``
     - an entry asks for the execute step of an atomic, Sync or sync cancel
       at most once
   * - ``sync_comp_after_write``
     - ``bz_trk_acks``
     - the final Comp of a Sync operation that recalled its line leaves only
       after its word operation has ended and its line write, if any, has
       been accepted
   * - ``sync_no_result``, ``cancel_silent``
     - ``bz_trk_acks``
     - a Sync operation or sync cancel never asks for an atomic result, and a
       sync cancel sends no response flit
   * - ``result_after_send_data``
     - ``bz_trk_acks``
     - an entry asks for an atomic result only once it holds an operand slot
       of the atomic unit and its SendData has been granted
   * - ``record_exact``
     - ``bz_trk_surrender``
     - the followed line is in a valid slot of the followed agent exactly
       when a one-bit reference holds it, which a note of that agent and line
       that finds a free slot of the agent sets, and which the completion of
       an own lookup of that agent and line that found it clears
   * - ``note_kept``, ``record_held``
     - ``bz_trk_surrender``
     - such a note is in the record from the next cycle, and the record of
       the followed agent and line changes only in the cycle after such a
       note or such a completion
   * - ``hit_exact``
     - ``bz_trk_surrender``
     - an own lookup of the followed agent and line hits a slot at F2 exactly
       when the reference holds the line or such a note is written in the
       same cycle
   * - ``surrender_exact``, ``surrender_own_writeback``
     - ``bz_trk_surrender``
     - an own WriteBack lookup of the followed agent and line is marked
       surrendered at F2 under the same rule, and the mark is raised only at
       F2 of an own WriteBack lookup
   * - ``set_only_invalid``
     - ``bz_sync_entry``
     - a deferred-read table entry is set only while it is invalid
   * - ``clear_has_flit``, ``flit_has_clear``
     - ``bz_sync_entry``
     - a table entry is cleared exactly in the cycles in which a value flit
       for its agent is loaded
   * - ``flit_only_once``
     - ``bz_sync_entry``
     - an entry's value flit goes to a valid entry that has had none since it
       was set, so a deferred read gets at most one value

Every property is also written as a concurrent assertion in a bound checker
(``bz_mem_port_prop_chk``, ``bz_mp_write_chk``, ``bz_data_buf_prop_chk``,
``bz_io_port_prop_chk``, ``bz_io_port_rd_chk``, ``bz_sf_update_prop_chk``,
``bz_sf_pipe_chk`` (``a_snoop_count_targets``),
``bz_trk_entry_prop_chk``, ``bz_trk_sync_chk``, ``bz_trk_surrender_chk``,
``bz_recall_prop_chk``, ``bz_atomic_chk``, ``bz_sync_chk`` and
``bz_rb_progress_chk`` in ``dv/chk``), which keeps
its ghost state for every id and line at the shipped size.
``bz_trk_surrender_chk`` keeps a reference of every agent and line in place
of the one followed pair of the record proof. ``a_f2_hit`` and
``a_f2_surrendered`` check every own lookup at F2 against it, and
``a_slots_recorded`` and ``a_valid_count_exact`` require the valid slots of
each agent to hold its recorded lines, each once and no others.
``a_note_new`` requires that no note repeats a recorded agent and line, and
``a_note_room`` that no note finds its agent's five slots in use. The
specification allows the latter once stale records fill them, so a test that
reached that case would stop on the assertion. The simulation
checkers of W order and R beats compare each beat with the data the data
buffer returned for the read that the beat names, instead of a followed
half-line. The assumptions of the proofs on the memory, the requesters, the
data buffer and the ready commands are asserted there as well (the ``a_env_``
assertions), except that the data buffer answers an I/O read in the next
cycle, which the I/O port takes for granted and has no signal to check, and
that the record's register file returns a row as written, which simulation
takes from the shipped register-file wrapper. The
unit tests ``make test-mp``, ``make test-db``, ``make test-io``,
``make test-rb``, ``make test-sf`` and ``make test-sync`` (``bz_sync_chk``,
and ``bz_atomic_chk`` beside the atomic unit) run these checkers, and so does
``make test-top``. The tracker has no unit testbench, so
``bz_trk_entry_prop_chk``, ``bz_trk_sync_chk`` and ``bz_trk_surrender_chk``
run in ``make test-top`` only.
``bz_sf_update_prop_chk`` is bound in ``bz_sf_pipe`` to the ports of the update
stage and checks at F3 every row that F4 writes. It also asserts the pipeline
rule that the filter proof models (``a_env_newest_row``), which requires the
row seen at F3 to hold the line in the way the lookup hit, and nowhere after a
miss. The
properties of ``bz_rb_order`` also run in simulation through the proof
wrapper itself (``order_wrapper`` in ``make test-rb``). In
``bz_rb_progress_chk`` the bound of ``resumed_dispatched_in_bound`` is the
shipped N of 96.

The kept-line proof is unbounded. Its induction is strengthened by the count
of reads each pipeline place still owes its line, which must equal the reads
owed by the line's last hand-over, and by the rule that the followed write is
held in exactly one place until its accept report.

Most proofs state safety only. That an accepted read or write is eventually
answered is not proved for any unit. The progress properties are the request
buffer's bounded dispatch and its dispatch bound after wake-up, the recall
entry's completion bound and the atomic unit's start bound, and each holds only
under the bounds it assumes for the units around it.

The runs at other sizes and the bounded runs given in this section were made
with sby on edited copies of the proof files, outside ``make formal``. Line
addresses are cut to 12 bits in the memory-port write and read-order proofs
and the data buffer to 8 lines, because induction at the shipped sizes was
still undecided when stopped, after about two minutes for
the memory port and five for the data buffer. The I/O order proofs also pass at the
shipped size (8 slots, 16 AXI ids) but take 198 and 231 seconds with the
machine loaded, so ``make formal`` runs them at 4 slots and 4 ids. The error of a
burst in ``bz_io_r_beats`` is taken from the port's own burst decoder
(``bz_io_port_dec``), so which bursts the specification rejects is not proved
there, only that a served burst steps through its addresses as the
specification's INCR and WRAP rules give them. The data-buffer proof lets a requester queue a read-out
of a line in its release cycle and lets a recall home id take a line while it
still owns another.

The filter proof replaces the overlap of the pipeline by its rule from the
design (Same-set bypass) that every access works on the newest row of its
set. That rule is asserted in simulation (``a_env_newest_row``) and checked
by the pipeline model and by ``make test-sf`` at spacings 1 to 4, but it is
not proved. An ECC error is modelled only as a retried access that leaves the
row as it was, so a corrected or cleared entry is not covered, and neither
are the recall entries. The proof also passes at 8 ways with 3-bit tags, in
144 seconds with the machine loaded. At 16 ways with 3-bit tags it was still
undecided after 300 seconds, and at the shipped size after 600 seconds, so
``make formal`` runs it at 4 ways.

The tracker proof covers one entry with its action decode. The arbiters,
port registers and register files of ``bz_tracker`` are left out, so a
request already granted and waiting in a port register when the entry frees
its request is not covered by ``line_use_ends_at_free``. That one tracker at
a time holds a line is proved only in two parts that no proof joins. The
request buffer dispatches a request only when no older request of its line
is live (``arrival_order``), and an entry uses its line only until it frees
its request. The whole is asserted in ``make test-top`` by
``bz_tracker_line_chk`` (``a_line_held_once``), which requires that a request
is handed to a tracker only when no request handed over earlier and not yet
freed has its line.

The record proof covers ``bz_trk_surrender`` alone. An own lookup is the
lookup of an agent's own request (not a remove lookup, I/O, drain or sync
cancel), and a completion is a lookup that ends at F3 with status OK, as the
tracker drives them. The register-file stand-in returns a free value for every
row but the followed agent's, whose read is tied to the row as it was when
read, because the properties concern the lines held there. How the tracker feeds
the record and uses its mark is not proved, and ``bz_tracker_chk`` asserts it
in ``make test-top``. ``a_note_source`` requires every wbb = 1 answer to a
tracker or recall snoop, and nothing else, to be noted in the next cycle with
its responder and the line of the tracker or recall entry that it answered,
and
``a_note_exclusive`` that the two kinds never meet in one cycle.
``a_record_lookup`` requires the record to compare every own lookup of a
tracker at F2, and no other lookup, with the tracker's requester, line and WriteBack flag, and
``a_surrendered_writeback`` that only an own WriteBack whose filter action is
SendData or Comp is marked. ``a_action_used`` and ``a_copy_f3_surrendered``
require the mark to turn the action into Comp in the shared F3 registers and
in every group's copy. ``a_surrendered_comp``, ``a_surrendered_no_line`` and
``a_surrendered_no_wb_data`` require a marked WriteBack to send only Comp
without error, to take no data-buffer line and to owe no WbData.

The dispatch bound after wake-up counts cycles with ``dispatch_ready`` instead
of clock cycles, because ``dispatch_ready`` follows the free trackers, and how
long a tracker is held depends on agents and memory outside the request buffer. A
bound in clock cycles from acceptance to completion is therefore not proved.
The wait of requests queued on one line is measured in simulation by
``tgt_fairness`` and ``tgt_fairness_recall`` (``make test-top``), which check
that the requests of one line complete in acceptance order and print the
maximum wait, and by the cycle watchdog of every top-level test.

Recall-entry progress
~~~~~~~~~~~~~~~~~~~~~

``bz_recall_progress`` counts the age of each entry from its victim and proves
that it reports done before the age passes a limit. The limit follows from
five bounds on the units around the entry, each an assumption of the
wrapper.

.. list-table::
   :header-rows: 1
   :widths: 10 10 50 30

   * - bound
     - proof
     - assumption
     - given by
   * - L
     - 2
     - ``recall_db_line_valid`` waits at most L cycles for
       ``recall_db_line_ready``
     - the data buffer, whose ready follows the pool's free count, so its wait
       is that of the trackers and recall entries that hold pool lines
   * - S
     - 2
     - ``recall_job_valid`` waits at most S cycles for ``recall_job_ready``
     - the snoop generator, which emits one snoop per cycle when it holds a
       link credit
   * - R
     - 2
     - while an entry's job has left and a SnpResp, or a data beat announced
       by ``data_home``, is still owed, at most R cycles pass without one
     - the agents, which answer every snoop without waiting for their own
       requests (Agent obligations), and the mesh
   * - W
     - 2
     - ``recall_write_valid`` waits at most W cycles for
       ``recall_write_ready``
     - the memory port's holding register, which passes one write every other
       cycle
   * - A
     - 2
     - a write that has left is reported by ``wr_acc`` within A cycles
     - the memory port, whose table of 16 writes frees as B responses arrive

Each of the five shared ports of the unit (line request, snoop job, memory
write, line release and done report) is granted round robin, so an entry
waiting for one is granted within N grants, and each grant takes at most the
port's bound plus one cycle. Its own request then waits at most the bound
plus one cycle more, and each SnpResp and data beat comes within R + 1 cycles.
With N entries, n snoops owed by the victim and u = 1 for a unique victim
(which takes a line and may return two data beats), the limit is

    (N + 1)(L + S + W + 3) + A + N + 2 + (R + 1)(n + 2u)

cycles, which is 33 + 3(n + 2u) at the proof size. The induction is
strengthened by the limit of each step of an entry, with the entries ahead of
it in each round-robin order counted from the port's pointer.

``a_entry_done_in_bound`` in ``bz_recall_prop_chk`` asserts the same limit in
every top-level test at the shipped size of 8 entries. There the five bounds
are not assumed but measured, as the longest such wait seen so far in the
run, so the assertion checks that no entry outlives the limit that its
environment's measured waits give.

The proof runs with 2 entries, in about 20 seconds in ``make formal``, where the
accounting proof alone takes 46 to 63 seconds at 8. At 8 entries the progress
induction was still undecided when stopped after 15 minutes. The proof does
not prove the five bounds. In particular the wait for a
data-buffer line depends on trackers and other recall entries giving their
lines back, and the wait for SnpResps on agents and the mesh, so a bound in
clock cycles for the whole slice still rests on the tracker's progress, which
is not proved. A bounded run (``abc bmc3``, depth 48) with the limit lowered
by one found no entry that reached it within 48 cycles of reset, so the limit
may be loose by a few cycles.

Atomic start
~~~~~~~~~~~~

The atomic unit runs one operation at a time. An operation takes six cycles
in which the data buffer does not hold it (start, read request, read data,
low half, high half, write), and a read or write request that waits for its
grant, or read data that has not yet returned, holds the unit. An operation
is ready once both its execute request and its AtomicData are in, and ready
operations start round robin, so a ready operation waits for at most the
other three slots. ``start_when_idle`` and ``start_in_bound`` prove this in
``bz_atm_start``, and ``a_start_when_idle`` and ``a_start_in_bound`` in
``bz_atomic_chk`` assert it in every top-level test. The induction is
strengthened by the cycles left of the running operation and of the slots
ahead in round-robin order. At 2 slots a bounded run with the bound lowered by
one fails at step 12, so the bound is reached there.

The wait from the execute request to the start is not bounded in clock
cycles. It includes the wait for AtomicData, which the requester sends after
SendData with no bound in the specification, and the held cycles, which are
bounded by the round-robin grants of the data buffer's ports but not proved.

Planted faults
~~~~~~~~~~~~~~

Each progress property was run once against a deliberately planted one-line
fault in a copy of the RTL, as a test of the property. The faults are not
part of the product and are not in ``dv/mutants.tsv``. Each bounded run used
the proof's wrapper without its strengthening assertions, with ``mode bmc``.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - property
     - planted fault
     - result
   * - ``entry_done_in_bound``
     - ``bz_recall`` in ``STATE_ACK`` leaves only with both data beats in
       (``data_in`` instead of ``!data_expect_reg || data_in``), so an entry
       whose SnpResps announced no data never leaves
     - fails at step 39 (``abc bmc3``, depth 48)
   * - ``start_when_idle``
     - the start search of ``bz_atomic`` runs to ``SLOTS - 1`` instead of
       ``SLOTS``, so the slot that started last is never searched
     - fails at step 4 (``smtbmc``, depth 26)
   * - ``start_in_bound``
     - the same fault, run with ``start_when_idle`` left out and at 2 slots
       (bound 6), because at 4 slots the bounded run had reached only step 19
       when it was stopped after six minutes
     - fails at step 11 (``smtbmc``, depth 16)
   * - ``a_entry_done_in_bound``
     - the ``bz_recall`` fault above, in a full-size top-level build
     - ``recall_victim`` fails on it at cycle 9114
   * - ``a_start_when_idle``
     - the ``bz_atomic`` fault above, in the same build
     - ``atomic_ops`` fails on it at cycle 309

``a_start_in_bound`` was not seen to fail in simulation, because
``a_start_when_idle`` stops the test first on the same fault and no build
without it was run.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 24 46 20 10

   * - test
     - feature
     - cover points
     - status
   * - ``rs_flows``, ``ru_flows``
     - ReadShared and ReadUnique on Invalid, Unique, SharedPtr and
       SharedCoarse lines, granted states and CompAck
     - request x filter state at lookup
     - in the suite
   * - ``basic_read_once``
     - ReadOnce from memory on Invalid, SharedPtr and SharedCoarse lines,
       also by a listed sharer that dropped its copy, and forwarded by an
       exclusive or modified owner that keeps its state. The entry is neither
       allocated nor changed, and no snoop is sent for a read from memory.
     - filter state at lookup
     - in the suite
   * - ``wb_evict_flows``
     - WriteBack with SendData and WbData, Evict, removal where precise
     - WriteBack on Unique R and on other states, Evict on every state
     - in the suite
   * - ``upgrade_flows``
     - Upgrade on SharedPtr naming the requester with and without a second
       pointer, Upgrade handled as ReadUnique
     - Upgrade x filter state
     - in the suite
   * - ``fwd_copy_home``, ``fwd_clean_evict``
     - forwards from E and M owners, data copy to home after SnpFwdShared
       from M, fwded = 0 answered by a memory read
     - forward x owner state x fwded
     - in the suite
   * - ``sharers_coarse``
     - third sharer conversion, group marking, a new sharer of a marked group
       and a listed pointer reading again leaving the entry unchanged,
       invalidation of a coarse entry with one ack per snoop, and the
       conversion and snoop event counters
     - groups marked 1 to 16, requester inside and outside the groups
     - in the suite
   * - ``credits``
     - reserved credit return in Comp and Credit, shared grants, round robin,
       4-per-agent limit, CreditReturn and more flag. Round robin is checked
       by pairs, so between two grants to one agent every agent that stayed
       eligible in the reference model must get a grant.
     - each credit path, pool empty
     - in the suite
   * - ``recall_victim``
     - victim choice classes, recall of Unique, SharedPtr and SharedCoarse
       victims, dirty data to memory, request waiting on a recall. The test
       predicts every way taken in its set with its own pseudo-LRU model,
       steers the tree with ReadOnce hits, and compares the set with the
       filter through the back door.
     - victim class x victim state
     - in the suite
   * - ``atomic_ops``
     - every atomic operation on 32 and 64 bits at byte offsets in both
       beats, wrap-around, signed and unsigned boundary values, compare-swap
       that succeeds and fails, operand bits above a 32-bit operation ignored
     - aop x size x offset
     - in the suite
   * - ``atomic_states``
     - atomic on an Invalid line, on SharedPtr with one and two pointers with
       and without the requester, on SharedCoarse with and without the
       requester's group, and on a line Unique at another agent or at the
       requester in E and in M, with the SnpRecall count and the line after
     - filter state at lookup x requester holding
     - in the suite
   * - ``atomic_recall``
     - atomic on a line under victim recall, and atomic on an Invalid line of
       a full set, which takes no way and recalls nothing
     - atomic 3 and 12 cycles behind the miss
     - in the suite
   * - ``atomic_all_agents``
     - 64 agents add one to the same 64-bit word, exact final value and old
       values distinct and consecutive in completion order
     - chain of 64 atomics, carry across bit 32
     - in the suite
   * - ``atomic_rand``, ``atomic_rand_few_sets``
     - random atomics mixed into random agent traffic
     - atomic x line state, compare-swap against the own copy
     - in the suite
   * - ``io_smoke``
     - one I/O read and one I/O write
     - not applicable
     - in the suite
   * - ``io_read_flows``
     - I/O reads of Invalid, shared, exclusive and modified lines, of a line
       whose owner's write-back crosses the SnpCopy and of a line under recall.
       The owner keeps its state and the filter is unchanged.
     - line state at lookup, write-back buffer answer
     - in the suite
   * - ``io_bursts``
     - narrow and unaligned INCR bursts of every beat size with sparse
       strobes, and WRAP bursts inside one line, each written and then read
       back by a partial and a whole-line I/O read after its B response
     - beat size x alignment, wrap container
     - in the suite
   * - ``io_full_wb_race``
     - I/O full writes racing the owner's write-back, whose dirty data is
       discarded
     - write-back flit before or after the SnpInv
     - in the suite
   * - ``io_visibility_order``
     - an agent polling a flag line written last by one AWID sees every data
       line that the same AWID wrote before it, while the data lines are
       modified in agents and the flag line is not cached
     - three rounds, four data lines each
     - in the suite
   * - ``io_two_ids_one_line``
     - two AWIDs write halves of one line while the earlier write of the
       first AWID waits for a line held by a slow forward, and every W beat is
       accepted
     - write waiting for its AWID predecessor
     - in the suite
   * - ``io_under_recall``
     - an I/O read, an I/O partial write and an I/O full write to a victim
       line while the owner holds back its SnpRecall answer. Each waits for
       the recall, sees no snoop besides it, and then finds the line Invalid,
       so the read returns the recalled dirty line and the writes land over it
     - access kind x delay after the recall snoop (0, 20 and 40 cycles)
     - in the suite
   * - ``err_io_order``
     - SLVERR bursts queued behind a slow good burst of the same ID (reserved
       burst type, beats of 64 and 128 bytes, a WRAP region of 128 bytes, an
       INCR crossing the line by one byte, a misaligned two-beat WRAP, a
       five-beat WRAP), each answered after the good one, and narrow, wrapping
       and one-byte reads of a line whose memory read fails, with SLVERR on
       every beat
     - bad burst kind x write or read
     - in the suite
   * - ``io_wrap_lengths``
     - legal WRAP writes of 2, 4, 8 and 16 beats at every beat size whose
       wrap region fits in the line, from a random start beat with sparse
       strobes, each read back by a WRAP read of the same shape
     - length x beat size
     - in the suite
   * - ``io_read_after_b``
     - an I/O read and an agent ReadShared or ReadOnce sent after the B
       response of an I/O write, with the memory's channels slowed, both
       return the written bytes
     - full or partial write x clean or modified line
     - in the suite
   * - ``io_crossing_wb``
     - an I/O read, an I/O partial write and an I/O full write whose snoop
       meets the owner's write-back buffer, with exactly one answer from the
       buffer, the WriteBack completed without data and the next reader
       granted E with the line the access left
     - access kind x gap after the WriteBack
     - in the suite
   * - ``io_wrap_sizes``, ``io_wrap_sizes_221``, ``io_wrap_sizes_222``
     - legal WRAP writes with full and sparse strobes at beat sizes of 1, 2,
       4, 8, 16 and 32 bytes and every length whose wrap region fits in the
       line, started on a region boundary, on the last beat of the last
       region and on a random beat. Before each write the line is modified
       in an agent, shared by an agent or at home, and an agent ReadOnce runs
       beside every fourth write. Each write is read back by a WRAP read of
       the same shape and compared byte by byte with the expected line. Every
       size then gets the WRAP bursts the specification rejects (three beats,
       one beat, an address not aligned to the beat size, a wrap region
       larger than the line), each answered with SLVERR and without effect,
       ahead of a good WRAP burst of the same ID. Last, 240 WRAP reads and
       writes of every size run beside random agent traffic on eight lines,
       checked by the scoreboard. Three seeds
     - beat size x length x start beat x line state, bad WRAP kind x beat size
     - in the suite
   * - ``io_aw_slots_full``
     - nine whole-line I/O writes offered back to back while the first holds
       its W data back for 800 cycles. Exactly eight AWs are accepted, the
       ninth is refused until the first B response is presented and accepted
       within 16 cycles of it, and every line reads back its written value.
       The specification gives no figure for how soon a freed slot takes an
       AW, so the 16-cycle bound is the test's own.
     - eight write slots full
     - in the suite
   * - ``io_read_beat_error``
     - I/O reads of lines whose memory read answers SLVERR on one beat only,
       each answered with SLVERR on every R beat and MEM_ERR set, and a
       later read of each line returns its memory value
     - failing memory beat 0 or 1
     - in the suite
   * - ``drain_one_cluster``
     - drain of one cluster with its agents named in both pointer forms, in
       coarse entries with and without other groups, as unique clean and
       modified owners, DONE, STOP, the entry left for the unmasked holders
     - entry form x masked holders, SnpRecall count per line
     - in the suite
   * - ``drain_several``
     - drain of four clusters after random traffic, then traffic again
     - four masked clusters
     - in the suite
   * - ``drain_under_recall``, ``drain_wb_crossing``, ``drain_chain``
     - DONE held back by a victim recall of a masked line, a drain recall
       meeting a masked agent's write-back, masked copy requests accepted
       before START waiting in a chain
     - recall running at the end of the walk, write-back before or after the
       drain request, refused or served copy request
     - in the suite
   * - ``drain_waits_io_snoop``
     - DONE while an I/O full write and an atomic that entered after START
       still wait for the answers of masked agents, which are held back past
       the end of the walk
     - SnpInv of an I/O write and SnpRecall of an atomic unanswered when the
       walk ends
     - in the suite
   * - ``drain_race``
     - a masked agent writing back and evicting, and other agents taking its
       lines unique, while the walk passes its sets, in 24 variants. The
       masked agent answers at once, so four drain requests are live and the
       walk reads on only as each completes. Each removal is sent 14 to 23
       cycles after the drain SnpRecall of the line five places earlier in
       walk order, which lands its lookup around the walk read of its line.
       Event 0x20 must be at least the drain SnpRecalls seen and at most the
       masked entries the model names at START, with one SnpRecall per
       untouched line, DONE and no masked holder left
     - a walk read that reports an entry a lookup has just removed (a drain
       request without effect)
     - in the suite, both sizes
   * - ``drain_request_count``
     - the drain-request event (0x20) on counter 7 stays at zero while ten
       lines, one per set, are taken by agents of cluster 2 alone, by one of
       them with an agent of another cluster and by other agents alone, with
       no drain. One drain of cluster 2 with no other traffic must then count
       exactly the filter entries that the reference model names for the
       cluster at START, reach DONE and leave every filter row as the model
       gives it. Written to kill mutant row M35.
     - drain request event without a drain and in one drain
     - in the suite
   * - ``drain_stop_restart``, ``drain_start_ignored``, ``drain_reset``
     - STOP before DONE, a second drain after STOP, START during
       initialization, with a zero mask and while active, DRAIN_MASK written
       while active, reset in the middle of the walk
     - every ignored START and STOP
     - in the suite
   * - ``apb_smoke``
     - register reads and writes through the top level
     - not applicable
     - in the suite
   * - ``ctrl_regs``
     - ID, CONFIG and INT_MASK after reset, and two event counters checked
       against the requests the agents sent
     - ReadShared and request events
     - in the suite
   * - ``apb_b2b_load``
     - back-to-back APB reads and writes with no idle cycle between transfers
       while 64 agents run random traffic and the scrub runs. A monitor at the
       APB pins checks the setup and access phases of every transfer in every
       top-level test.
     - LO then HI reads of a running counter
     - in the suite
   * - ``reg_access``
     - reset values, read-only and write-clear behaviour, W1C interrupt status,
       masks and irq, PSLVERR on unmapped addresses. Every unmapped word is
       read and written, byte address bits [1:0] are ignored, reserved bits
       read as zero, and codes outside the event list count nothing. CNT_HI
       returns the held bits only when the last access to the counter was a
       CNT_LO read, and reads the live bits after a CNT_LO or CNT_HI write
       and on its second read.
     - every register and field
     - in the suite
   * - ``reg_counters``
     - every event code on the eight counters, 48-bit wrap, LO then HI read.
       Port-visible events are compared with monitors at the ports, and the
       lookup, tracker, chain, victim and conversion events with the counts of
       a directed sequence. The held-flit event must count during a broadcast
       invalidation while the mesh withholds credits, and the every-tracker-busy
       event under the throughput stream. The way-wait and recall-wait events
       are checked only at zero, in the directed sequence. Tracker allocation
       and lookup events are also counted over I/O requests, requests with
       causes 1 to 4, an Evict that finds a double-bit error and the drain
       requests of one cluster.
     - every event code
     - in the suite
   * - ``scrub``
     - scrub pass over all sets, interval, correction of injected errors. A
       single-bit error and a double-bit error in an entry whose holders dropped
       the line are found by the scrub alone. A pass at INTERVAL 0 takes at
       least one cycle per set, and at INTERVAL 15 each set takes at least 16.
     - single and double error found by scrub, INTERVAL 0 and above 0
     - in the suite
   * - ``scrub_stream``
     - a whole scrub pass at INTERVAL 0 under the throughput stream within
       the background-read bound, meeting an injected single-bit error, and
       at least 0.45 lines per cycle beside it
     - error found by the scrub
     - in the suite
   * - ``scrub_bound_hot_set``
     - 64 agents run random traffic on 50 lines of one set for 30,000
       cycles, with every agent issuing in every cycle it can, up to 16
       requests outstanding, no mesh or memory back-pressure and a memory
       latency of 10 to 20 cycles, so that lookups of the set come in most
       cycles and victims and recalls never stop. The scrub runs at
       INTERVAL 0 and a single-bit injection is armed every 700 cycles on
       the next check bit, once the previous one has been made.
       SCRUB_STATUS is read back to back, and no value of SET may be read
       over a span of more than 20 cycles, which follows from the
       background-read bound of 20 cycles and SET moving in the cycle after
       each scrub read starts. ECC_COUNT must show no double-bit error and
       between 1 and the number of injections made single-bit errors. The
       count is not held to the number of injections, because an injected
       entry that is rewritten within two cycles of its injection may never
       be read with the error.
     - scrub read delayed by lookups in every cycle
     - in the suite
   * - ``scrub_toggle_hot_set``, ``scrub_toggle_hot_set_inject``
     - the traffic of ``scrub_bound_hot_set`` on 50 lines of one set, while
       SCRUB_CTRL is written with ENABLE 1 and INTERVAL 0 and 20 to 40
       cycles later with 0, in 200 rounds with two SCRUB_STATUS reads and 0
       to 10 idle cycles between them, so that some writes of 0 fall in the
       cycle of a forced background slot. While ENABLE is 1 for more than 20
       cycles SCRUB_STATUS.SET must move, by no more sets than the cycles
       with ENABLE 1, and it must not move between the read after a write of
       0 and the read before the next write of 1. ECC_COUNT must read zero
       after the traffic. The variant arms a
       single-bit injection on the next check bit every ten rounds, once the
       previous one has been made, and ECC_COUNT must then show no
       double-bit error and between 1 and the number of injections. Both
       then inject one single-bit error with a ReadShared of the set and run
       the scrub at idle over every set within the background-read bound of
       each, and PASSES must rise by one, ECC_COUNT by one single-bit error
       and ECC_LAST must name the set.
     - ENABLE written 0 in a forced background slot, scrub enabled again
     - in the suite; both fail on this RTL on the assertion
       ``a_forced_first`` (``dv/tests/known_issues.txt``)
   * - ``credit_grant_round_robin_after_full``
     - Twelve agents each send eight ReadShared of lines of their own with a
       memory latency of 2,500 cycles and random mesh latency, so the pool
       of 24 fills within the first grants and entries return only as reads
       complete. The test runs three rounds, with agents 3, 8, 11, 16, 19,
       24, 27, 32, 40, 45, 51 and 58 moved by five in each. A monitor at the
       mesh ports takes an agent as eligible in a cycle only when the
       interface specification makes it eligible whatever the delays inside
       the home: its last request seen 16 or more cycles earlier had
       more = 1, no request with more = 0 and no CreditReturn followed, and
       it holds fewer than four shared credits even if its CreditReturns and
       the CompAcks of its shared requests take 32 cycles to be taken.
       Between two grants to one agent, every agent eligible throughout,
       from 64 cycles before the first grant, must get a grant within 64
       cycles after the second, because a Credit can leave the port that
       long after the grant is made.
     - grants after the pool has been full
     - in the suite
   * - ``rand_small``, ``rand_large``, ``rand_long`` and reseeded runs
     - random mix of agent requests on small and large line sets, with mesh
       and memory back-pressure
     - request x state cross, chains of 2 or more, every snoop type
     - in the suite
   * - ``rnd_io_mix``, ``rnd_io_mix_201``, ``rnd_io_mix_301``,
       ``rnd_io_mix_302``, ``rnd_io_mix_1006``, ``rnd_io_mix_2016``
     - random I/O reads and full, partial and narrow writes from six IDs mixed
       with the 64 agents on 16 lines, with B, R and W pacing, on six seeds
     - I/O x agent on one line
     - in the suite
   * - ``rnd_io_atomic_mix`` and its reseeded runs
     - the random I/O mix with one agent command in ten an atomic, on the
       seeds of its rows in ``dv/tests/top.list``
     - I/O x atomic on one line
     - in the suite

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 24 46 20 10

   * - test
     - corner case
     - cover points
     - status
   * - ``dr06_wb_crossing_rs``, ``dr06_wb_crossing_ru``,
       ``dr06_wb_crossing_ro``
     - SnpFwdShared, SnpFwdUnique and SnpFwdOnce meeting the owner's
       write-back in flight, answered with wbb = 1
     - forward type x wbb, filter entry after the answer
     - in the suite
   * - ``dr06_wb_crossing_inv``
     - SnpCopy of an I/O read, SnpInv of I/O full and partial writes and
       SnpRecall of a victim recall meeting a write-back in flight, each also
       without the write-back. A mesh request sends SnpInv only to sharers,
       which cannot hold a write-back buffer, so SnpInv meets one only from
       the I/O port.
     - snoop type x wbb
     - in the suite
   * - ``wbb_every_snoop``
     - every snoop type that the home sends meeting the owner's WriteBack
       held in the mesh: SnpFwdShared, SnpFwdOnce, SnpFwdUnique, SnpCopy of
       an I/O read, SnpInv of I/O full and partial writes and SnpRecall of an
       atomic, a drain request and a victim recall. Each case checks the
       answer with wbb = 1, the requester's data or I/O response, memory, the
       WriteBack's Comp without data and the exact counts of events 0x0D,
       0x0F, 0x10, 0x14 and 0x20. Only the answers to SnpFwdShared,
       SnpFwdOnce and SnpCopy may add a second lookup. A later request then
       shows the entry left: SnpInv to the requester alone after SnpFwdShared,
       SnpFwdShared to the requester after SnpFwdUnique and no snoop after
       the others.
     - snoop type x wbb, second lookup or none
     - in the suite
   * - ``wb_on_coarse``
     - a WriteBack held in the mesh after its buffer answered a forward,
       reaching the home once two more ReadShared have made the line
       SharedCoarse, completes with Comp and no data
     - WriteBack on SharedCoarse
     - in the suite
   * - ``evict_read_one_rsp_credit``
     - the mesh gives the home one RSP credit at a time. Twelve agents hold a
       line in S and, in three rounds, each sends Evict and then ReadShared
       of it, so the Comps of the Evicts wait for the credit while their
       trackers take later requests. Every request must complete exactly
       once, each Comp and Credit must carry the rcred and grant that the
       reference model expects, and every agent must end with its reserved
       credit and no shared credit.
     - Comp held for a credit while its tracker is reused
     - in the suite
   * - ``read_behind_writeback``
     - an agent writes a line, writes it back and wants it again at once
       while the mesh holds the WriteBack flit back. No request for the line
       is sent before the WriteBack is answered, and the read returns the
       written value.
     - WriteBack flit delayed
     - in the suite
   * - ``group_bcast_ru``
     - a coarse invalidation whose groups cover the requester and agents
       without copies
     - requester inside a marked group, empty agents snooped
     - in the suite
   * - ``upgrade_invalidated``
     - an Upgrade whose copy a request ahead of it has invalidated, answered
       with CompData
     - Upgrade behind ReadUnique
     - in the suite
   * - ``b2b_finish_at_decision``
     - Evict, a WriteBack that finds its line gone and an error, each
       finishing at its decision, with a request of the same line or set 0 to
       7 cycles behind
     - every spacing
     - in the suite
   * - ``b2b_ack_with_snoop_response``
     - forwards whose owner's SnpResp is delayed 0 to 23 cycles, so it
       arrives before, with and after the requester's CompAck, with a third
       request of the line waiting
     - owner in E and in M, SnpFwdShared and SnpFwdUnique, every spacing
     - in the suite
   * - ``b2b_chain_dispatch``
     - chains of Evicts, reads and an error on one line, each dispatched as
       the one ahead finishes
     - chain of 8
     - in the suite
   * - ``b2b_tracker_reuse``
     - every tracker busy with slow reads while Evicts, errors and reads wait
       for dispatch, so freed trackers are taken at once
     - every tracker busy
     - in the suite
   * - ``atomic_wb_race``
     - an atomic and the owner's WriteBack of the line in both home orders
     - SnpRecall answered with wbb = 1, WriteBack ahead of the atomic
     - in the suite
   * - ``cc_io_partial_modified``
     - an I/O partial write to a line modified at an agent, merged under
       strobes, and to exclusive and coarse shared lines. Each result is read
       by an I/O read and an agent read issued after the B response, and the
       memory is compared only after that agent read has reached it.
     - owner in M, owner in E, sharers, owner with a write-back in flight
     - in the suite
   * - ``io_stalls``
     - BREADY and RREADY held low for 15,000 cycles with 24 I/O bursts in
       flight while the agents run random traffic on the same lines, then
       released at 10 percent
     - every I/O entry waiting on a response
     - in the suite
   * - ``io_order_same_line``
     - an I/O access and a mesh request offered 0 to 20 cycles apart, so that
       they reach the ports in one cycle and a few cycles apart in either
       order: a full write beside a ReadUnique, a partial write beside a
       ReadShared and a ReadOnce of a modified line, a read and a full write
       beside the owner's WriteBack, a read beside a ReadUnique and store, and
       a write or read beside a ReadUnique of the next line. Each outcome must
       be one that the two orders give, a reader of the older value must hold
       no copy after the write, and the line is read back after every B
     - eight pairs x offset of -1, 0 and +1 cycles between the ports
     - in the suite
   * - ``io_order_same_id``
     - four back-to-back writes of one AWID to a line and the next, full and
       partial, with the first line invalid, modified, exclusive or written
       back at the same time, beside a ReadUnique and a ReadShared. Every read
       returns the line after a prefix of the writes in AW order and no older
       than the last B before it, a read offered right after a B sees that
       write, and an agent that sees the write to the next line sees the
       earlier writes of the AWID on the first
     - line state x full or partial strobes
     - in the suite
   * - ``io_order_drain``
     - an I/O write live in the request buffer at START keeps WALK and DONE
       low until its snoop is answered, then I/O writes and reads of one AWID
       per line and unmasked ReadOnce requests run on the drained lines while
       the walk passes them, each read checked against the AW order, and the
       filter rows checked at DONE
     - I/O request live at START, I/O beside drain requests
     - in the suite
   * - ``io_order_recall``
     - an I/O write, an I/O read, a ReadUnique and a ReadShared or ReadOnce
       queued in three orders on a line whose victim recall is held. Nothing
       of the line is snooped or answered before the recall answer, and every
       read fits the order of the write
     - arrival order of the four requests
     - in the suite
   * - ``io_order_entries_full``
     - eight writes of eight AWIDs, and then eight reads, held in the request
       buffer by slow snoop answers while 48 agents stream reads. An AR, and
       then a write's snoop, must wait for the first answer, and the waits are
       printed
     - every I/O request-buffer entry held by writes, then by reads
     - in the suite
   * - ``rnd_io_order_full``, ``rnd_io_order_full_912``
     - 240 random I/O bursts from eight IDs with reads of lines held by slow
       owners keeping the I/O entries busy, beside the mesh stream. Every burst
       must complete, and the longest waits are printed, because the
       interface specification gives no bound for them
     - every I/O entry busy with the mesh at full rate
     - in the suite
   * - ``io_order_entry_turns``
     - four writes and four reads held by slow snoop answers free the eight
       I/O entries about 120 cycles apart while four more writes with all
       their data and four more reads wait, all of them to lines whose owners
       answer late, so that every waiter keeps the entry it takes. The
       waiting writes (seen by their snoops) and reads (seen by their AR
       handshakes) must take the freed entries in turn while both kinds wait
     - one entry free at a time, both kinds waiting
     - in the suite
   * - ``io_order_first_cycle``
     - an I/O write and two reads offered in the first cycle after reset and
       in the cycle after the first credit pulse, beside mesh requests of the
       same line sent on the first credit. No AW or AR is accepted before the
       cycle after the first credit pulse, and the outcomes fit either order
     - first cycle after reset, first cycle after initialization
     - in the suite
   * - ``io_order_latency``
     - the unloaded miss and forward latency of at most 7 cycles, measured
       with the I/O port idle after bursts on other lines. The latency with
       I/O bursts running on other lines is printed only, because the limit
       holds without other traffic
     - idle after I/O traffic, I/O busy on other lines
     - in the suite
   * - ``rnd_io_order_mix``, ``rnd_io_order_mix_910``,
       ``rnd_io_order_mix_911``
     - random agent traffic at full issue rate on eight lines with random I/O
       from few IDs, and four lines written by one AWID each and read by I/O
       reads and agent ReadOnce requests, each read checked against the AW
       order of its line
     - I/O x agent on one line, one writer per tracked line
     - in the suite
   * - ``data_writeback_read_shared``
     - a WriteBack from a modified owner and a ReadShared of the line from
       another agent, the read sent from 4 cycles before to 59 cycles after
       the WriteBack, so that it reaches the home in the cycle of the last
       WbData beat and in the cycles around it (fixed mesh, 64 spacings).
       The reader, a later reader and the memory must hold the written line.
       In this test and the other data-path tests the owner stores a line
       whose two beats differ, which the agent's own store does not give.
     - read before and after the WriteBack in home order, read in the cycle
       of the last data beat and the cycle after it
     - in the suite
   * - ``data_writeback_read_unique``
     - the same with ReadUnique, which takes the line in M from the
       write-back buffer when it comes first
     - as ``data_writeback_read_shared``
     - in the suite
   * - ``data_writeback_read_once``
     - the same with ReadOnce
     - as ``data_writeback_read_shared``
     - in the suite
   * - ``data_writeback_io_read``
     - the same with an I/O read, its AR handshake placed against the last
       WbData beat
     - as ``data_writeback_read_shared``
     - in the suite
   * - ``data_copy_home_io_partial``
     - a ReadShared forwarded by a modified owner, which sends its copy to
       the home, and an I/O partial write of the line issued from 4 cycles
       before to 59 cycles after it, with strobes at the beat boundary,
       single bytes, alternating bytes and sparse masks. The merged line
       must reach a later I/O read, a later reader and memory.
     - write before and after the forward in home order, last W beat in the
       cycle of the last SnpData beat and the cycle after it
     - in the suite
   * - ``data_copy_home_next_reader``
     - a ReadShared forwarded with the copy to home, followed at 64 spacings
       by a ReadShared, a ReadUnique or a ReadOnce of another agent, which
       must read the owner's line, as must a later reader and memory
     - each request in the cycle of the last SnpData beat and the cycle
       after it
     - in the suite
   * - ``data_copy_home_io_read``
     - the same with an I/O read as the second access
     - AR in the cycle of the last SnpData beat and the cycle after it
     - in the suite
   * - ``data_io_partial_strobes``
     - I/O partial writes to lines modified at agents, with the strobes of
       ``data_copy_home_io_partial``, all-zero strobes and all-one strobes,
       one at a time and eight at once from eight IDs, with the mesh fixed
       and reordering. Each merged line is read by an I/O read after B, by
       an agent and from memory.
     - strobe pattern x one or eight writes in flight
     - in the suite
   * - ``data_back_to_back_lines``
     - sixteen modified lines sent to the home in one burst: sixteen
       WriteBacks at once, and rounds that mix WriteBacks, forwards with the
       copy to home, I/O partial writes and I/O reads answered by SnpCopy.
       The test requires two data flits in consecutive cycles at the home.
     - back-to-back data flits of different transactions
     - in the suite
   * - ``data_interleaved_beats``
     - the same with the mesh reordering flits, so that beats of different
       lines interleave and beat 1 arrives first. The test requires both.
     - interleaved beats, beat 1 first
     - in the suite
   * - ``data_atomic_writeback_same_line``
     - an atomic and the owner's WriteBack of its line at 64 spacings, every
       operation, both sizes and offsets in both beats, with the AtomicData
       held 0 to 3 cycles. The old value, memory and a later reader are
       compared with the test's own computation of the operation.
     - AtomicData within one cycle of the dirty line's last beat
     - in the suite
   * - ``data_atomic_writeback_other_lines``
     - eight atomics (half on modified lines) and eight WriteBacks of other
       lines launched together for eight rounds, with the AtomicData held 0
       to 5 cycles
     - AtomicData next to a flit of line data
     - in the suite
   * - ``data_atomic_operand_late``
     - an atomic on a line at home whose AtomicData is held 0 to 63 cycles
       against a memory read of 30 cycles, and an atomic on a modified line
       with the AtomicData or the owner's answer held up to 32 cycles
     - AtomicData after the last memory beat, before and after the dirty
       line's last beat
     - in the suite
   * - ``data_io_read_snoop_copy``
     - I/O reads of modified lines with the owner answering SnpCopy after 0
       to 31 cycles and read again after a second store, of exclusive lines,
       and eight reads at once whose SnpData beats interleave
     - owner in M and in E, eight SnpData lines interleaved
     - in the suite
   * - ``data_buffer_full``
     - with the memory stalled for 1,500 cycles, 32 WriteBacks, 8 forwards
       with the copy to home, 8 I/O partial writes of modified lines and 8
       ReadUnique misses are launched together, 56 lines of data for the 32
       lines of the data buffer, and then the memory is released. Every line
       is read back by an agent, through I/O after the partial writes and
       from memory. Three rounds, the last two with the mesh reordering.
     - more lines of data in flight than the data buffer holds
     - in the suite
   * - ``data_random_dense``, ``data_random_dense_937``,
       ``data_random_dense_938``
     - random agent traffic with 85 percent stores and 8 percent atomics on
       12 lines, a mesh of 1 to 3 cycles and 240 I/O bursts on the same
       lines (whole-line and narrow reads, partial and full writes), on
       three seeds
     - data flits back to back at the home
     - in the suite
   * - ``sf_victim_b2b``
     - a set holding modified, exclusive, one-pointer, two-pointer and coarse
       lines, then 2 to 7 requests sent in one cycle, so that they reach
       ``s_req`` in consecutive cycles and every miss of the burst needs a
       victim. The test predicts each victim with its own model of the
       replacement rule, in which the ways taken earlier in the burst are
       busy, and checks the SnpRecall of each victim to exactly its holders,
       the recalled dirty line in memory, no memory write for a clean victim,
       the ways of the set through the back door and the victim count of
       event 0x11. A burst is first predicted in acceptance order and then in
       every other lookup order, because the order of lookups for different
       lines is free.
     - burst of 2 to 7, ReadOnce hit inside a burst, tree steered to a single
       holder
     - in the suite, both sizes
   * - ``sf_victim_bypass``
     - back-to-back lookups of one set where the first changes what the
       second chooses from: a set with one Invalid way and misses 0 to 3
       cycles apart, a set with one single-holder way, a ReadOnce hit that
       turns the tree one or two cycles ahead of a miss, and an Evict that
       empties a unique way or narrows a two-pointer way 0 to 4 cycles
       ahead of two misses. An Evict ends soon after its lookup, so its way
       can be in use for some of the later lookups and free for the others,
       and the test accepts every such split.
     - Invalid, single-holder and tree bypass, Evict 0 to 4 cycles ahead
     - in the suite, both sizes
   * - ``sf_victim_low_bits``
     - bursts of 4 to 6 misses spread over sets whose indices share their four
       low bits (the same bank at full size), each set predicted on its own
     - two, three and four sets in one burst
     - in the suite, both sizes
   * - ``sf_victim_all_busy``
     - every way of a full set held by 14 ReadOnce reads of memory and two
       forwards of different length, with two misses waiting. The older
       waiter must take the way of the forward that ends first and recall
       its line from both holders, the other waiter the second way, and
       neither may read memory before its way is free. The test is not in
       ``dv/tests/top_layout.list``, because its 18 requests need more than
       the 16 trackers of the layout size.
     - forward ending first in way 14 and in way 15
     - in the suite
   * - ``sf_victim_random``
     - 30 random rounds over three sets sharing their low bits, with random
       forms, ReadOnce and ReadShared hits, Evicts and WriteBacks between
       bursts, and bursts of up to six misses, ReadOnce hits and Evicts
       0 to 2 cycles apart, each checked as in ``sf_victim_b2b``. Where a
       miss is followed in the tried order by a hit of a line of its set
       that was valid before the burst, and the hit reached ``s_req`` 1 to 5
       cycles after the miss, the hit may have been one cycle behind the
       miss in the filter pipeline, because a lookup held in F0 reads at the
       latest in the fifth cycle after it was taken. The order is then also
       tried with the miss choosing by the tree as it was before the hit
       among the eligible ways other than the hit's way. No other lookup
       leaves out the way of another. The same check runs in every test of
       this group that sends bursts.
     - every victim class under random spacing, miss with a hit of its set
       one cycle behind
     - in the suite, both sizes
   * - ``sf_drain_groups``
     - a drain of cluster 5 over four sets of pointer, two-pointer, coarse and
       unique entries of that cluster and of its neighbours (agents 19 and
       24), with no other traffic. Exactly one drain request per entry naming
       the cluster, one SnpRecall to each masked holder and none for the
       other entries. Then a drain of clusters 0, 5, 8 and 9 whose mask is
       written while unmasked agents miss in the same full sets and the
       masked agents evict and write back some of their lines as the walk
       runs. Every masked holder is snooped once, by the drain or by a victim
       recall, no drain request snoops a line without a masked holder, event
       0x20 lies between the lines drained and the entries named at START,
       and every filter row matches the model.
     - one and four clusters, victim recalls and removals in the walked sets
     - in the suite, both sizes
   * - ``sf_drain_first_cycle``
     - DRAIN_MASK written during initialization, a START that completes at
       edge 254 ignored and one that completes at edge 258, after the first
       credit pulse, taken. Agents around cluster 5 fill twelve sets from the
       first credit while the walk runs, and event 0x20 must stay at zero.
       The copy requests of the cluster get Comp with err = 1. A second drain
       of the same entries with the cluster added finds each of them once.
     - first START after initialization, walk with no masked entry
     - in the suite, both sizes
   * - ``sf_drain_random``
     - three drains of one to three random clusters over four sets of random
       holders each, with misses and removals during the walk, checked as
       the second drain of ``sf_drain_groups``
     - random masks and entry forms
     - in the suite, both sizes
   * - ``sf_victim_evict_class``
     - an Evict that leaves its way Invalid and one that leaves a single
       pointer, each 1, 2 and 3 cycles at ``s_req`` ahead of a miss, in sets
       with no other Invalid or single-holder way and the tree turned away
       from the Evict's way. Both Evicts must get their Comp equally late, so
       their ways are in use for the same lookups, and the miss must take the
       single-holder way whenever it takes the Invalid one and pass over
       both otherwise.
     - Evict 1, 2 and 3 cycles ahead, way emptied or narrowed
     - in the suite, both sizes, passing

Synchronization words
---------------------

The tests below check the Sync operations through the agents, the reference
model, the scoreboard and the invariant checker described under Testbench.
Every sync word in them is written empty into the memory model before the
first request, and every SyncWrite carries its own value, so every test sets
``sb_sync_account``. The expected values
of the directed tests are computed in the test from the word operations of the
interface specification, and those of the random tests come from the reference
model.

.. list-table::
   :header-rows: 1
   :widths: 24 46 20 10

   * - test
     - case
     - cover points
     - status
   * - ``sync_prod_cons``
     - the 64 agents read, take, write and clear four sync words on three
       lines of six among random reads, stores, write-backs, evictions and
       atomics of the same lines, with mesh reordering and 10% back-pressure.
       The reads still deferred when the random traffic ends are filled by
       SyncWrites, and every write must be taken once, fill its word or have
       been cleared.
     - the four operations, deferral, value
     - in the suite, both sizes
   * - ``sync_prod_cons_hot``
     - the same on three words of two lines with 25% back-pressure and two
       operations in five a Sync operation
     - the four operations, deferral, value
     - in the suite
   * - ``sync_waiters_63``
     - 63 agents defer one at a time on one word, a take every ninth, and one
       agent fills the word one write at a time. Each write must resume the
       reads in list order up to and including the first take, leave the
       reads behind it waiting and, after the last take, fill the word. A take
       then empties the word, and a second write to a full word is refused.
     - walk of two or more, take in mid-list, list of 63
     - in the suite, both sizes
   * - ``sync_resume_overtake``
     - the mesh holds the responses to a reader, so the resume of its deferred
       read reaches it ahead of the Comp of the deferral, once alone and once
       for four reads resumed by one write. A take of a full word with its
       Comp held gets its value first and completes.
     - resume ahead of its Comp
     - in the suite, both sizes
   * - ``sync_word_index``
     - lists of five reads with takes second and fourth on all eight words of
       one line, built one list position at a time and served by three rounds
       of eight concurrent writes, after which every word holds its own last
       value. A word of a second line is deferred on and written while
       another agent reads the line unique and stores to it, so both word
       operations work on the recalled modified line, and the stores keep the
       word.
     - every word index, two lists in one line
     - in the suite, both sizes
   * - ``sync_sweep_mix``
     - the four operations on five words of three lines among random
       reads, stores, write-backs, evictions, atomics and I/O writes of
       eight lines, with 15% back-pressure, responses held back from three
       agents at a time and three drains of clusters with deferred reads in
       mid-traffic, each raced by SyncWrites to the words the masked agents
       wait on. No list error may be logged.
     - cancel against a walk, resume ahead of its Comp
     - in the suite, full size, seeds 7302 and 7309 known issues
   * - ``sync_sweep_mem_err``
     - the same with 20% back-pressure, no I/O reads and two more words on
       a line that only Sync operations read, whose next memory read fails
       on one beat every 200 to 800 cycles and at half of the drain
       STARTs. Reads left on lists that a failed cancel read stranded are
       cancelled by a drain of every cluster at the end.
     - failed read x operation, cause 5, stranded list
     - in the suite, full size

Random sweep
~~~~~~~~~~~~

The two ``sync_sweep`` tests follow every Sync operation at the home's ports
in a monitor of their own, next to the agent models and the invariant
checker. At the end of the test every Sync operation must have exactly one
Comp. Every sync read whose Comp has err = 0 must have exactly one value, so a
deferred read is resumed (err = 0) or cancelled (err = 1) exactly once. Every
value with err = 0 must carry the operand of one SyncWrite of the same word
whose Comp had err = 0, taken from the AtomicData that answered its SendData,
and no two SyncTakes may receive the same value. The SyncWrites that the test
adds once the random traffic has ended must leave no read deferred on a sound
list, and ``sync_sweep_mix`` also requires SYNC_ERR_LOG to read zero.

Before each START the agents stop drawing Sync operations and the I/O master
pauses until no Sync operation or I/O burst is open, so the cancels find
settled lists. The agents' reads, stores, write-backs, evictions and atomics go
on over every line of the footprint during the drain, and only the racing
SyncWrites add Sync operations until STOP. The masked agents finish their open
requests before STOP, because the reference model does not follow a request
that the drain refused across STOP. The I/O master leaves the lines with sync
words alone from START to STOP (see Limits). Outside a drain the I/O reads of
``sync_sweep_mix`` reach every line of the footprint.

Both tests were run at full size on the binary of ``make test-top-build``,
with the plusargs of ``scripts/top_tests.sh``, on seeds 966, 967 and 970 to
974. ``sync_sweep_mix`` passed on all seven seeds in 33 s to 44 s of wall time
each, with fourteen runs sharing the machine. ``sync_sweep_mem_err`` passed on
six seeds in 43 s to 46 s and failed on seed 972 with a reference model error,
which was traced to the model. On that seed the third drain (clusters 0x2810)
found the read of agent 55 deferred on word 4 of line 0x00010125ec and entered
its sync cancel. A SyncWrite of that word ahead of the cancel in home order
resumed the read in cycle 37722, so the cancel had no effect. It ran in cycle
38872 on the line, then Invalid, and its memory read under HID 1 was its only
output. The model gave that read to the ReadUnique of agent 26 waiting next on
the line, which then ran under the same HID and made its own read in cycle
38979, reported by the model as not owed. The interface specification allows
this order (Cancel, and a sync cancel meeting a resume walk under Ordering), so
the model was changed as described under Limits and seed 972 now
passes. It stays in ``dv/tests/top.list`` as a row of its own. The layout-size
runs were not made.

After that change both tests were run on seeds 7301 to 7315, on the binary of
``make test-top-build`` built from commit 08594df, with the plusargs of
``scripts/top_tests.sh`` and two runs at a time. Seeds 966, 967 and 972 passed
again. ``sync_sweep_mem_err`` passed on 13 of the 15 new seeds and
``sync_sweep_mix`` on 9. Each of the other eight runs ended with one testbench
error, the tests' requirement of at least one cancelled read, and with no
model, scoreboard or assertion error. On those seeds no drain found a deferred
read of a masked agent, or racing SyncWrites resumed every such read first, so
no cancel took effect. The drain masks are drawn from the agents with reads
deferred at START, and each word that a masked agent waits on is raced by a
SyncWrite with a chance of one half, so the stimulus does not reach a cancel
with effect on every seed. The eight
seeds run as rows of their own in ``dv/tests/top.list``. On the RTL of commit
4fdca93 six of them pass in ``make test-top`` and ``make coverage``, and only
``sync_sweep_mix`` seeds 7302 and 7309 still fail that requirement and are
listed in ``dv/tests/known_issues.txt``. Seed 7309 passes after the model
change of the next paragraph and has left that list.

A later sweep on the RTL of commit c134883 ran the tests that draw their
stimulus from the seed on new seeds from 20001 upwards, 400 runs in all with
35 each of ``sync_sweep_mix`` and ``sync_sweep_mem_err``, two at a time with
the plusargs of ``scripts/top_tests.sh``. Six of those runs first failed
on model errors from two faults of the model, both shown by the interface specification and
mended: a grant counted against the pool while a masked agent's copy request
could still be refused (Request credits), and a cancel without effect whose
memory read went to the next request of the line under another HID. After
the mend every run passed except nine, which are rows of their own in
``dv/tests/top.list``. Seven seeds of the two sync sweeps fail only the
requirement of a cancelled read, as above, and are listed in
``dv/tests/known_issues.txt``. On ``sf_victim_random`` seeds 20002 and 20003
a miss leaves out the way of a hit of its set one cycle behind it, which the
Replacement rule allows and the test accepts (Corner cases), and both pass.
``sf_victim_random`` also passed on seeds 20001 to 20048 and 945, and the
other tests of its group on their list seeds, on the binary of
``make test-top-build`` with that check, two at a time with the plusargs of
``scripts/top_tests.sh``. In those 49 runs ten misses left out the way of a
hit, each hit accepted one cycle after its miss.

``sync_prod_cons`` and ``sync_prod_cons_hot`` passed on seeds 7101 to 7120
each (40 runs), with the plusargs of ``scripts/top_tests.sh``, on a binary of
``make test-top-build`` built from commit c4b4ec0 with these tests added.

Required cases
~~~~~~~~~~~~~~

The cases below must be reached by the top-level sync tests. Each is done by
the tests named beside it, in the steps given, as read from the test code.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - case
     - test
     - how
   * - producers and consumers across 64 agents on a few words, with ordinary
       traffic on the same lines, mesh reordering and back-pressure
     - ``sync_prod_cons``, ``sync_prod_cons_hot``
     - every agent runs random traffic with Sync operations on four words of
       three lines (three words of two lines), among reads, stores,
       write-backs, evictions and atomics of the same lines. The mesh draws a
       random latency for each flit, so flits overtake each other, and the
       mesh and memory apply 10% (25%) back-pressure.
   * - 63 waiters on one word, reads and takes, filled one write at a time
     - ``sync_waiters_63``
     - agents 1 to 63 defer in agent order with a take at agents 4, 13, 22,
       31, 40, 49 and 58. Each of the eight writes must resume its reads in
       list order up to and including the next take, and no read behind it.
   * - a resume that overtakes the Comp of its deferral
     - ``sync_resume_overtake``, ``sync_cancel_overtake``
     - ``rsp_hold`` keeps the Comp in the mesh, and the value must reach the
       agent first, for one read and for four reads of one walk. The second
       test does the same for the CompData of a cancel.
   * - every operation on a line held modified with the other words changed
     - ``sync_dirty_line``
     - the owner stores a line whose every word differs, then each operation
       and outcome runs on it, with exactly one write, no memory read and
       only the sync word changed
   * - every error outcome of every operation, with the agent's completion
       check
     - ``sync_err_outcomes``, ``sync_dirty_line``
     - request errors, refusals and failed memory reads, each checked both at
       the home's ports (``sync_err_expect_ports``) and in the agent's own
       result (``sync_err_expect_result``)
   * - sync words at each of the eight word indices, takes in mid-list
     - ``sync_word_index``, ``sync_dirty_line``
     - lists of five with takes second and fourth on words 0 to 7 of one line.
       ``sync_dirty_line`` places its cases on word indices 0 to 7.
   * - a stale word after a reset, with a live list on another word
     - ``sync_reset_stale_word``, ``sync_stale_word``
     - lists built by deferrals and left by a reset, next to a list built
       after it by agents of the stale lists. ``sync_stale_word`` starts from
       lists written into memory before the first request.
   * - reset, SyncClear of a stale word, deferral and resume
     - ``sync_reset_clear``
     - SyncClear of a word whose head entry is not valid and of one whose head
       waits on another word, then a deferral to the cleared word and its
       resume
   * - a list corrupted by an ordinary store and by an I/O write, with the
       error log, the interrupt and no hang
     - ``sync_corrupt_list``
     - SYNC_ERR_LOG and its address registers, INT_STATUS.SYNC_ERR and
       ``irq`` at the port after each stopped walk. The SyncWrite completes,
       and a drain cancels the stranded reads within its limit.
   * - a drain with deferred reads of masked agents in mid-traffic
     - ``sync_drain_deferred``
     - START while 40 unmasked agents run random traffic, with masked reads at
       the head, middle and tail of lists and alone
   * - a cancel meeting a walk on the same word
     - ``sync_cancel_walk_race``
     - START against a SyncWrite at 16 spacings, both home orders required
   * - a cancel on a corrupted list, and one whose memory read fails
     - ``sync_corrupt_list``, ``sync_cancel_errors``
     - cause 4 on a word filled by a stopped walk and on a word zeroed by an
       I/O write, and cause 5 with cause 8 in PERR_LOG
   * - a failed memory read for each operation
     - ``sync_err_outcomes``, ``sync_cancel_errors``
     - SyncRead of a full and of an empty word, SyncTake, SyncWrite and
       SyncClear of a full word, and the cancel of a drain. A SyncTake of an
       empty word with a failed read is not run.
   * - a reset in mid-walk, and a sync operation in the first cycle after
       reset
     - ``sync_reset_mid_walk``
     - reset after the first value of a 30-entry walk, then one request of
       each operation in the first cycle that has a credit

Every sync test of ``dv/tests/top.list`` was run on its list seed on the
binaries of ``make test-top-build`` and ``make test-top-layout-build`` built
from commit 202b4fb, with the plusargs of ``scripts/top_tests.sh``. All 18
passed at both sizes, including the six that ``dv/tests/top_layout.list``
leaves out. ``sync_prod_cons`` and ``sync_prod_cons_hot`` were also run at the
full size on seeds 7201 to 7205, outside the lists, and the 10 runs passed
with 54 to 72 and 142 to 184 deferrals in their random phases.

Design review cases
-------------------

Each finding of the design review has a covering test, named in the design
review table.

.. list-table::
   :header-rows: 1
   :widths: 26 44 20 10

   * - test
     - case
     - cover points
     - status
   * - ``dr01_victim_in_flight``
     - a line chosen as victim while a request for it passes the line compare
     - recall match at lookup, request 1, 3 and 12 cycles behind
     - in the suite
   * - ``dr02_all_trackers_same_line``
     - all trackers busy with arrivals for one line
     - chain of 64, dispatch queue full
     - in the suite
   * - ``dr02_recall_chain``
     - requests chained on a line under recall are dispatched in order
     - head blocked on recall, chain of 6 mixed requests
     - in the suite
   * - ``dr04_all_ways_busy``
     - a victim needed while every way of the set is busy
     - 16 busy ways, wake-up during a failed attempt
     - in the suite
   * - ``dr04_recall_entries_busy``
     - a miss that waits for any recall entry while all eight are busy
     - every recall entry busy
     - in the suite
   * - ``dr04_wait_recall_line``
     - a request that waits for its own line's recall
     - line match at F2, request 0 to 11 cycles behind the miss
     - in the suite
   * - ``dr05_rand_few_sets``, ``dr05_rand_few_sets_103``
     - random traffic concentrated on a few sets, on two seeds
     - same-set accesses at spacings 1 to 4
     - in the suite
   * - ``drain_copy_error``
     - a copy request from a masked agent after START gets Comp err = 1,
       while WriteBack and Evict are served
     - copy request after START
     - in the suite
   * - ``dr07_drain_masked_traffic``
     - drain while the masked clusters still issue reads, write-backs and
       evicts among random traffic of every agent
     - copy request before and after START
     - in the suite
   * - ``dr12_io_crossed_writes``
     - two I/O IDs write the same two lines in opposite orders
     - both orders, full and partial writes, lines modified in agents
     - in the suite
   * - ``dr13_wbb_surrender``
     - a second snoop meets a surrendered write-back buffer
     - later snoop from a coarse broadcast
     - in the suite
   * - ``dr15_io_write_data_late``
     - I/O write data arrives late while the data buffer is loaded
     - 8 set-aside lines in use, 12 writes from four IDs
     - in the suite
   * - ``dr16_wait_cause_change``
     - three way waiters of a set with every way busy find every recall
       entry busy when the ways free, while a miss of another set with free
       ways completes without waiting behind them
     - next-oldest woken, served oldest first, way and recall-entry wait
       events counted
     - in the suite
   * - ``dr17_idle_credit_return``
     - idle agents return shared credits, then a drain under traffic that
       keeps the pool in use
     - pool empty then refilled, drain requests entered
     - in the suite
   * - ``dr18_can_allocate``
     - a miss with one candidate way and a younger request for that way's
       line 0 to 7 cycles behind, in eight sets
     - younger access in F0, in F1, recalled or hit
     - in the suite

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 26 44 20 10

   * - test
     - case
     - cover points
     - status
   * - ``dr08_reset_mid_traffic``
     - rst_n asserted with requests, snoops and memory reads in flight, then
       normal traffic with fresh data
     - reset during every channel's transfer
     - in the suite
   * - ``dr08_reset_first_cycle``
     - mesh requests waiting through reset, sent on the first inbound credit,
       and a line held before reset that reads as Invalid
     - first credited cycle after initialization
     - in the suite
   * - ``dr08_io_first_cycle``
     - an I/O access offered from the first cycle after reset sees no ready
       until initialization has ended
     - first cycle after reset, first cycle after initialization
     - in the suite
   * - ``io_reset_mid_traffic``, ``io_reset_mid_traffic_302``,
       ``io_reset_mid_traffic_1209``
     - rst_n asserted with I/O reads and writes and agent traffic in flight,
       an I/O read offered in the first cycle after reset, then fresh I/O and
       agent traffic, on three seeds
     - reset during W beats, B and R stalls
     - in the suite
   * - ``atomic_reset``
     - rst_n asserted while atomics of random traffic are in flight, then
       random traffic with atomics
     - reset after AtomicData has reached the home
     - in the suite
   * - ``rst_apb``
     - register reset values after a reset in mid-traffic with a drain and the
       scrub running, read during initialization, START ignored before
       INIT_DONE, SCRUB_CTRL.ENABLE written during initialization kept and
       the scrub running after it, ECC_INJ.ARM written during initialization
       kept until the first allocation, and a cycle counter started during
       initialization
     - START during initialization
     - in the suite
   * - ``reset_idle_pulse``
     - an idle slice with cached lines, a logged error and set registers
       taken through a reset of one cycle. A CONFIG read is offered in the
       first cycle after it, and the registers read their reset values during
       initialization. INT_MASK, ECC_INJ.ARM and event selects written then
       keep their effect, and lines held before the reset look up as Invalid.
     - reset of one cycle, APB read in the first cycle
     - in the suite
   * - ``reset_during_init``
     - resets sampled at edge 100 of the walk, at edge 257 where the credits
       would rise and together with the first request flit, each restarting
       the walk, then requests sent on the first credit
     - reset at every stage of initialization
     - in the suite
   * - ``reset_pulse_mid_traffic``
     - a reset of one cycle with agent, I/O and memory traffic and the scrub
       in flight, an I/O read and an INT_MASK write offered in the first cycle
       after it, then fresh traffic
     - reset of one cycle in mid-traffic
     - in the suite
   * - ``scrub_enable_in_init``
     - SCRUB_CTRL.ENABLE written in the first cycle after reset reads back as
       written, the scrub makes no progress before INIT_DONE, and a whole
       pass follows. SCRUB_STATUS is read back to back, and the first read
       whose setup phase is sampled at edge 277 or later must show progress,
       because the first scrub read is due in the cycle that starts at edge
       255, starts within the background-read bound of 20 cycles and moves
       SET in the cycle after
     - ENABLE before INIT_DONE
     - in the suite
   * - ``reset_at_dat_in``, ``reset_at_snoop_out``, ``reset_at_mem_read``
     - random agent traffic, and a reset from the edge after the one that
       samples a data flit entering the home, a snoop flit leaving it or an
       AR on the memory port. Two requests, an I/O read and a CONFIG read
       are offered in the first cycle after the reset, the first request must
       reach the home in the cycle after the first credit pulse (edge 258),
       and every line of the traffic then reads as Invalid with the memory's
       data.
     - reset meeting a data flit, a snoop flit and an AR
     - in the suite
   * - ``reset_at_io_w``, ``reset_at_io_b_stall``, ``reset_at_io_r_stall``
     - the same around I/O writes and reads among agent traffic, with W beats
       paused at random, BREADY held low or RREADY held low
     - reset meeting a W beat, a B response and R data waiting on their ready
     - in the suite
   * - ``atomic_reset_one_edge``
     - Atomic ADD to an Invalid line, then rst_n sampled low at exactly one
       edge, 8 to 23 edges after the edge that sampled the request flit, one
       reset for each distance. After each reset the first inbound credit must
       come at edge 258, the line must read as memory holds it, and atomics on
       it and on another line must return their old values. Random traffic
       with atomics follows the last reset.
     - reset of one edge behind an atomic
     - in the suite
   * - ``reset_one_edge_held``
     - resets of one edge while an Evict's Comp waits for an RSP credit that
       the mesh holds back, while a sync read is deferred, while the Comp of
       a deferral waits for a credit, and 8, 12, 16 and 20 edges after the
       request of a SyncWrite to an empty word. After each reset the line
       must read as Invalid, SyncClear must set the word to zero, the
       agent's next sync read must be deferred and resumed, and a new
       SyncWrite must fill the word.
     - reset of one edge with a Comp held, a read deferred or a SyncWrite
       waiting for its value
     - in the suite

``rst_apb``, the four tests after it, the ``reset_at_*`` tests,
``atomic_reset_one_edge`` and ``reset_one_edge_held`` check every valid,
ready and credit output, ``irq`` and PREADY in the cycle after every edge
that samples ``rst_n`` low, the last one included, so a reset of one cycle
is checked too. PREADY is not checked in the
setup phase of a transfer. Every CONFIG read is checked against the edge that
sampled its setup phase, which must be edge 256 or later for INIT_DONE to read
1.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 26 44 20 10

   * - test
     - case
     - cover points
     - status
   * - ``err_opcode``, ``err_slice``
     - unknown opcodes and wrong-slice requests, each with Comp err = 1 and
       no state change
     - opcode and slice causes
     - in the suite
   * - ``err_request``
     - aop 7 and misaligned atomics, logs and interrupt for every request
       error with every PERR_LOG field, the cause order of requests with two
       errors, the error completions counted, and the tracker allocations and
       lookups of those requests counted
     - every cause x reserved or shared credit
     - in the suite
   * - ``atomic_err_request``
     - misaligned atomics of both sizes and aop 7, with Comp err = 1, no
       SendData, no snoop and no change, and PERR_LOG for the misaligned,
       aop 7, combined and wrong-slice causes
     - cause 3, cause 1, cause 1 over 3, cause 2 over 3
     - in the suite
   * - ``atomic_err_mem``
     - memory read error on an atomic, CompData err = 1, memory unchanged,
       holders recalled, MEM_ERR logged
     - line shared, line Invalid
     - in the suite
   * - ``atomic_read_fail_late_data``
     - atomic on an Invalid line whose memory read fails at least 300 cycles
       before its AtomicData arrives (mesh latency 300, memory latency 20).
       CompData follows AtomicData with err = 1 and a zero data field, memory
       is not written, and a later ReadShared and atomic see the old value.
       An atomic on a line held in M reads no memory and uses the dirty line.
     - failed read with no holder, dirty holder
     - in the suite
   * - ``atomic_late_snoop_answers``
     - atomic on a line held clean by several agents that answer their
       SnpRecalls late. The memory read starts only after the last SnpResp,
       also where an agent without a copy answers last, and with a dirty
       owner answering late no memory read is made.
     - clean holders, non-holder last, dirty owner last
     - in the suite
   * - ``atomic_late_data_other_line``
     - one agent holds its AtomicData 400 cycles after SendData while another
       agent's atomic on another line completes, with its memory write and
       CompData, before that AtomicData arrives
     - good read
     - in the suite
   * - ``atomic_late_data_fail_other_line``
     - as ``atomic_late_data_other_line`` with the held atomic's memory read
       failing, and its CompData after its AtomicData with err = 1 and zero
       data
     - failed read
     - in the suite
   * - ``atomic_read_err_order``
     - agents 27 down to 20 send Atomic ADD (64 bits, offset 8) to eight
       Invalid lines, so that the requests reach the home in consecutive
       cycles, with a fixed mesh latency of 10 cycles, memory latency 20 to
       60 and AtomicData sent at once. The memory read of agent 20's atomic,
       the last one, fails on both beats, and because only four atomics hold
       an operand slot at a time, the read can fail before its SendData
       leaves. Its CompData must follow its AtomicData and carry the HID of
       its SendData, err = 1 and a zero data field, memory must keep the
       line, and the other seven atomics must return their old values. Eight
       rounds.
     - failed read among atomics waiting for their operands
     - in the suite
   * - ``lookup_count_wbb``
     - exact counts of events 0x0D, 0x0F, 0x10 and 0x14 where owners answer
       SnpFwdShared, SnpFwdOnce and SnpCopy from their write-back buffers,
       against the same snoops answered from the cache
     - each of the three snoops, both answers
     - in the suite
   * - ``err_io_perr_fields``
     - every PERR_LOG field and PERR_ADDR_HI for cause 7 bursts from nonzero
       AXI IDs with high address bits set, under other traffic
     - write and read bursts
     - in the suite
   * - ``err_protocol``
     - unexpected response and data flits dropped, logged and raising
       PROTO_ERR, with traffic continuing. A burst of 48 stray flits checks
       that no link credit is lost, and the protocol errors are counted.
       Strays for the HID of a finished I/O write are sent one at a time.
     - every cause
     - in the suite
   * - ``err_protocol_hid``
     - every response opcode that is dropped (SnpResp and CompAck for a HID
       that waits for none, Comp, SendData, Credit and the reserved opcodes 3
       and 7) and every data opcode, each with HIDs 0, 5, the last tracker, a
       recall entry, 100 and 127 from several agents. PERR_LOG must read
       exactly cause 5 or 6 with the node and the 7-bit hid of the flit, and
       the address registers zero. Every drop is counted by event 0x1D.
     - every opcode x HID range
     - in the suite
   * - ``err_io``
     - FIXED bursts, beats wider than 32 bytes, line-crossing bursts, WRAP
       bursts of an illegal length, alignment or region size, and wrong-slice
       I/O accesses answered with SLVERR, with every W beat accepted and
       dropped, zero read data, and good bursts of the same IDs answered in
       order around them. IO_ERR and PERR_LOG name the first bad burst, and a
       failed memory read answers every beat of an I/O read with SLVERR.
     - read and write x each cause
     - in the suite
   * - ``err_axi_read``
     - AXI read error on an agent fill, CompData err = 1
     - read error on a fill
     - in the suite
   * - ``read_unique_beat_err``
     - ReadUnique of a line held in SharedPtr by two other agents, of a line
       held in a coarse vector and of a line in SharedPtr by one of its two
       sharers, whose memory read returns beat 0 with OKAY and beat 1 with
       SLVERR. Beat 0 must carry err = 0 and the memory's data, and beat 1
       err = 1.
     - good beat before a failed one, sharers invalidated
     - in the suite
   * - ``mem_beat_err_paths``
     - the same beat errors on ReadShared of an Invalid line and of a line in
       SharedPtr, ReadUnique and ReadOnce of an Invalid line, ReadOnce of a
       shared line, and atomics on an Invalid and a shared line. A
       ReadShared whose beat 0 fails must carry err = 1 on both beats, and
       the atomics must return CompData with err = 1 and zero data and leave
       memory unchanged.
     - good beat before a failed one on every other read path
     - in the suite
   * - ``err_mem``
     - AXI read errors on I/O reads and atomics, and AXI write errors of a
       WriteBack, an I/O write, a forwarded dirty line and a victim recall.
       PERR_LOG names the AXI ID of the first failed response as its HID,
       with agent 0 and the line of the access.
     - each remaining error path
     - in the suite
   * - ``ecc_inject``
     - single and double errors injected through ECC_INJ at the top level,
       correction, counts and last-error log
     - one single and one double error
     - in the suite
   * - ``err_ecc``
     - every check bit injected, fatal interrupt and traffic after a double
       error, and an injection left armed by a lookup that allocates nothing
     - every check bit, double error
     - in the suite
   * - ``ecc_inj_rearm``
     - ECC_INJ armed with a single-bit mask ahead of a stream of 12
       allocating lookups 3 cycles apart, and written again with ARM = 1 and
       a double-bit mask at 40 offsets at full size and 21 at the layout size,
       one cycle apart, that span the cycle of the first injection, each
       stream in a filter set of its own. ECC_INJ is read until ARM clears, and each
       entry is then read again by its holder's Evict. ECC_COUNT and
       ECC_LAST must show one injection for every arm. The second write
       either replaces the mask before the first injection or, from the
       cycle of the first injection on, injects into a later entry of the
       stream. ARM must read 1 up to the cycle after the first injection and
       0 from the next when the mask was replaced, and 1 up to two cycles
       after a write that arms a second injection.
     - second write before, in and after the cycle of the first injection
     - in the suite
   * - ``ecc_inj_disarm_race``
     - ECC_INJ armed ahead of a stream of 6 allocating lookups 3 cycles
       apart and read back to back in two runs one cycle apart, so every
       cycle of the stream is the setup phase of a read. The cycle of the
       injection is found from the ARM = 1 rule by rewrites at the five
       cycles up to the last read of ARM = 1. Reads set up in the injection
       cycle or the cycle after it must return ARM = 1 and every later read
       ARM = 0. ECC_INJ is then written with ARM = 0 from two cycles before
       the injection to two cycles after it, with ARM = 1 in the injection
       cycle and the two cycles after it, and read again from the next
       cycle, or from one cycle later so that a read is set up two cycles
       after the injection. A rewritten mask taken by the injection must
       clear ARM on the same rule. A write in the injection cycle or the
       cycle after it must read back as written, and ARM = 1 must then
       hold up to two cycles after the write and the cycle after the
       request flit of the entry that takes the second injection. The
       errors that the Evicts find (ECC_COUNT, ECC_LAST, INT_STATUS) must
       follow the rule that a write takes effect at the edge that ends its
       access phase. The cycle in which the second injection clears ARM is
       printed but not checked, because the interface specification gives
       no lookup latency. The stream has fixed mesh and memory latencies,
       so every seed gives the same run.
     - reads set up in the injection cycle and the two cycles after it,
       ARM = 0 and ARM = 1 written in the same three cycles
     - in the suite, both sizes
   * - ``ecc_miscorrect_pointer_pair_read_unique``,
       ``ecc_miscorrect_pointer_pair_drain``,
       ``ecc_miscorrect_pointer_pair_atomic``,
       ``ecc_miscorrect_pointer_pair_recall``
     - Agent 8 owns a line, and ECC_INJ is armed with MASK 0x0B (c0, c1 and
       c3) before agent 9's ReadShared writes SharedPtr {8, 9}. The syndrome
       of the three flipped bits names d[6], so the next read of the set
       corrects the entry to SharedPtr {8, 8}. Agent 9 drops its copy and the
       reference model is given the corrected entry, because the code allows
       the coherence of a miscorrected line to be lost. A ReadUnique from
       agent 40, a drain of cluster 2, an atomic from agent 40, or a miss
       that recalls the line from its full set must then complete with one
       snoop to agent 8, and a later ReadShared of the line must be served.
       ECC_COUNT, ECC_LAST and INT_STATUS must show one corrected error in
       the way of the line.
     - miscorrected pointer pair met by a ReadUnique, a drain request, an
       atomic and a victim recall
     - in the suite
   * - ``ecc_miscorrect_unused_sharer_bit``
     - MASK 0x16 (c1, c2 and c4) names d[16], a sharer bit that no state
       uses. It is injected into a Unique, a SharedPtr and a SharedCoarse
       entry, each in a set of its own, and a ReadUnique and a ReadShared of
       the line must then be served as if the bit were clear, with one
       corrected error logged.
     - Unique, SharedPtr and SharedCoarse entry
     - in the suite
   * - ``ecc_miscorrect_tag_read_unique``,
       ``ecc_miscorrect_tag_writeback``,
       ``ecc_miscorrect_tag_writeback_same_owner``,
       ``ecc_miscorrect_tag_atomic``,
       ``ecc_miscorrect_tag_io_write``
     - X and Y are lines of one set whose tags differ in tag bit t alone, t
       from 0 to 3 drawn per round. Y is modified at agent 8, and X is
       Unique 40, SharedPtr {40, 44}, SharedCoarse {40, 44, 52} or Unique 8,
       either line placed first in the empty set, and 14 lines shared by two
       agents each fill the set. ECC_INJ is armed with the mask whose
       syndrome names d[19 + t] (0x19, 0x1A, 0x5B or 0x1C) before X's last
       lookup, so the next read of the set corrects X's entry to Y's tag,
       which must write it Invalid. The back door must then show Y's own
       entry unchanged and no entry of X, and ECC_COUNT one corrected error in
       X's way. A ReadUnique, WriteBack, atomic or I/O full write of Y, one kind
       per test, is then held open for 150 to 900 cycles by a slow snoop
       answer, a late CompAck and AtomicData, or a SendData held in the
       mesh. Two to four misses of fresh lines of the full set come from 20
       cycles before it to 300 cycles after it, and a ReadShared, a ReadOnce,
       an I/O read and the other kinds queue behind it on Y. Each round has a
       set of its own, and a test runs one round for each form of X and each
       line placed first, in an order drawn from the seed. The WriteBack
       with X as Unique 8, the owner of Y, runs alone in
       ``ecc_miscorrect_tag_writeback_same_owner``. The reference model is
       off, because it keeps X's entry. The errors of the agents and the
       scoreboard raised during the traffic of a round count in full, because
       only X may lose its coherence, except in a round whose set holds Y
       twice, where they are printed, counted and relaxed. Every request must
       complete within 18,000 cycles, and after every round each agent must have had
       its reserved credit back once per reserved-credit request and have
       used or returned every shared credit granted, every link credit must
       be back and no memory-port access open. With ``+tagdup_control`` the
       rounds run without the injection, with the model on (or off with
       ``+tagdup_model_off``) and nothing relaxed, and raise no error on
       seeds 1601 to 1603.
     - four kinds of long request after a correction toward a line of the
       set, four forms of the corrected entry, either entry in the lower way
     - in the suite, all five pass (``.ci/run`` of commit 66741a1)
   * - ``ecc_miscorrect_order_writeback``,
       ``ecc_miscorrect_order_writeback_early``,
       ``ecc_miscorrect_order_evict``,
       ``ecc_miscorrect_order_atomic``,
       ``ecc_miscorrect_order_io_write``,
       ``ecc_miscorrect_order_read_unique``,
       ``ecc_miscorrect_order_read_shared``,
       ``ecc_miscorrect_order_upgrade``,
       ``ecc_miscorrect_order_drain``
     - X and Y as in the ``ecc_miscorrect_tag`` tests, with Y held by agent 8
       (modified, clean for the Evict, shared with agent 12 for its Upgrade)
       and the set filled by lines shared by two agents. The correction of X's
       entry to Y's tag is made after a transaction of Y has looked Y up and
       while it is held open: a WriteBack or Evict whose SendData or Comp is
       held in the mesh for 1,000 to 1,600 cycles, an atomic with late
       AtomicData and CompAck or with a slow owner, an I/O full write with a
       slow owner, or a ReadUnique, ReadShared or Upgrade with a late CompAck
       or a slow owner. X is Unique 8 and takes the injection from agent 1's
       ReadOnce, or, where agent 8 is free and Y's way stays busy, is
       allocated by agent 8 and takes it there. After a WriteBack, Evict,
       atomic or I/O write, whose lookup left Y Invalid, the back door must
       show one new entry of Y, Unique 8 in X's way, and no entry of X. Misses
       of the set, each held open by a late CompAck, must then recall that
       entry while the transaction is open, so that its SnpRecall meets the
       Evict in flight or reaches agent 8 with the atomic's or I/O write's own
       snoop still unanswered. In ``ecc_miscorrect_order_writeback`` the
       correcting read must reach the home after SendData has left it and
       complete before SendData reaches agent 8, and a SnpRecall from a recall
       entry must follow. From SendData leaving the home until both WbData
       beats are in, no snoop of Y may be sent to or reach agent 8, and no
       snoop of Y may be answered with wbb = 1, because the SendData would
       then meet a surrendered buffer. After a ReadUnique, ReadShared or
       Upgrade the back door must show Y's entry as its lookup wrote it alone
       and no entry of X. In ``ecc_miscorrect_order_writeback_early`` agent
       8's ReadUnique of X allocates the way of Y, the set's only
       single-holder way, so that Y's recall takes the buffer of agent 8's
       WriteBack, which is held in the mesh until after the recall or waits in
       the request buffer behind it, and the correction gives Y the new entry
       before the WriteBack's lookup. In ``ecc_miscorrect_order_drain`` a
       drain of cluster 2 starts while SendData is held, with no miss, so that
       it waits for the WriteBack and its walk finds the new entry, or after
       misses whose recall must follow the correction as in
       ``ecc_miscorrect_order_writeback``. Both variants check the WbData
       window as that test does, and the first does not check that the drain
       started while SendData was held. DONE must set, and no entry of the set may
       then name agents 8 to 11. ECC_COUNT must show one corrected error in
       X's way. Each round checks at the ports that it reached its ordering,
       and a ReadShared, a ReadOnce, a ReadUnique, an atomic and an I/O read
       of Y follow it. Completion, credits and memory accesses are checked as
       in the ``ecc_miscorrect_tag`` tests, and agent and scoreboard errors
       are relaxed only in rounds where Y has a new or a second entry. Tests
       have two or four rounds, and ``+miscorder_round=N`` runs round N alone
       with the draws of the whole test.
     - WriteBack with SendData sent, WriteBack before its lookup in the mesh
       and in the request buffer, Evict, atomic, I/O full write,
       ReadUnique, ReadShared and Upgrade open during the correction, the
       new entry recalled or drained
     - in the suite; the Evict, atomic, I/O write, ReadUnique, ReadShared
       and Upgrade tests pass in the ``.ci/run`` of commit 66741a1.
       ``ecc_miscorrect_order_writeback`` and ``ecc_miscorrect_order_drain``
       pass on their list seeds and on seeds 2611 to 2615 and 2619 to 2623.
       In a copy of the RTL whose recall entries leave the fence state at
       once (a deliberate test fault, not in the product), both stop on
       ``a_line_after_fence`` of ``bz_recall_prop_chk``, and
       ``ecc_miscorrect_order_writeback`` on seed 1611, run on with the
       assertion limit raised, fails on its own with SendData for the
       surrendered WriteBack and the agents not idle.
       On the RTL of commit 32ac578 ``ecc_miscorrect_order_writeback_early``
       hangs, because the WriteBack's lookup finds the new entry naming its
       agent owner after a recall took the buffer, and sends SendData to the
       surrendered buffer. On the RTL of commit c4877b1 all nine tests pass
       on their list seeds, with every round reaching its scenario and no
       error relaxed
   * - ``ecc_miscorrect_order_writeback_forward``,
       ``ecc_miscorrect_order_writeback_fwd_shared``,
       ``ecc_miscorrect_order_writeback_fwd_once``,
       ``ecc_miscorrect_order_writeback_io_read``,
       ``ecc_miscorrect_order_writeback_io_write``,
       ``ecc_miscorrect_order_writeback_atomic``
     - X and Y as in the ``ecc_miscorrect_order`` tests, with Y modified at
       agent 8 and X Unique 8. Agent 8's WriteBack of Y is held in the mesh
       for 3,400 to 4,000 cycles while another request of Y sends the snoop
       that takes its write-back buffer: agent 12's ReadUnique
       (SnpFwdUnique), after which agent 12 writes Y back, agent 14's
       ReadShared (SnpFwdShared), after which agent 14 evicts Y, agent 15's
       ReadOnce (SnpFwdOnce), an I/O read (SnpCopy), an I/O full write
       (SnpInv) or agent 13's atomic (SnpRecall). The snoop must be answered
       with wbb = 1, and the back door must then show no entry of Y. Agent
       42's ReadOnce of X takes the injection, and the correcting read must
       leave one new entry of Y, Unique 8 in X's way, before the WriteBack
       reaches the home. The WriteBack must then get Comp and no SendData at
       the response port and complete without data at agent 8, and the back
       door must show no entry of Y. A ReadUnique of agent 12 and a
       ReadShared of agent 14 follow in rounds whose set holds only X and Y,
       and the five later accesses of the ``ecc_miscorrect_order`` tests in
       rounds whose set is filled by lines shared by two agents. Agent and
       scoreboard errors are relaxed only from the correcting read on, and
       completion, credits and memory accesses are checked as in the
       ``ecc_miscorrect_tag`` tests. Each test has four rounds.
     - WriteBack before its lookup, held in the mesh, after a SnpFwdUnique,
       SnpFwdShared, SnpFwdOnce, SnpCopy, SnpInv or atomic SnpRecall took its
       buffer
     - in the suite. On the RTL of commit 32ac578 every round of each test,
       run alone, fails, because the WriteBack's lookup finds the new entry
       naming its agent owner and sends SendData to the surrendered buffer,
       and the round hangs. On the RTL of commit c4877b1 all six pass on
       their list seeds and on seeds 2620 to 2624, with every round reaching
       its scenario and no error relaxed
   * - ``wbb_record_five``
     - One agent per round holds five lines in M and sends five WriteBacks,
       one on its reserved credit and four on shared credits, which the mesh
       holds back. Each line is snooped once before its WriteBack reaches the
       home (SnpFwdUnique, SnpFwdShared, SnpFwdOnce, SnpInv of an I/O full or
       partial write, and SnpRecall of an atomic or a victim recall in
       alternate rounds), and each snoop must be answered with wbb = 1. Every
       WriteBack must then get Comp and no data, exactly one on the reserved
       credit, and the surrendered data must reach the requester or memory.
       The reference model and scoreboard stay on, nothing is relaxed, and
       credits and memory accesses are audited. Eight rounds.
     - five records of one agent in use at once, every snoop that takes a
       write-back buffer
     - in the suite, passes on its list seed
   * - ``wbb_record_again``
     - As ``wbb_record_five``, then the owner takes each line back by a
       ReadUnique, or by a ReadShared, an Evict and a ReadUnique, stores a new
       value and writes the line back. That WriteBack must get SendData, a
       later ReadShared of another agent must return E with the new value,
       and memory must hold it. Six rounds, every second one with the owner
       of the round before.
     - record cleared by the agent's next request of the line
     - in the suite, passes on seed 1802. Seeds 1806 and 1822 are listed
       known issues: the reference model counts a shared credit as held
       until the Comp of its request, while the specification lets the
       Credit that grants the entry again leave ahead of that Comp
   * - ``wbb_record_stale``
     - Agent A holds Y in M, and a double-bit error is injected into Y's
       entry, so A's WriteBack finds no owner and gets Comp, which the mesh
       holds back. Readers of A's group and of other groups make Y's entry
       SharedCoarse with A's group bit set, and a ReadUnique sends SnpInv to
       the group, which A answers from its write-back buffer (wbb = 1, with
       the dropped data). Once the Comp is released, A reads Y unique, stores
       a known value and writes it back. That WriteBack must get SendData,
       and memory, a ReadShared of another agent and an I/O read must return
       the value. ECC_COUNT, ECC_LAST and INT_STATUS are checked, scoreboard
       errors are relaxed only up to A's ReadUnique, and each of the six
       rounds must reach its scenario.
     - wbb = 1 answer after the WriteBack's lookup, its record dropped at
       the agent's next request
     - in the suite, passes on its list seed
   * - ``ecc_miscorrect_wbb_five_records``
     - Agent 8 holds five modified lines Y0 to Y4 in five sets, each with an
       X one tag bit away that is Unique 8, and sends the five WriteBacks
       together on its reserved credit and four shared credits. The mesh
       adds 5,000 cycles to each, and because the testbench mesh queues four
       requests of an agent, the fifth reaches the home one such delay after
       the others. A ReadOnce of each line from agents 11 to 15 must be
       answered with wbb = 1 and get the stored value, and the back door must
       then show no entry of the line. In every set agent 42's ReadOnce of X
       takes the injection and the correcting read must leave one entry of
       Y, Unique 8 in X's way, with one corrected error in ECC_COUNT, before
       the WriteBack reaches the home. Every WriteBack must then get Comp and
       no SendData at the response port and complete without data at agent
       8, the back door must show no entry of its line, and memory must hold
       the stored value. Agent 8 then evicts X. Nothing is relaxed, and
       credits and memory accesses are checked as in the
       ``ecc_miscorrect_tag`` tests. The second of the two rounds corrects
       the sets in the reverse order.
     - five records of one agent in use at once, each line miscorrected into
       its owner
     - in the suite. Passes on its list seed and on seeds 2626 to 2630.
       Written to kill mutant row M60
   * - ``ecc_single_error_back_to_back``
     - Eight lines of a set are held in S by two agents each. ECC_INJ is
       armed and 3 to 8 ReadShared of those lines from other agents reach
       the request port in consecutive cycles, so the first makes the
       injection and the others read the set right behind its write. The
       injection is c0 for every count of lookups, each other check bit with
       four lookups, and MASK 0x0E and 0x4F, whose syndromes name the group
       bits d[9] and d[10], with four and eight lookups. ECC_COUNT and event
       0x1E may count at most one error after the burst, because a lookup
       that starts within two cycles of the injecting one may miss the
       error, and exactly one after a later ReadOnce of the set. ECC_LAST
       must then name the way of the first line, and every way of the set
       must hold check bits that match its data through the back door. After
       a data-bit correction the model is given the entry with the extra
       group, and a ReadUnique of the line must snoop it.
     - 3 to 8 lookups, every check bit, two data bits
     - in the suite
   * - ``ecc_single_error_scrub_behind``
     - as ``ecc_single_error_back_to_back`` with four lookups and c0, and the
       scrub at INTERVAL 0 started 0 to 30 sets short of the set as the
       requests are pushed, so that its read of the set falls before, among
       and right behind the lookups. The cycles between which SCRUB_STATUS
       passes the set are printed.
     - scrub read of the set around the burst
     - in the suite

Synchronization word errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests drive Sync requests through the agent models and check their
outcomes against the Synchronization words section of the interface
specification. Each test writes out the word images it expects (full with a
value, empty with WAITERS, HEAD and TAIL, or zero) and compares them with the
words of the memory model, together with every other word of the line. A
monitor at the home's ports follows each Sync request from its flit at
``s_req`` and counts the Comp, SendData and value CompData (HID 0x7F) sent
for it, with the err and deferred bits and the form of the value flit. Every
outcome is checked there and in the agent's own result, so a second Comp or
value, or a value for a read that has none outstanding, fails the test. A
failed memory read is made by the memory model's error on one beat, armed for
the next read of one line only, so the write that follows is not affected.
Registers are read over APB and ``irq`` is sampled at the port.

.. list-table::
   :header-rows: 1
   :widths: 26 44 20 10

   * - test
     - case
     - cover points
     - status
   * - ``sync_dirty_line``
     - every operation and outcome on a line that another agent holds
       modified, with every other word changed by its store: values of full
       words, SyncWrite to an empty and a full word, SyncClear of a full
       word, an empty word, a stale word and a word with a live list,
       deferrals and their resume by a SyncWrite of a modified line, a second
       sync read and a read from a drained agent refused after the recall.
       The line is written exactly once, never read from memory, and holds
       the stored line with only the sync word changed. Request errors leave
       the owner in M and write nothing.
     - operation x outcome, word indices 0 to 7
     - in the suite
   * - ``sync_err_outcomes``
     - aop 4 to 7, asize 0, misaligned offsets and another slice for every
       operation, and requests with two of these errors, each with one Comp
       err = 1, no SendData, no value, PERR_LOG cause and address, and no
       snoop, read or write of the line. A SyncWrite to a full word, a
       second sync read of an agent with a deferred read and sync reads from
       a drained agent are refused without a log, and SyncWrite and
       SyncClear from that agent are served. A failed memory read of each
       operation gives a value with err = 1 or Comp err = 1, leaves memory
       unwritten and logs cause 8 with the failed read's HID.
     - causes 1 to 3 x operation, refusal kinds, failed read x operation
     - in the suite, both sizes
   * - ``sync_stale_word``
     - words holding lists before traffic starts, one whose tail waits on
       another word and one whose tail has no entry. Each deferral to them
       starts a new list and logs cause 1 with the word's address, while the
       live list of agents 9, 12 and 14 beside them is resumed in full and
       no other word changes.
     - tail entry valid for another word, tail entry not valid
     - in the suite, both sizes
   * - ``sync_reset_clear``
     - lists left in memory by a reset. SyncClear zeroes a word whose head
       entry is not valid and one whose head waits on another word, leaves a
       word with a live list, and a new deferral and resume work on the
       cleared word without a log.
     - head not valid, head of another word, live list
     - in the suite
   * - ``sync_corrupt_list``
     - a list overwritten by an agent's store and WriteBack with a head that
       waits on another word of the same line, and a list overwritten by an
       I/O write with a head that has no entry. The next SyncWrite stops at
       the head, fills the word and logs cause 2 with SYNC_ERR and ``irq``,
       the other word's list is resumed in full, and the cancels of the
       stranded reads log cause 4 with OVERFLOW.
     - store, I/O write, cancel of a full word
     - in the suite
   * - ``sync_drain_deferred``
     - a drain of two clusters among traffic of the other agents, with
       masked reads at the head, in the middle, at the tail and alone in
       their lists and a take at the head. Each masked read gets CompData
       err = 1 before DONE sets, the unmasked reads stay linked and are
       resumed after the drain, and a sync read from a masked agent after
       START is refused.
     - cancel at head, middle, tail and alone
     - in the suite, both sizes
   * - ``sync_cancel_walk_race``
     - a drain START against a SyncWrite of a word holding a masked and an
       unmasked read, at 16 spacings. Each read gets exactly one value, the
       masked one with err = 0 when the walk went first and err = 1 when the
       cancel did, and both orders must occur.
     - walk first, cancel first, masked read at head and tail
     - in the suite
   * - ``sync_cancel_errors``
     - a cancel on a word zeroed by an I/O write logs cause 4, and a cancel
       whose memory read fails logs cause 5 and cause 8. Each clears its
       entry, sends CompData err = 1, lets DONE set and leaves memory as it
       was, and SyncClear then removes the stale list.
     - cause 4, cause 5
     - in the suite, both sizes
   * - ``sync_reset_mid_walk``
     - a reset after the first value of a 30-entry resume walk, and Sync
       requests of every operation offered from the first cycle in which the
       mesh may send. The word holds the list or the full word, no value of
       the walk leaves after the reset, and a read of the word is deferred
       with cause 1 or gets the value, as the word in memory decides.
     - reset in mid-walk, first-cycle Sync request
     - in the suite, both sizes
   * - ``sync_event_counts``
     - events 0x22 to 0x26, 0x1C, 0x20 and 0x02 over a sequence of
       deferrals, resumes, a take ahead of a read, a refusal, request
       errors, a deferral to a stale word, three cancels with one on a
       zeroed word, a refused read of a masked agent and a failed SyncClear,
       each counted exactly
     - every sync event
     - in the suite
   * - ``sync_err_log``
     - SYNC_ERR_LOG and its address registers at reset, the first error
       captured, OVERFLOW on the second, the clearing write of any value,
       the next error captured as the first, INT_STATUS.SYNC_ERR set by
       every error, its mask, its W1C clear and ``irq``, and the log cleared
       by a reset. Words at addresses with PA[45:32] not zero.
     - causes 1 and 2, OVERFLOW, mask
     - in the suite, both sizes
   * - ``sync_reset_stale_word``
     - four lists built by deferrals and left in memory by a reset, and a
       list built after it by three agents of those lists. A deferral to a
       stale word whose tail has no entry and to one whose tail waits on the
       live word each starts a new list with cause 1. A SyncWrite to a stale
       word whose head has no entry and to one whose head waits on the live
       word each fills its word with cause 2 and sends no value. The live
       list is then resumed in full and in list order, and no other word
       changes.
     - tail and head not valid or on another word, after a reset
     - in the suite, both sizes
   * - ``sync_cancel_overtake``
     - the mesh holds the Comp of the deferral of a read alone on its word
       and of a take in mid-list, both of masked agents, and a drain START
       follows. Each cancel CompData with err = 1 must reach its agent ahead
       of the Comp, the word of the lone read becomes zero, and the list
       around the take is resumed in full by the next SyncWrite.
     - cancel ahead of its Comp, alone and in mid-list
     - in the suite, both sizes
   * - ``sync_comp_held_deferred``
     - the mesh stops giving RSP credits and the home spends those it holds.
       A read of an empty word is deferred with its Comp waiting for a
       credit, 300 cycles later six reads of full words on other lines end
       with their values sent on DAT, and 600 cycles later the credits
       return. The Comp of the deferral must carry err = 0 and deferred = 1,
       and a SyncWrite then resumes the read.
     - Comp of a deferral held while other word operations end
     - in the suite

Resume walk cause 3 (64 entries without the tail) is not reached by any
test. Only a list with a loop can reach it, and the links that a store can
leave behind the real tail are not defined, so no stimulus at the ports
makes one. An error in the cycle of the clearing write of SYNC_ERR_LOG is
not tested. The agent model holds a second sync read back while one is open,
as agents must, so the tests that send one lower the model's count of open
reads for that request.

Targets
-------

The target tests measure the limits of the interface specification under the
conditions it states, and print the measured value beside the limit.

.. list-table::
   :header-rows: 1
   :widths: 26 44 20 10

   * - test or run
     - target
     - cover points
     - status
   * - ``tgt_latency``
     - at most 7 cycles from request flit to AXI read address, and to
       forwarded snoop for an owned line
     - miss, forward
     - in the suite
   * - ``tgt_throughput``
     - at least 0.45 lines per cycle over 20,000 cycles with 64 agents and the
       100-cycle memory
     - not applicable
     - in the suite
   * - ``tgt_throughput_jitter``
     - the same run with jittered memory returns, reported beside it
     - not applicable
     - in the suite
   * - ``tgt_throughput_scrub``
     - at least 0.45 lines per cycle in the ``tgt_throughput`` run with the
       scrub enabled at interval 0
     - not applicable
     - in the suite
   * - ``tgt_fairness``
     - 64 agents ReadUnique one line, served in acceptance order, longest wait
       printed
     - not applicable
     - in the suite
   * - ``tgt_fairness_recall``
     - every agent sends ReadUnique to a line while it is under recall, and
       the requests are served in acceptance order
     - not applicable
     - in the suite
   * - ``fairness_random``
     - every agent sends ReadUnique to one line after a random wait, through
       random mesh, snoop and memory delays, and the forwards of the line name
       the requesters in acceptance order. The tests above run with fixed
       latencies and give the same run for every seed, so this one carries the
       seed sweeps of the ordering rule.
     - not applicable
     - in the suite
   * - ``drain_stream``
     - drain of one cluster while the other 60 agents run the throughput
       stream, the walk within the walk bound of the interface specification
       for the entries found, and the 60 agents deliver at least 60/64 of
       0.45 lines per cycle
     - not applicable
     - in the suite
   * - ``io_bandwidth``
     - I/O write and read bandwidth over 512 whole-line bursts each with 16
       outstanding, printed as a reported figure (the interface specification
       sets no limit)
     - not applicable
     - in the suite
   * - ``make synth``
     - under 30,000 flip-flops outside macros and 50-bit filter entries, with
       the timing of the filter stages
     - not applicable
     - run outside ``make test``

``make synth`` on the RTL of commit 3ca78a8 counts 29,450 flip-flops outside
the macros (limit 30,000) and meets the 1,876 ps clock in setup at both
corners, with a worst setup slack of +124.8 ps at the slow corner. Its fast
corner shows -2.0 ps of hold slack (total -929.1 ps) before clock-tree
synthesis, which the
full size is not run through. On commit c606dbd, before the synchronization
words, it gave 29,853 flip-flops and +179.3 ps. The entry takes its width from ``rtl/include/bz_defs.vh`` (43 data
bits and 7 check bits at full size), and ``make test-sf`` checks the stored
check bits of every entry against an independent encoder. No test compares the
width itself with the limit of 50 bits.

Layout size
-----------

``make test-top-layout`` builds the top-level testbench a second time at the
layout size (``BZ_SIZE_LAYOUT``: 16 trackers, 5-bit HIDs, 256 filter sets in
one bank) and runs the short list ``dv/tests/top_layout.list``, with each test
on its seed of ``dv/tests/top.list``. ``make test`` runs it beside the
full-size list. The reference model, the invariant checker, the memory model
and the tests take the tracker count, HID width and set count from
``rtl/include/bz_defs.vh``. A test names a set by its full-size number, and
``line_in_set`` takes that number modulo the set count, so set 0x510 is set
0x10 at the layout size. The list catches faults that only the layout size
shows, such as row M05 of ``dv/mutants.tsv``, which sets bits 6:5 of the
zero-extended HID of every snoop. The walk of a drain over 256 sets ends 16
times sooner than at the full size, so a test that must act before the walk
reaches a line either holds the walk back with a request that is live at START
or places the line in the last sets.

.. list-table::
   :header-rows: 1
   :widths: 26 54 10

   * - test
     - what the layout size adds
     - status
   * - ``rs_flows``, ``ru_flows``, ``wb_evict_flows``
     - read, invalidation and write-back flows with 5-bit HIDs in the 7-bit
       flit fields
     - in the suite
   * - ``fwd_copy_home``, ``dr13_wbb_surrender``
     - forwarding from an owner and a chain behind a write-back buffer
     - in the suite
   * - ``recall_victim``, ``atomic_recall``
     - victim choice and recall in a 256-set filter, and an atomic meeting a
       victim recall
     - in the suite
   * - ``dr05_rand_few_sets``
     - random traffic on two sets of the one bank
     - in the suite
   * - ``dr02_all_trackers_same_line``, ``tgt_fairness``
     - 64 agents on one line with 16 trackers, served in acceptance order
     - in the suite
   * - ``io_read_flows``
     - I/O reads with tracker HIDs as AXI IDs of 5 bits
     - in the suite
   * - ``ctrl_regs``
     - CONFIG with SET_BITS 8, TRK_BITS 4 and LAYOUT 1
     - in the suite
   * - ``reg_counters``
     - event counters with 16 trackers, including cycles with every tracker
       busy under the throughput stream
     - in the suite
   * - ``err_request``, ``err_mem``, ``err_protocol``
     - PERR_LOG causes and HIDs, with a drain whose walk can end during the
       requests of the drained agent
     - in the suite
   * - ``ecc_inject``, ``err_ecc``
     - single and double errors and every check bit of the 54-bit entry
     - in the suite
   * - ``ecc_inj_rearm``, ``ecc_inj_disarm_race``
     - ECC_INJ rewritten around the cycle of an injection with the filter in
       one bank, ``ecc_inj_rearm`` at the 21 offsets whose streams each find a
       filter set of their own among 256
     - in the suite
   * - ``ecc_miscorrect_pointer_pair_read_unique``,
       ``ecc_miscorrect_pointer_pair_drain``,
       ``ecc_miscorrect_pointer_pair_atomic``,
       ``ecc_miscorrect_pointer_pair_recall``,
       ``ecc_miscorrect_unused_sharer_bit``
     - miscorrected 54-bit entries, whose code places d[6] and d[16] at the
       same positions as at the full size, with a drain walk of 256 sets and
       a recall in the one bank
     - in the suite
   * - ``ecc_single_error_back_to_back``, ``ecc_single_error_scrub_behind``
     - lookups of one set right behind the injecting one, in the bank that
       every access of the filter uses, and a scrub pass of 256 sets
     - in the suite
   * - ``credit_grant_round_robin_after_full``
     - shared-credit round robin with 16 trackers, where requests of the
       pool also wait for a tracker
     - in the suite
   * - ``drain_one_cluster``, ``drain_copy_error``, ``drain_under_recall``,
       ``drain_waits_io_snoop``, ``dr07_drain_masked_traffic``
     - drain walk over 256 sets, with DONE waiting for recall entries, I/O
       writes and atomics, and masked agents issuing during the walk
     - in the suite
   * - ``drain_race``
     - a masked agent's lines removed by its own write-backs and evictions
       and by other agents' ReadUniques while the walk passes their sets,
       with 16 trackers and the filter in one bank
     - in the suite
   * - ``scrub``, ``scrub_enable_in_init``
     - scrub passes over 256 sets within the bounds that the set count gives
     - in the suite
   * - ``b2b_tracker_reuse``, ``atomic_all_agents``, ``tgt_fairness_recall``
     - all 16 trackers busy while requests wait for dispatch, and requests of
       64 agents on one line, also while it is recalled
     - in the suite
   * - ``dr04_recall_entries_busy``, ``dr18_can_allocate``
     - eight recall entries with HIDs 16 to 23 busy at once, and a miss with
       one candidate way in a full set
     - in the suite
   * - ``dr08_reset_mid_traffic``, ``reset_pulse_mid_traffic``
     - reset with the 16 trackers in use
     - in the suite
   * - ``wbb_every_snoop``
     - every snoop type answered from a write-back buffer with 16 trackers
       and a drain walk of 256 sets
     - in the suite
   * - ``sf_victim_b2b``, ``sf_victim_bypass``, ``sf_victim_low_bits``,
       ``sf_victim_random``, ``sf_victim_evict_class``
     - victim choice of bursts and back-to-back lookups predicted way by way
       with 16 trackers and the filter in one bank, where an F4 write holds
       the lookup behind it, so every set of a burst shares the bank
     - in the suite
   * - ``sf_drain_groups``, ``sf_drain_first_cycle``, ``sf_drain_random``
     - drain walks of 256 sets over entries of masked and unmasked clusters,
       with misses and removals in the walked sets and a START in the first
       cycles after initialization
     - in the suite
   * - ``err_protocol_hid``
     - the 7-bit hid of a dropped flit logged whole where HIDs have 5 bits
     - in the suite
   * - ``sync_err_outcomes``, ``sync_stale_word``, ``sync_cancel_errors``,
       ``sync_err_log``, ``sync_waiters_63``, ``sync_resume_overtake``,
       ``sync_word_index``, ``sync_reset_stale_word``,
       ``sync_cancel_overtake``, ``sync_reset_mid_walk``,
       ``sync_drain_deferred``, ``sync_prod_cons``
     - Sync operations and their errors with 16 trackers and 5-bit HIDs,
       a list of 63 reads, cancels in a 256-set drain walk among traffic, and
       random Sync traffic. None of them reads the filter through the back
       door, so each is a candidate for ``make gate-top``.
     - in the suite

``make test-top-layout-all`` runs every test of ``dv/tests/top.list`` on the
layout-size build. In its last run every test passed except
``tgt_throughput``, ``tgt_throughput_scrub``, ``drain_stream``,
``scrub_stream`` and ``dr16_wait_cause_change``, and except the tests below.
That run was made before the RTL fixes for the faults that the
``ecc_miscorrect_*`` and ``ecc_single_error_*`` tests,
``credit_grant_round_robin_after_full``, ``evict_read_one_rsp_credit``, the
one-edge reset tests, ``atomic_read_err_order``, ``read_unique_beat_err`` and
``sync_comp_held_deferred`` were written for, and those tests failed there as
they did at full size. Those in ``dv/tests/top_layout.list`` pass in
``make test-top-layout`` on this RTL, and ``evict_read_one_rsp_credit``,
``atomic_reset_one_edge``, ``reset_one_edge_held``,
``atomic_read_err_order``, ``read_unique_beat_err``,
``sync_comp_held_deferred`` and ``scrub_bound_hot_set`` have not been run at
the layout size since, and the ``ecc_miscorrect_order_*`` tests have never been
run there. ``scrub_bound_hot_set`` is left out of the layout list,
because on its earlier seed 1412 at the layout size the longest span of one
SET value was 18 cycles, ECC_COUNT matched its 42 injections and the test
passed, so it showed no fault there.
``tgt_throughput`` is left out because the interface specification sets its
0.45 lines per cycle for the full size with 64 trackers, and 16 trackers
deliver 0.117.
``tgt_throughput_scrub`` is left out for the same target, which it misses at
0.117 lines per cycle with the scrub running.
``drain_stream`` is left out for the same target (0.115 lines per cycle for
the unmasked agents), and its back-door check of the filter also fails there,
because the stream overfills some of the 256 sets and the reference model
keeps the four victims whose recall entries are never reused (Testbench,
Limits).
``scrub_stream`` is left out for the same target, although its scrub pass
stays within its bound and corrects the injected error at the layout size.
``tgt_throughput_jitter`` passes but is left out, because it only reports a
throughput figure of the full size over the traffic of ``tgt_throughput``.
``dr16_wait_cause_change`` is left out, because a lookup waits for a filter
way only while the 16 ways of its set are held by 16 other transactions, each
with its own tracker, so with 16 trackers no tracker is left to wait and event
0x19 stays at zero. The other tests of ``dv/tests/top.list`` passed at the
layout size and are left out of the list for its run time.

Coverage
--------

Every unit test build carries Verilator line coverage (``--coverage-line``,
from ``COVERAGE_FLAGS`` in the Makefile). ``make coverage`` runs the unit
tests of ``make test``, builds the top-level testbench a second time with line
coverage and the cover points of ``dv/tb/bz_tb_cover.sv`` (``--coverage-user``,
make variable ``TOP_COVER``), runs the full-size top-level list on it and
merges the data files of every run with ``verilator_coverage``. The layout-size
top-level build adds no data. The cover module is bound to
``bz_home`` and reads its ports and, from the reference model, the filter
state, the drain state and the figures of the sync lists and list errors.

Line coverage changes the order in which Verilator runs the processes of one
clock edge. Each testbench process that draws random values on an edge (every
agent, the mesh, the memory model, the I/O master and the test itself) has its
own stream, and the reference model takes what the agents and the I/O master
hand over in an edge only at the next edge, so a seed gives the same run in the
build with coverage as in the one without. The top level is still built
twice. The tests of the coverage build supply data, and one that fails there
also fails ``make coverage`` unless it is a known issue. A test that stops on
an assertion leaves no data file.

Verilator places a line point on every procedural block and case item and a
branch point on both arms of every ``if`` and ``?:`` inside procedural code.
Continuous assignments carry no point, so a file made only of them
(``bz_home.v``, ``bz_sf_compare.v``, ``bz_sf_ecc_dec.v``,
``bz_trk_lookable.v``) is printed as having none. The instance path and the
parameter suffix of every RTL point are dropped before the merge, so a point
is covered when any instance of its module at any size reaches it in any unit
or top-level run.

The target is 90% of the lines and 90% of the branches over all RTL files. An
exclusion is a line of ``dv/coverage_exclusions.txt`` naming a file or a line
range (``rtl/bz_ram_1rw.v:65-69``) and its reason. The two ASAP7 macro tilings
are the only exclusions, because they are synthesis only. A total under the target
passes only when ``dv/coverage_known_miss.txt`` lists it with the figure it
must not fall below and the reason, and a cover point that is not hit passes
only when that file lists it (``cover c_reset_req`` and the reason). Listed
misses are printed. A missing data file, an unparsed line, a total that cannot
be read or an RTL file with neither data nor a reason fails the target. So do
a coverage build older than one of its sources and a top-level result older
than the build, because ``make coverage`` goes on past a failed build and the
results of an earlier build could otherwise be read.

Cover points
~~~~~~~~~~~~

The top-level rows of the tables above name their cover points in words. The
points below are those that the ports and the reference model can show, each
a ``cover property`` named after what it counts.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - rows
     - cover points
   * - ``rs_flows``, ``ru_flows``, ``upgrade_flows``, ``basic_read_once``,
       ``wb_evict_flows``, ``wb_on_coarse``, ``atomic_states``, ``atomic_rand``
     - request type x filter state, 28 points (``c_rs_inv`` to
       ``c_atomic_coarse``). The state is the reference model's entry when the
       request flit reaches the home, which can differ from the state at the
       lookup when older requests of the line are waiting.
   * - ``atomic_ops``
     - operation x size, 14 points (``c_atomic_add_32`` to
       ``c_atomic_cas_64``). Byte offsets are not counted.
   * - ``rand_small``, ``rand_large``, ``rand_long``
     - every snoop type (``c_snoop_fwd_shared`` to ``c_snoop_recall``)
   * - ``fwd_copy_home``, ``fwd_clean_evict``, ``dr06_wb_crossing_*``
     - SnpResp with fwded set, with the data to home and without a forward,
       with the copy to home after a forward, with wbb set (``c_fwded``,
       ``c_not_fwded_owner``, ``c_copy_home``, ``c_wbb``)
   * - ``credits``
     - shared grant, reserved credit in Comp, CreditReturn
       (``c_credit_grant``, ``c_comp_rcred``, ``c_credit_return``)
   * - ``err_opcode``, ``err_slice``, ``err_axi_read``, ``err_mem``,
       ``ecc_inject``
     - Comp and CompData with err set, memory read and write errors, interrupt
       (``c_comp_err``, ``c_comp_data_err``, ``c_mem_read_err``,
       ``c_mem_write_err``, ``c_irq``)
   * - ``io_bursts``, ``err_io``, ``io_wrap_lengths``, ``io_wrap_sizes``
     - I/O write and read bursts of every beat size in INCR and WRAP, 24 points
       (``c_io_write_1_incr`` to ``c_io_read_32_wrap``), SLVERR on B and on R
       (``c_io_write_slverr``, ``c_io_read_slverr``)
   * - ``io_stalls``
     - B and R held for 1,000 cycles (``c_io_b_stall``, ``c_io_r_stall``)
   * - ``dr08_reset_mid_traffic``, ``io_reset_mid_traffic``, ``reset_at_*``
     - reset asserted with a transfer on the request, response and data inputs,
       on the snoop output, on the memory read and write channels, with an
       I/O W beat and with B or R stalled (``c_reset_req`` to
       ``c_reset_io_r_stall``)
   * - ``dr08_reset_first_cycle``, ``dr08_io_first_cycle``
     - a request within 16 cycles of the first credit, an I/O address offered
       within 16 cycles of the end of reset (``c_req_first_credit``,
       ``c_io_first_cycle``)
   * - ``sync_prod_cons``, ``sync_prod_cons_hot``
     - SyncRead, SyncTake, SyncWrite and SyncClear requests (``c_sync_read``,
       ``c_sync_take``, ``c_sync_write``, ``c_sync_clear``), a Comp with
       deferred = 1 (``c_sync_deferred``), a sync value with err = 0
       (``c_sync_value``)
   * - ``sync_waiters_63``
     - a walk that resumes two or more reads (``c_sync_walk_many``), a walk
       stopped at a take with reads behind it (``c_sync_take_mid``), a list of
       63 reads (``c_sync_list_63``). The three come from the reference model.
   * - ``sync_resume_overtake``
     - a resume that reached its agent ahead of the Comp of its deferral
       (``c_sync_overtake``), counted by the agents
   * - ``sync_word_index``
     - a Sync request at every word index, 8 points (``c_sync_word_0`` to
       ``c_sync_word_7``), lists on two or more words of one line in the
       reference model (``c_sync_lists_in_line``)
   * - ``sync_prod_cons``, ``sync_waiters_63``, ``sync_drain_deferred``
     - a deferred read ended by a value with err = 0 (``c_sync_resume``) and
       by one with err = 1 (``c_sync_cancel``), taken at the ports after the
       Comp of the deferral or ahead of it
   * - ``sync_cancel_walk_race``
     - a cancel meeting a resume walk in both orders: a read of an agent in
       the mask of an active drain resumed (``c_sync_walk_first``), and a
       read cancelled while a SyncWrite of its word is at the home and not
       yet completed (``c_sync_cancel_first``)
   * - ``sync_stale_word``, ``sync_corrupt_list``, ``sync_cancel_errors``
     - each list error cause found by the reference model, 5 points
       (``c_sync_err_cause_1`` to ``c_sync_err_cause_5``).
       ``c_sync_err_cause_3`` is listed as a known miss, because no test
       reaches cause 3 (Synchronization word errors)

The cover points of the other top-level rows need state inside the slice
(chain lengths, busy ways, recall and tracker occupancy, wait causes, filter
group counts, spacing between accesses of one set) or a relation between
transactions (forward versus write-back order, atomics behind a miss), and are
not implemented, so whether those cases occur in a run is not counted.

Results
~~~~~~~

``make coverage`` on the RTL of commit 09da634, with the top-level list of
commit 799a6e6, gives the figures below. It took 30 minutes with two jobs on a
loaded machine and an empty compiler cache. Every top-level test passed in the
coverage build except ``sync_err_outcomes``, then a known issue, whose data is
included. ``sync_cancel_overtake`` and ``sync_reset_stale_word``, added to the
list later, were not in that run.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - measure
     - target
     - measured
     - make target
   * - RTL lines, unit and top-level runs merged
     - 90%
     - 99.9% (1,865 of 1,866)
     - ``make coverage``
   * - RTL branches, unit and top-level runs merged
     - 90%
     - 99.7% (2,656 of 2,664)
     - ``make coverage``
   * - cover points of ``dv/tb/bz_tb_cover.sv`` hit
     - every point
     - 126 of 127, ``c_sync_err_cause_3`` not hit and listed in
       ``dv/coverage_known_miss.txt``
     - ``make coverage``

The files below missed points in that run, and every other RTL file reached
100% of its lines and branches.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - file
     - lines
     - branches
     - not reached
   * - ``bz_atomic.v``
     - 98/99
     - 188/190
     - the ``default`` arm of the state case (line 392), the ``else`` arm of
       line 359, a cycle in the data state without read data, and the
       ``else`` arm of line 378, a word operation that the sync engine does
       not take in its first cycle
   * - ``bz_trk_at_ports.v``
     - 25/25
     - 23/25
     - the ``else`` arms of lines 181 and 298
   * - ``bz_trk_entry.v``
     - 90/90
     - 181/184
     - the ``else`` arm of line 308 and the points of lines 310 and 311, a
       removal lookup sent back
   * - ``bz_trk_popcount.v``
     - 8/8
     - 2/3
     - the ``else`` arm of the bound check on line 21, which no shipped size
       reaches because the tracker count is a multiple of 8

Mutants
-------

``dv/mutants.tsv`` holds one-line faults of the RTL. These are deliberate
test bugs, applied only to a copy of the tree and never to the RTL that is
shipped. Each row gives the unit, the class (control or data), the file, the
drawn line, the old and the new text and the make target that judges it. Rows
M01 to M46 are the 30 faults of release 1.0, rows M47 to M58 are 12 faults on
lines that the synchronization words changed or added, and rows M59 and M60
are two faults on lines that the record of surrendered write-back buffers
changed or added. The table holds 44 rows.

``make mutants-draw`` (``scripts/mutants.sh draw``) drew the table once,
before any run. It shuffles the candidate lines of ``rtl/`` with ``shuf`` on a
fixed random source, takes as many control lines as data lines, and gives each
line the first fault of a fixed operator list that applies. The ASAP7 macro
tilings, ``bz_home.v``, code under ```ifndef SYNTHESIS`` and code under
```ifdef BZ_ASAP7`` are not drawn. A row leaves the table only when it does
not build or its line is gone, and ``scripts/mutants.sh add`` then draws new
rows after the last id. Rows M03, M04, M07, M08, M15, M19 to M23, M25, M28 to
M30, M36 and M39 left because their lines were rewritten, and rows M31 to M46
were added. M46 was drawn before simulation and ASAP7 code were left out, and
stays. Leaving that code out changed the candidate list, so a draw from an
earlier table state would not repeat its earlier rows.

Rows M47 to M58 were drawn by ``scripts/mutants.sh add-since b875fb6 12`` and
committed before any of them ran. This draw applies the same candidate rules,
keeps only the candidate lines that ``git diff`` shows as changed or new since
commit b875fb6 (release 1.0), and shuffles them with ``shuf`` on the fixed
random source of the next id. Each line gets the first fault of the same
operator list, and the draw takes six control and six data rows. Four rows fell
in ``bz_sync.v``, two each in ``bz_tracker.v``, ``bz_drain.v`` and
``bz_sf_pipe.v``, and one each in ``bz_atomic.v`` and ``bz_trk_issue.v``. Rows
of ``bz_sync.v`` belong to the unit ``sync`` and are judged by
``make test-sync``, which runs the sync unit testbench alone, with a walk bound
of four entries and beside the atomic unit.

Rows M59 and M60 were drawn by ``scripts/mutants.sh add-since 10dc025 2`` in
the same way and committed before either ran. Commit 10dc025 is the last
before the record of surrendered write-back buffers. The draw took one control
and one data row, and both fell in ``bz_trk_surrender.v``.

A row is applied to the line that holds its old text nearest to its drawn line,
because edits move lines. The drawn line of M26 moved to ``bz_db_lines.v``
when the data buffer was split, and the row now applies to the nearest of the
four equal lines left in ``bz_data_buf.v``, the reset of the valid-half, fill
and error bits. The old and new text of every row follow its line through the
renaming of short signal names to whole words, which changed no logic, so
every row kept its fault. The record of surrendered write-back buffers moved
the lines of M17, M47 and M49 in ``bz_tracker.v``, and their line column names
the line that now holds their old text, which is found there exactly once.

The test column names the make target that judges a row. A top-level row names
the top-level tests that catch it after a colon. Its run builds the testbench
once with the flags of ``make test-top`` and runs only those tests, up to the
first failure (``make test-top-mutant``, which runs the 14 short tests of
``dv/mutant.list`` when no tests are named). A row named
``make test-top-layout-mutant`` does the same with the layout-size build and
takes the seeds of its tests from ``dv/tests/top_layout.list``. A named test
must have exactly one row in the list of its size, and a row listed as a known
issue is an error of the run, because it cannot judge a mutant. A row marked ``eqy`` is judged by
an eqy proof of its module at full size against the unmutated module
(``formal/eqy/mutant.eqy.in``), and a proof that fails or runs past
``EQY_TIMEOUT`` (900 seconds) is an error. Only a failing test or a failed
bound assertion kills a row, and the cycle watchdog of the testbench counts as
a failing test. A build error, a wall-clock time-out or a simulator crash is an
error of the run. The unit test targets and ``make test-top-mutant`` print
such runs as TIMEOUT and CRASH apart from FAIL, and a unit row whose run
printed TIMEOUT or CRASH but no FAIL is an error even where earlier tests of
the run passed. A row that survives fails ``make mutants`` unless it is waived.

``make mutants`` runs the rows of the units in ``dv/mutants_enabled.txt``,
which lists every unit. ``MUTANT_JOBS`` sets how many rows run side by side
(the number of cores by default), ``MUTANT_BUILD_JOBS`` the jobs of each row's
build (4 by default), and ``MUTANT_IDS`` restricts a run to the listed rows.
Each row works in a copy of the tree under ``build/mutants``, and only its
logs are kept once it is judged.

No row lies in the memory port or the I/O port, so ``mp`` and ``io`` in
``dv/mutants_enabled.txt`` select no row, and no mutant judges the tests of
these units. The draws found lines there only for M20 in the memory port and
M39 in the I/O port, which left when their lines were rewritten. The later
draws fell on lines of other units, and a row is never drawn again for a unit.

Two rows are waived in ``dv/mutants_waived.txt``. M33 sets bit 16 of the
sharer field, which is spare in both the pointer and the coarse form and which
no unit reads. M17 presets three history bits of the recall-done wake in
reset. They shift out in the first three cycles after reset, and no request,
drain or scrub can start before the filter initialization ends, so no lookup
waits on them. The tracker alone is not equivalent with that reset value, so
eqy cannot prove the row.

Two rows are proved equivalent by eqy. M12 sets a default in the snoop
generator that the next lines overwrite in full. M46 changes the simulation-only random fill of the
RAM model, and its extra pass writes a row out of range that is discarded, so
only the order of later random numbers changes and ``test-sf`` passes. eqy
reads the module as synthesis does and proves it equivalent.

M05 sets the default of the snoop HID in the snoop generator to all ones. The
next lines overwrite it in full at full size, but at layout size the tracker
HID has 5 bits, so bits 6:5 of the HID of every snoop stay set, which the
interface specification requires to be zero. The row is therefore judged at
layout size (``make test-top-layout-mutant``), where ``rs_flows`` kills it
through the reference model (a SnpFwdShared carrying HID 96). Applied to a
copy of the tree, it failed every test of ``dv/tests/top_layout.list``.

M31 and M35 are killed by checks written for them. M31 raises the miss event in
reset, and the filter unit test checks that no lookup event is raised before
initialization ends. M35 makes the drain-request event count in nearly every
cycle. The earlier tests read that counter only as a lower bound
(``dr17_idle_credit_return``) or to size the walk bound (``drain_stream``), so
``drain_request_count`` was written for it. M35 was not run against the
earlier tests, which were read instead.

M52 presets the cancel wait flag of the drain unit in reset, so that no drain
leaves its cancel step. Its row names ``sync_drain_deferred`` and
``drain_request_count``, two tests that start a drain, and the cycle watchdog
ends the first of them. M55 presets the sync refusal mask, which the drain
checker (``a_refuse_mask``) catches in the first cycle after reset. M51 and
M53 end the sync unit runs through the bound checker of ``bz_sync``
(``a_cancel_answer_only`` and ``a_dat_stable``).

M54 presets ``execute_skip_reg`` of the atomic unit in reset. The register
drives ``sync_op_rd_err`` to ``bz_sync``, which reads it only while it holds a
Sync operation, and every start loads the register before ``sync_op_valid`` is
raised, so no test that drives the ports of ``bz_home`` can tell the row from
the RTL, and it survived the run of commit 4866402. eqy cannot prove it
equivalent either, because the output of ``bz_atomic`` alone differs in the
first cycle after reset. The register is control state and is reset, so M54 is
killed by a check written for it, ``a_sync_rd_err_reset`` in
``bz_atomic_chk``, which requires ``sync_op_rd_err`` to be low in the first
cycle after reset.

M60 leaves slot 0 out of the pick of the lowest free slot in
``bz_trk_surrender``, so an agent gets four records instead of five and a fifth
wbb = 1 answer is not recorded. The early WriteBack miscorrection tests and
``dr13_wbb_surrender`` hold at most one record of an agent at a time, and all
eight passed on the row. ``ecc_miscorrect_wbb_five_records`` was written for
it and fills the five records of agent 8. On the row, the WriteBack of the
line whose answer came last gets SendData, and agent 8 reports the SendData
for a surrendered WriteBack.

M59 presets the f2 valid flag of ``bz_trk_surrender`` in reset, which differs
from the RTL only in reset and in the first cycle after it. The ports of
``bz_home`` do not show it, but the tracker checker does: in
``dr08_reset_first_cycle`` the record reports an F2 lookup in a cycle in which
the filter has none, and ``a_record_lookup`` of ``bz_tracker_chk`` fails in
cycle 17.

In the ``.ci/run`` of commit f08f46f, ``make mutants`` gave 26 killed, 2
proved equivalent, 2 waived and none survived for rows M01 to M46. At commit
4866402, with rows M47 to M58 added, ``make mutants`` (``MUTANT_JOBS=2``) gave 37 killed,
2 proved equivalent, 1 survived (M54), 2 waived and no errors. At commit
18cc410, single-row runs (``MUTANT_IDS``, ``MUTANT_JOBS=1``) killed M10, M14,
M34, M43 and M54. At commit 43bf27c, ``scripts/mutants.sh run`` with
``MUTANT_IDS`` set to M17, M47, M49, M59 and M60, ``MUTANT_JOBS=1`` and
``MUTANT_BUILD_JOBS=2`` killed M47 and M49, left M17 waived with its tests
passing, and M59 and M60 survived on a tree without the record's checkers. At
commit 6289f10 the same run of M60 alone killed it with
``ecc_miscorrect_wbb_five_records``. At commit 24f0746, with the checkers of
the record bound, the same run of M59 and M60 (``MUTANT_JOBS=2``) killed M59
with ``dr08_reset_first_cycle`` and M60 with
``ecc_miscorrect_wbb_five_records``. In the ``.ci/run`` of commit 02b9f07, ``make mutants`` ran the 44 rows
together: 40 killed, 2 proved equivalent, 2 waived, none survived and no
errors, in 1,986 s. The
table gives the line that each row is applied to in this RTL and the test that
killed it in its last run, and a test without a make target is a top-level
test. A sync unit row that stopped at a bound assertion names the
assertion.

.. list-table::
   :header-rows: 1
   :widths: 10 34 20 36

   * - row
     - applied at
     - result
     - killed by or judged by
   * - M01
     - ``bz_mesh_ingress.v:69``
     - killed
     - ``rs_flows``
   * - M02
     - ``bz_sf_decide.v:62``
     - killed
     - ``test-sf`` (``pointer_coarse``)
   * - M05
     - ``bz_snoop_gen.v:187``
     - killed
     - ``rs_flows`` at layout size
   * - M06
     - ``bz_ctrl_counter.v:56``
     - killed
     - ``test-ctrl`` (``reset_values``)
   * - M09
     - ``bz_ctrl.v:431``
     - killed
     - ``test-ctrl`` (``access_rw``)
   * - M10
     - ``bz_rb_dispatch.v:98``
     - killed
     - ``test-rb`` (``first_access``)
   * - M11
     - ``bz_sf_ecc_enc.v:20``
     - killed
     - ``test-sf`` (``init``)
   * - M12
     - ``bz_snoop_gen.v:189``
     - proved equivalent
     - eqy
   * - M13
     - ``bz_sf_pipe.v:348``
     - killed
     - ``test-sf`` (``drain_copy_error``)
   * - M14
     - ``bz_rb_credit.v:182``
     - killed
     - ``test-rb`` (``credit_shared``)
   * - M16
     - ``bz_sf_alloc.v:60``
     - killed
     - ``test-sf`` (``wait_way_all_busy``)
   * - M17
     - ``bz_tracker.v:755``
     - waived
     - ``dr08_reset_mid_traffic``, ``dr08_reset_first_cycle``
   * - M18
     - ``bz_sf_hold.v:60``
     - killed
     - ``test-sf`` (``init``)
   * - M24
     - ``bz_ctrl.v:523``
     - killed
     - ``test-ctrl`` (``perr_log``)
   * - M26
     - ``bz_data_buf.v:529``
     - killed
     - ``wb_evict_flows``
   * - M27
     - ``bz_fifo.v:85``
     - killed
     - ``rand_small``
   * - M31
     - ``bz_sf_pipe.v:736``
     - killed
     - ``test-sf`` (``init``)
   * - M32
     - ``bz_ctrl.v:482``
     - killed
     - ``test-ctrl`` (``reset_values``)
   * - M33
     - ``bz_sf_decide.v:204``
     - waived
     - ``test-sf``
   * - M34
     - ``bz_rb_dispatch.v:93``
     - killed
     - ``test-rb`` (``first_access``)
   * - M35
     - ``bz_drain.v:125``
     - killed
     - ``drain_request_count``
   * - M37
     - ``bz_trk_entry.v:291``
     - killed
     - ``rs_flows``
   * - M38
     - ``bz_mesh_egress.v:144``
     - killed
     - ``rs_flows``
   * - M40
     - ``bz_trk_entry.v:388``
     - killed
     - ``dr13_wbb_surrender``
   * - M41
     - ``bz_mesh_egress.v:132``
     - killed
     - ``wb_evict_flows``
   * - M42
     - ``bz_sf_hold.v:59``
     - killed
     - ``test-sf`` (``hit_miss_alloc``)
   * - M43
     - ``bz_recall.v:411``
     - killed
     - ``dr01_victim_in_flight``
   * - M44
     - ``bz_sf_ecc_fix.v:24``
     - killed
     - ``test-sf`` (``ecc_single``)
   * - M45
     - ``bz_db_grant.v:29``
     - killed
     - ``test-db`` (``release_waits``)
   * - M46
     - ``bz_ram_1r1w.v:57``
     - proved equivalent
     - eqy
   * - M47
     - ``bz_tracker.v:418``
     - killed
     - ``dr06_wb_crossing_rs``
   * - M48
     - ``bz_sync.v:258``
     - killed
     - ``test-sync`` (``append_walk``)
   * - M49
     - ``bz_tracker.v:417``
     - killed
     - ``rs_flows``
   * - M50
     - ``bz_sf_pipe.v:688``
     - killed
     - ``test-sf`` (``victim_after_rewrite``)
   * - M51
     - ``bz_sync.v:102``
     - killed
     - ``test-sync`` (``a_cancel_answer_only``)
   * - M52
     - ``bz_drain.v:233``
     - killed
     - ``sync_drain_deferred``
   * - M53
     - ``bz_sync.v:294``
     - killed
     - ``test-sync`` (``a_dat_stable``)
   * - M54
     - ``bz_atomic.v:406``
     - killed
     - ``rs_flows`` (``a_sync_rd_err_reset``)
   * - M55
     - ``bz_drain.v:234``
     - killed
     - ``rs_flows``
   * - M56
     - ``bz_sync.v:355``
     - killed
     - ``test-sync`` (``clear_refuse``)
   * - M57
     - ``bz_trk_issue.v:89``
     - killed
     - ``rs_flows``
   * - M58
     - ``bz_sf_pipe.v:600``
     - killed
     - ``test-sf`` (``victim_after_rewrite``)
   * - M59
     - ``bz_trk_surrender.v:106``
     - killed
     - ``dr08_reset_first_cycle`` (``a_record_lookup``)
   * - M60
     - ``bz_trk_surrender.v:36``
     - killed
     - ``ecc_miscorrect_wbb_five_records``
