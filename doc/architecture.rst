Bludenz-HN architecture
=======================

The slice orders every request to a line in a request buffer, looks the line up
in a pipelined snoop filter and hands it to one of 64 transaction trackers,
which drive snoops, memory accesses and responses until the transaction is
complete. Only requests are ever buffered. Snoops, responses and data are
consumed on arrival because the space they need was reserved before they were
asked for. The ports, messages and registers are defined in the interface
specification, and this document describes how the slice implements them.

Block diagram
-------------

::

            mesh in (REQ, RSP, DAT)                    mesh out (SNP, RSP, DAT)
                    |                                           ^
            +-------v---------+                        +--------+--------+
            | bz_mesh_ingress |                        |  bz_mesh_egress |
            +--+-----+-----+--+                        +--^-----^-----^--+
           REQ |  RSP|  DAT+--> bz_data_buf            SNP|  RSP|  DAT|
               |     |                                    |     |     |
               |  +--v--------------+                     |     |     |
               |  | bz_resp_collect |                     |     |     |
               |  +--+--------------+                     |     |     |
   AXI slave   |     | acks, credits                      |     |     |
   ------+  +--v-----v------+  drain  +-----------+       |     |     |
   bz_io_+->| bz_req_buffer |<--------+ bz_ctrl   |<- APB |     |     |
   port     +------+--------+         +-----------+       |     |     |
                   | dispatch                             |     |     |
            +------v--------+  lookup  +------------+     |     |     |
            |  bz_tracker   |<-------->| bz_sf_pipe |     |     |     |
            +--+----+----+--+          +-----+------+     |     |     |
               |    |    |                   | victims    |     |     |
               |    |    |             +-----v------+     |     |     |
               |    |    +------------>| bz_recall  |     |     |     |
               |    |   wake-ups, jobs +-----+------+     |     |     |
               |    |                        | jobs       |     |     |
               |  +-v------------------------v--+         |     |     |
               |  |         bz_snoop_gen         +---------+     |     |
               |  +------------------------------+               |     |
               +---- Comp, SendData, Credit ---------------------+     |
               |                                                       |
         +-----v--------+     +-------------+  bz_atomic               |
 AXI <---+ bz_mem_port  |<--->| bz_data_buf +------------------------->+
 master  +------+-------+     +-------------+                          |
                +------------ R skid buffer (fills) ------------------>+

Inbound data goes from the ingress to the data buffer. The atomic unit
(bz_atomic) works on lines in the data buffer, and every RAM sits behind a
bz_ram_* wrapper.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - module
     - job
     - storage
   * - bz_home
     - top level, wiring only
     - none
   * - bz_mesh_ingress
     - inbound REQ, RSP and DAT flits, link credits, opcode, slice and
       alignment decode
     - flit FIFOs (8, 8, 4) in register files behind a head register, data
       flits registered in front of their FIFO
   * - bz_mesh_egress
     - outbound RSP and DAT flits, credit counters, arbitration
     - output registers
   * - bz_req_buffer
     - 96 live requests, request credits, line compare, wait chains, dispatch
       queue
     - payload and a line copy in 1R1W RAMs, lines and links in flip-flops
   * - bz_sf_pipe
     - filter lookup and update, SECDED, 16-way compare, pseudo-LRU,
       same-set bypass, transaction table, init walk, scrub
     - 1RW macros per bank
   * - bz_recall
     - eight victims, back-invalidation, dirty data to memory
     - flip-flops
   * - bz_tracker
     - 64 transaction state machines, wait causes and wake-ups
     - flip-flops, line addresses, snoop targets and the fields read by one
       port at a time in 1R1W RAMs
   * - bz_snoop_gen
     - pointer and group expansion into single snoops
     - job FIFO
   * - bz_resp_collect
     - snoop responses, ack counts, completion acks, credit returns,
       crossing write-backs
     - flip-flops
   * - bz_data_buf
     - 32 lines, byte-valid masks, strobe merge, read-outs to mesh and AXI
     - 64 x 256 register-file array with byte enables
   * - bz_mem_port
     - AXI4 master, same-line order, out-of-order returns, R skid buffer
     - 16-entry pending-write table, read context per HID in register files
   * - bz_io_port
     - AXI4 slave, per-ID write order, snooping reads, per-ID read order
     - 8 write and 8 read slots in flip-flops, line addresses and burst
       shapes in four 8-entry register files
   * - bz_atomic
     - add, signed and unsigned min and max, swap, compare-swap on 32 and 64
       bits, word operations handed to bz_sync, sync value output
     - register-file wrappers for the operands, the execute fields and the
       old values
   * - bz_drain
     - drain sequence, sync cancels, drain requests, sync read refusal mask,
       done condition
     - flip-flops
   * - bz_ctrl
     - APB registers, ECC log, sync error log, scrub control, event counters,
       interrupt
     - flip-flops
   * - bz_ctrl_events
     - decode of the event codes from the flits and pulses of the other units
     - none
   * - bz_sync
     - deferred-read table, deferral, resume walk, cancel, list checks
     - valid bits in flip-flops, entries in a 64 x 56 register file
   * - bz_ram_*
     - RAM wrappers with simulation models and macro mapping
     - macros, flip-flops for arrays of up to four rows and 64 bits

A unit past about 600 lines of logic is split into more modules under its own
prefix.

Request buffer
--------------

A request holds its buffer entry from acceptance until its transaction is
complete, and a live entry holds its line. The line addresses of all 96 entries
are kept in flip-flops for the compare, and the payload and a second copy of
the line in 1R1W RAMs. In the cycle a request is accepted its line is compared
with every live entry and with the eight recall entries, 104 compares in all.

* If a live entry has the same line, the request is appended behind the tail of
  that line's wait chain, a linked list in arrival order.
* Otherwise, if a recall entry holds the line, the request becomes the head of
  a new chain and is marked blocked on that recall entry.
* Otherwise the line is stable and the request heads a new chain.

Requests enter from three sources, the mesh, the I/O port and the drain engine,
one per cycle. The readies ``in_ready``, ``io_ready`` and ``drain_ready`` are
flip-flops, and at most one of them is high in a cycle. The turn for the next
cycle is decided from the sources that are valid and not taken in this cycle.
Such a source waits if it will have room in the next cycle (a free I/O entry,
or a pool entry for a drain request), and the waiting sources take turns
round robin after the source that holds the turn in this cycle, whether or not
that source had a request. The mesh has the turn in every cycle in which no
source waits, so a mesh request at an idle buffer is taken in the cycle it
arrives. An I/O or drain request that arrives at an idle buffer waits for the
turn and is taken in the next cycle. A source that stays valid with room waits
at most two cycles, because the holder goes to the back of the order and at
most one other source comes before a waiting one. The readies rise one cycle
after ``init_done``, and the order starts at the mesh.

Because the readies are one-hot, the index, line and payload of the accepted
request are selected by the ready registers and not by the transfers. The
source valids arrive late from the neighbouring units, so they enter only after
the line compare, where they qualify the compare result, the entry updates and
the RAM writes. The dispatch queue writes every accepted request into the slot
behind its other pushes, whether or not the request is pushed, and loads the
forward register with it whenever it could become the front. That slot is
free, because the queue holds only live entries and the accepted entry is not
live. The compare result then reaches only the head valid bit, the forward
select bit, the queue count and the write pointer.

A chain head that is not blocked enters the dispatch queue, a FIFO. The head
register is loaded from the queue front or, when the queue is empty and the
head is free, from the request accepted in that cycle. It is a register in
every cycle, so ``dispatch_valid``, ``dispatch_idx``, ``dispatch_slice_addr``
and ``dispatch_payload`` leave flip-flops. The queue reads the payload and line
RAMs one cycle ahead, at the entry that will be at its front in the next
cycle, and the head register takes the RAM output when it pops that entry.
The read address is chosen as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - front in the next cycle
     - read in this cycle
   * - an entry already in the queue
     - the slot at the read pointer, or the next slot when the queue pops
   * - a successor of a freed head, or a head released by a recall, pushed
       into a queue that will be empty
     - the pushed index, taken from the link or block registers of the freed
       entry or of the finished recall entry
   * - a request accepted in this cycle, pushed into a queue that will be
       empty
     - none, the request's line and payload go into the forward register

A request cannot be read in the cycle in which it is written, so a request
that reaches an empty queue behind a stalled head is kept in the forward
register (line, payload and a select bit) and popped from there. The queue
pops whenever it holds an entry and the head is free, so the read-ahead adds
no cycle in any case.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - event, with a free tracker
     - head valid
     - cycles added
   * - tracker free in cycle T, successor of its line
     - T + 2
     - 0
   * - recall entry finishes in cycle T, head blocked on it
     - T + 2
     - 0
   * - request accepted in cycle T, queue empty, head free
     - T + 1
     - 0
   * - request accepted in cycle T behind a stalled head, queue empty, head
       taken in T + 1
     - T + 2
     - 0
   * - I/O or drain request valid in cycle T at an idle buffer
     - T + 2
     - 1

``make test-rb`` measures the first two rows (``handover`` and
``recall_release``), the middle rows in back-to-back streams with the queue
empty, filled and draining (``dispatch_b2b``), and the last row for every
combination of the three sources (``sources``).
At the top level, the 63 hand-overs of ``tgt_fairness`` give a longest wait of
3,019 cycles and the chain released by a recall in ``tgt_fairness_recall`` one
of 3,084 cycles (``make test-top``).

A free tracker takes the head, one per cycle, and the head register drives
the filter lookup of that request in the same cycle. The tracker's free
arrives from a register, so the request buffer frees the entry, links the
successor and pushes it into the dispatch queue in the cycle after the tracker
decided. When a recall entry finishes, the head blocked on it enters the
queue. A request's place in its chain is fixed at acceptance, so no request
ever joins a chain at dispatch and none can be overtaken by a younger request
for its line.

The head register is kept in copies, each loaded in the same cycle with the
same enable and data and reset with it. The main copy (line, payload and
index) drives the lookup path and the tracker logic that is not per entry.
Each group of eight trackers has a copy of its own of the set, the payload
and the index, which its entries take at allocation and compare, so no head
bit drives more than one group. Each group copy is an instance of
bz_rb_head_copy, which carries the ``keep_hierarchy`` attribute, because
Yosys merges identical flip-flops within a module and a ``keep`` attribute on
the register does not stop it.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - port
     - width per group
     - contents
   * - ``dispatch_idx_group``
     - ``BZ_RB_W`` (7)
     - buffer index of the head
   * - ``dispatch_set_group``
     - ``BZ_SET_BITS`` (12, 8 at layout size)
     - ``dispatch_slice_addr[BZ_SET_BITS-1:0]``
   * - ``dispatch_payload_group``
     - ``BZ_PL_W`` (29)
     - payload of the head

Group g occupies bits (g + 1) * W - 1 down to g * W of each port and serves
trackers 8g to 8g + 7. There are ``BZ_TRK_GROUPS`` groups, 8 at full size and
2 at layout size. At full size the copies take 384 flip-flops, the forward
register 66 and the ready registers 3.

The outputs of the request buffer all leave flip-flops.

.. list-table::
   :header-rows: 1
   :widths: 38 30 32

   * - output
     - to
     - leaves
   * - ``in_ready``, ``io_ready``, ``drain_ready``
     - mesh ingress, I/O port, drain engine
     - turn registers
   * - ``dispatch_valid``, ``dispatch_idx``, ``dispatch_slice_addr``,
       ``dispatch_payload``
     - tracker
     - head register
   * - ``dispatch_idx_group``, ``dispatch_set_group``,
       ``dispatch_payload_group``
     - tracker
     - head register copies
   * - ``credit_valid``, ``credit_flit``
     - mesh egress
     - credit output register
   * - ``rb_live``
     - drain engine
     - live-entry register
   * - ``chain_append``
     - control block
     - event register

Inside the unit, the RAM read address of a pushed successor starts at the
tracker's free register and passes the 96-way select of the link registers,
and the pop decision starts at the tracker's ready register. Both end at the
RAM address in the same cycle and return to no other unit.

These are the Eager Wake-up rules of the reference thesis on software coherence
schemes (Buffering Strategy section). A request is buffered only while an older
request or a recall holds its line, it is resumed as soon as the line is
stable, and a resumed request is never buffered again.

The head of a line's chain, once it has a tracker, is the only agent of change
for that line. Live requests, recall entries and the filter together cover
every line that any agent holds in every cycle.

Shared request credits are granted round robin among agents whose last request
had more set. The Credit responses that return reserved credits are picked
from the same pointer, but only a grant moves it, because those returns go on
while the pool is full and would otherwise restart the rotation at an agent
that was just granted. Drain requests take pool entries ahead of new grants, at most
four at a time. A pool entry
returns to the pool when its request completes, and agents that go idle return
unused shared credits, so no idle agent can sit on pool entries.

Filter pipeline
---------------

Each set is one macro row holding the 16 entries and the 15 pseudo-LRU bits,
815 bits at full size, built from three 256 x 256 and one 256 x 64 macro per
bank. Way w occupies row bits [50w+49:50w] and the tree bits sit above the
last way. There are 16 banks selected by set bits [3:0] at full size and one
bank at layout size. Every access reads the whole row, and every write writes
the whole row, because the macros have no write mask. The check-bit share of
the request's tag is computed before F0.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - stage
     - work
   * - F0
     - bank address to the macro from the hold, a newly taken lookup or a
       background read, and a taken lookup whose bank F4 writes goes into
       the hold
   * - F1
     - row out of the macro, bank select, raw 16-way tag compare and the 16
       syndromes side by side, bypass from an older same-set access in F4,
       compare with the registered recall entries, a hit makes its way busy
   * - F2
     - line compare with recall entries and victims, can-allocate count, wait
       cause, and if every syndrome is zero the action from the hit entry is
       decided (memory read, snoop job or response) and registered toward
       the tracker
   * - F3
     - decision applied by the tracker, victim choice, new entry, pseudo-LRU
       update, encode of the new row,
       bypass of the newest row of the set
   * - F4
     - row written to the bank, valid victim written into a free recall
       entry, outcome passed to the tracker

A nonzero syndrome cancels the access at F2 before it sends anything. The
corrected row is written back, the error is logged and the access runs again.

An access writes its row at F4 whenever it hits, allocates or corrects an
error. A miss that takes no way leaves the row alone, and the pipeline model
writes only where the hardware does. A read and a write to one bank in the
same cycle conflict and the write wins. The read is then lost and the access
reads again from the hold, as described under Lookup entry.

Lookup entry
~~~~~~~~~~~~

The lookup port's ready (``lookup_ready``) is a flip-flop in the filter. While
it is high the filter takes every lookup that the tracker offers, whatever its
bank. A taken lookup reads its bank in the same cycle unless F4 writes that
bank, and in that case it enters the F0 hold, one register of the lookup
fields (home ID, line, operation, request operation, agent, kind, waiter flag
and the check-bit share of the tag). The agent field carries the owner of a
remove lookup, because the tracker puts that owner on ``lookup_agent``. The
hold and the F1 registers are loaded on every take, and only their valid bits
look at the bank compare. The macro ignores a read of the bank it writes, so
the compare never reaches the macro enable or the tracker.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - signal
     - meaning
   * - ``lookup_ready``
     - registered, high when the hold will be empty, no forced background
       slot is due and the init walk has finished
   * - ``lookup_take``
     - ``lookup_valid`` and ``lookup_ready``
   * - ``lookup_conflict``
     - F4 writes the bank of the taken lookup in this cycle
   * - ``lookup_hold_valid_reg``
     - a lookup waits in the hold, also sent to the tracker as
       ``lookup_held``
   * - ``hold_conflict``
     - F4 writes the bank of the held lookup in this cycle
   * - ``hold_read``
     - the held lookup reads its bank in this cycle

The F0 read slot goes to one source in each cycle, in this order: a forced
background read, the held lookup, a newly taken lookup, an unforced background
read. A forced read that meets an F4 write of its own bank cannot read, so in
that cycle the held lookup reads if its bank is free, and the force stays for
the next cycle. A forced slot and a full hold both keep ``lookup_ready`` low,
so a lookup is taken only in a cycle in which it is the oldest request for
the slot. The ready for the next cycle is

* low while ``init_done`` is low,
* low when the hold will be full in the next cycle, that is a held lookup that
  does not read or a taken lookup that conflicts,
* low when the background slot is forced in the next cycle (the D input of the
  force register),
* high otherwise.

Every input of the ready register is a filter register, apart from the bank
bits and valid of the lookup being taken, which end there. Nothing that the
tracker or request buffer computes in a cycle returns to them in that cycle.

A held lookup is older than every lookup offered after it, and no lookup is
taken while it waits, so lookups read the macro in the order they were taken.
A held lookup reads at the latest in the fifth cycle after the cycle t in which
it was taken. Only the accesses in F1 to F3 at the take can write its bank in
cycles t+1 to t+3. Nothing reads the macro in cycle t, so no write comes in
cycle t+4, and a write in cycle t+5 can only come from a background read that
started in a forced slot in cycle t+1 and corrects an error. No slot is forced
in the three cycles after a background read starts. A forced slot in cycle t+4
meets no write, so it either starts its read or finds no read due, and in
either case cycle t+5 is not forced. One of cycles t+4 and t+5 is therefore
free for the held lookup. The checkers assert this bound (``a_hold_bound``),
the spacing of forced slots (``a_force_spacing``) and the order of reads
(``a_take_order``).

The hold is a second cycle in F0, not a stage of its own. An access counts its
position from the cycle in which its read is not lost, so the same-set bypass
rules, the can-allocate claims and the victim exclusions apply unchanged from
that cycle. A held lookup is a younger access still in F0 in the sense of the
can-allocate rule, and it finds the row that the F4 write it met has just
written in the macro, so the write it met needs no bypass. The wake-up history
of the tracker counts back from F3, so it covers the cycle of the read and the
later cycles. An event before the read is seen by the access itself, because
its row is read and its busy ways are queried after that event.

An access cancelled at F2 by an ECC error returns to the tracker with a retry
status and runs again through the tracker's lookup register, so the F0 slot
has no replay source of its own.

At full size a lookup meets the F4 write of its bank only when an access that
read the same bank four cycles earlier writes its row. With lookups back to
back on random sets this is one lookup in 16 at most, and each costs one cycle
of the port. At layout size there is one bank and
every F4 write takes the F0 slot. A stream of lookups that all write (hits and
allocations) then reads four lookups, loses four cycles to their writes and
reads the next four, 0.5 lookups per cycle, which is the rate without the
hold.

After reset the hold valid bit and ``lookup_ready`` are low, and
``lookup_ready`` rises in the cycle after ``init_done``. A lookup taken in the
cycle in which reset is asserted leaves nothing behind, because the hold and F1
valid bits are reset at the same clock edge, and its tracker and buffer entry
are reset with them.

Same-set bypass
~~~~~~~~~~~~~~~

Every access must work on the newest row of its set. An access in F1 with an
older access to the same set in F4 takes that access's new row instead of the
macro row, because the macro was read before the write. At F3 an access takes
its row from an older access of the same set in F4 or from the write that such
an access has just made. Together these cover accesses one to four cycles
apart, and the pipeline model checks every spacing.

An access whose row had a correctable error carries the corrected entries into
F3 way by way. A way takes its corrected entry unless the F4 write of the same
set has just rewritten that way, and every other way takes the F4 row or its
own row as before. Without this the F4 row, which older accesses carried
through the bypasses with the error still in it, would be written back, and the
retry would count the error again. The scrub and walk write-backs go through
the same select.

A correction can give an entry the tag of another valid entry of its set (see
ECC_INJ). The F3 update compares the tags of the row it is about to write, the
corrected entries together with the newest entries of the other ways, and
writes such a corrected entry as an all-zero Invalid entry. The uncorrected
entry stays, and of corrected entries of one tag the lowest way stays. A set
therefore never holds two valid entries of one line, and the F2 decision, which
ORs the state and sharers of the hit ways and holds the hit way, sees at most
one. The victim choice, the can-allocate count, the recall start and the drain
walk rely on the same rule. The compare sits on the data side of the entry mux,
beside the victim choice, and has no flip-flop. The update checker asserts the
rule for every row written (``a_no_duplicate_line``) and the filter-entry
proof proves it for any corrected entries (``fix_no_duplicate``).

The set compares that F3 needs against F2 and F4 are made one cycle early and
registered, because at F3 they would sit in front of the victim choice. Each
flag compares the sets that the two stages will hold in the next cycle, which
for a stage is the set of the stage before it when that stage is valid and its
own set otherwise. The flags therefore equal the compares in every cycle. They
select the F4 row for the F3 bypass, the F4 allocation among the busy ways and
the way hit by a younger access in F2. The checker asserts the equality
(``a_same_set_f2_f3``, ``a_same_set_f3_f4`` and ``a_row_bypass``).

Busy ways and allocation
~~~~~~~~~~~~~~~~~~~~~~~~

A way is busy from its F1 hit, or from its F3 allocation, until its tracker
releases it. A hit enters the hold table when its F2 outcome is OK. A hit needs
no way, so this is the case exactly when its row has no ECC error and its line
is not under recall, and the hold table takes this form so that the
transaction table is not on its path (``a_hit_ok``). A tracker frees no earlier than the cycle after its access has
left F4, so two accesses for one line are never in the pipeline together.
Victim choice at F3 excludes busy ways and the way hit by a younger access of
the same set in F2.

Cause of ``sf_victim_evict_class``: an Evict that leaves one pointer kept its
way in the hold table (``hit_keep`` and ``f3_held_reg`` followed ``keep``) until
its tracker released it two cycles after its F3, and the F3 busy vector
``f3_busy_reg``, the F1 query of the hold table plus the holds added at F2,
never dropped a way freed after that query. So a miss one to three cycles
behind still saw the single-holder way as busy at F3, while an Evict that left
its way Invalid held nothing and its way was taken.

An Evict or a WriteBack does all it does to its entry at its lookup, so its hit
holds no way (``hold_keep``, decoded from the F2 operation registers), whatever
the entry it leaves. The other lookups that keep an entry (Upgrade, drain,
remove) still hold their way until their tracker releases it, and F3 now
excludes exactly the ways that the hold table holds in the F3 cycle. As
``f3_busy_reg`` is loaded at F2, the ways freed since the F1 query are cleared:
the way of a release in the F1 cycle (``release_last_reg``) or in the F2 cycle
(``release_held``, with the set and way of the releasing tracker read from the
hold table), the way of an older hit in F3 that holds nothing and so dropped any
hold of its tracker, and the way of an allocation in F4 whose tracker released
in that allocation's F3 cycle (``f4_held_reg`` low, which also drops it from the
F4 allocation that F3 adds). Every term comes from registers at F2 and nothing
follows ``f3_busy_reg``, so no F3 path grows. A release in the F3 cycle itself
still counts as busy, because the hold table holds the way in that cycle. The
can-allocate count at F2 only counts fewer busy ways than before, and F3 finds
at least the ways it counted.

A miss sends its memory read at F2 only if a way is certain to be available.
The count starts from the ways of the F1 row that no tracker holds and from
the free recall entries, and takes off the claims of other accesses:

* an older allocating access of the set in F3 takes one invalid way if it
  found one at its own F2, and otherwise one valid way and one recall entry
  (an older allocation of another set in F3 can take a recall entry too),
* an older access in F4 with a valid victim takes one recall entry,
* when no invalid way is left, each younger access of the set in F1 takes one
  way.

A younger access still in F0 cannot take the way counted for the miss. If it
hits the way that becomes the victim, its own F2 compare finds its line among
the victims and it waits for that recall. The hardware is more cautious.
Whatever the older access found, an older allocation of the set in F3 counts
against both the invalid and the candidate ways, and an older allocation of
any set in F3 counts against the recall entries. This can only make a miss
wait where the rule above would let it go. A miss that has sent its read
therefore always gets a way at F3 and never holds fill data without one.

A valid victim's tag and sharers are written into a free recall entry in the
F4 cycle, as its way is rewritten, so a way is never tracked by two owners.
The F2 compare uses the recall entries as registered at the start of its
cycle together with the victims of older accesses in F3 and F4. The registered
entries are compared at F1, and the victim written in the F1 cycle and the
victim in F4 are compared at F2. The victim of an older access in F3 cannot be
the line of the access in F2, because the victim choice excludes the way it
hit.
On a match the tracker waits for that recall entry and looks up again, which
closes the window in which a request passed the line compare at acceptance
before its line became a victim.

A failed attempt records one wait cause, chosen at F2 in this order: the
recall of its own line, a way in its set (no candidate way left), a recall
entry (a way left but no free recall entry).

Initialization and scrub
~~~~~~~~~~~~~~~~~~~~~~~~

After reset a walk writes every row as Invalid with zero check bits, all banks
in parallel, in 256 cycles. The mesh ingress gives no link credit and the I/O
port keeps its ready signals low until it has finished.

The scrub and the drain walk share one background read slot in bz_sf_walk,
and each has its own starve count, which runs while its read is due and
restarts when that read starts. A background read takes an F0 slot in which no
lookup is held or taken. When a due read has waited 16 cycles, a registered
force bit reserves the next slot, and ``lookup_ready`` is low in that cycle
because its register looks at the D input of the force bit. No slot is forced
in the three cycles after a background read starts. The forced read goes ahead
of a held lookup, which then reads in a later cycle. A forced read whose own
bank F4 writes keeps the slot reserved for one more cycle and leaves the slot
of that cycle to the held lookup. A forced slot in which no read is due any
more, because the scrub has been disabled or the walk has registered a hit, is
not used. Scrub and walk reads alternate when both are due, so a read that
loses a forced slot to the other keeps its count, and its own slot is forced
four cycles after the other read starts.

A background read runs through F1 to F4 like a lookup and takes the same
bypasses, but its hit vector is cleared as it enters F2, so it never hits,
allocates or touches the tree. It writes its row at F4 only when the row had an
ECC error, and that row is built at F3 from the newest row of the set like any
other write. A double-bit error that it finds makes the entry Invalid as at a
lookup, and the hold table is left alone, so a tracker that holds the way keeps
it busy until its release. The walk takes its result from the F2 row, which has
no bypass from F3, so a walk read can miss the change of an access of its set
that read one or two cycles before it. No lookup adds a masked agent while the
walk runs, so such a row can only name a masked agent that has just been
removed, and the drain request for it has no effect.

The drain walk reads a set from a start way and reports at F2 the first way at
or after it whose entry names a masked agent. Its tag goes to a hit register
toward bz_drain, and the walk carries on from the next way of the same set.
Reads are issued ahead for the following sets, one per slot. The walk keeps
the position it expects next (set and start way), and a result at any other
position is dropped, so the reads issued ahead of a hit, of a row with an ECC
error or of a hit that finds the hit register full are simply issued again.
Only one position per set and way is ever accepted, so no entry is skipped.

The walk compares the entries with a registered copy of the drain mask, which
keeps the mask input off the path into the hit register. The control block
ignores writes to the mask while a drain is active, and a drain is stopped only
after DONE, which follows the end of the walk. The copy therefore equals the
input while the walk runs, and the walk checker asserts this (``a_mask_held``).

Trackers
--------

A tracker is allocated at dispatch and keeps its request's buffer index, set
and way, snoop counts, data-buffer line, wait cause and state. The free tracker
is chosen a cycle ahead, so the dispatch handshake uses a registered ready.
The choice is kept both as an index and as a one-hot select, and the
allocation terms an entry needs from the dispatch head (lookup pending or in
flight, error response, reservation) are decoded once per tracker group.
The line address is written at allocation into 64-entry 1R1W register files,
one for each port that sends it, and the snoop targets decided at F2 go into
another, so the tracker has no 96-to-1 line select.

The other fields that a port reads for one tracker at a time are kept in
register files as well, again one copy for each reading port, read with the
port arbiter's choice. The buffer index, the requester and the txn ID are
written at allocation, and the data-buffer line is written when the data
buffer answers the reservation (``take_db_line_valid`` and
``take_db_line_ready``), with the set-aside line of an I/O write named there.
The entries keep in flip-flops only what every entry needs in every cycle:
the state and need bits, the ack count, the wait cause, position and recall
index, the set, the operation and kind, the grant, the read error and the I/O
slot of the requester (``io_commit_ok`` is indexed per entry).

The atomic ports follow the same rule. The execute port reads the operation,
size, offset, sync flag and word operation, requester, txn ID and line from one
register file written at allocation, and the data-buffer line from another.
The operand flag of the slot port (set for an atomic and a SyncWrite) is
written at allocation, and the deferred bit of a Sync's Comp is written from
``atomic_exec_done_deferred`` and read by the response port. The other three
register files are read again in every cycle in which their port waits, so
their outputs are valid whenever the port's valid is high and those ports keep
no copy. A tracker's rows are not written while it has a request at one of
them. The deferred bit is read once, when the response is loaded, and kept
with it, because a final Comp can still wait for a link credit after its
tracker has taken a new Sync whose word operation rewrites that row.

Every output of the tracker leaves a register, or the read port of a register
file as listed under Unit outputs, except the lookup port in the cycle of a
dispatch. In that cycle the request buffer's head register
(``dispatch_valid``, ``dispatch_slice_addr``, ``dispatch_payload``) reaches
``lookup_valid``, ``lookup_slice_addr``, ``lookup_kind``, ``lookup_agent`` and
``lookup_req_op`` through a 2-to-1 select with no flip-flop, because the head
looks up in the cycle of its dispatch and a register there would cost a cycle
that the 7-cycle latency limit does not have (see Unit outputs). Each port
(lookup, data-buffer line, memory read, memory write, snoop job, response, data
read-out) has an output register loaded by its own 64-way round-robin arbiter
whenever the register is empty or being taken. A port that carries a field
from a register file reads it with the arbiter's choice and shows the RAM
output in the next cycle, keeping a copy while the receiver stalls. The lookup
arbiter loads its register only in a cycle in which ``lookup_ready`` is high,
so the arbiter, the lookup register and the grant to the entries depend on no
signal of the filter other than that register.

The 64 trackers form eight groups of eight (two groups at layout size). Every
term that the F3 result, the allocation or the lookup blocks send to the
entries is decoded once per group from register copies that serve only that
group, so no such net drives more than eight entries and their decode.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - stage
     - tracker work
   * - F0
     - a pending lookup from the lookup register goes first, otherwise the
       dispatch head looks up for the tracker it is given, and a head lookup
       offered while ``lookup_ready`` is low is moved into the lookup
       register. The blocks for younger accesses are registered in every
       cycle for the access that may read the bank, from the waiter groups
       as they will stand at F1. That access is the held lookup while
       ``lookup_held`` is high, and the offered lookup otherwise. Each group
       compares its own eight entries with its own copy of that access's
       set: the dispatch head's set (``dispatch_set_group``), the set of the
       lookup register, copied per group from the set flip-flops of the
       chosen tracker when the register is loaded, or the set of the held
       lookup, copied per group in every cycle in which no lookup is held.
       The tracker of the access is excluded through a one-hot select kept
       beside the lookup register and the held copy. The tracker checker
       recomputes both blocks from the full-width lookup port and its own
       record of the held lookup (``a_block_ref``).
   * - F2
     - the entry named by the F2 home ID is read out (operation, set, wait
       cause and position, remove flag, requester) together with its line,
       and the way and recall-entry waiter counts of its group are taken.
       Both counts allow for the one tracker whose result is in F3 in the
       same cycle, because only that tracker can change its cause. The F2
       home ID is also registered as a one-hot F3 select. The read-out goes
       into one copy of the F3 registers per group and one for the ports.
   * - F3
     - the filter decision arrives from the filter's result registers, one
       copy per group and one for the ports. Each group decodes its status
       and action, join position and wake-up term once from its copies
       (bz_trk_result), and the selected entry takes its own gated OK and
       wait terms, so the raw status bits never reach the entries. The
       result is applied to the entry, and a memory read, data-buffer
       request or snoop job is loaded straight into its output register when
       that register is free and no older request waits for it. Otherwise
       the entry records the need and its arbiter serves it later.

Register copies of high-fanout nets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each copy is loaded with the same enable and data as the register it copies
and carries the same reset, so no copy differs from its original in any cycle
after both have been loaded. Copies of registers without a reset (the F2
decision, the F3 read-out and the sets) are loaded in every cycle or together
with their original, and every consumer is gated by a valid or select bit
that is reset (``f3_valid``, the one-hot F3 select, ``lookup_held`` and the
lookup register's valid bit). The checkers assert that every copy equals its
original in every cycle out of reset, once the original has been loaded.
Every copy is an instance of bz_copy_reg, which carries the
``keep_hierarchy`` attribute, because Yosys ``opt_merge`` merges flip-flops
with equal inputs even when the register carries a ``keep`` attribute.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - register
     - unit
     - copies
     - consumers of one copy
   * - dispatch head set, payload fields, buffer index
     - request buffer
     - 1 + one per group
     - the lookup path, or the allocation fields and set compares of eight
       entries
   * - F2 decision (status, action, grant, recall index, allocate flag,
       snoop count)
     - filter
     - 1 + one per group
     - the port logic of the tracker, or the decode of one group
   * - F3 read-out (operation, kind, set, wait cause and position, waiter
       counts, remove flag, line-busy flag, surrendered flag)
     - tracker
     - 1 + one per group
     - the port logic, or the decode of one group
   * - set of the lookup register, set of the held lookup
     - tracker
     - 1 + one per group
     - the filter port, or the block compares of one group

The F2 decision fields toward the snoop targets (state, owner, pointer, vector)
have one consumer and keep a single register. The flip-flops that the copies
and the hold add are in the Flip-flops table.

A single bookkeeping arbiter takes the trackers that have finished and those
whose final Comp is ready. A finished tracker's entry free, way release,
data-buffer line release and wake-up leave together from registers. A final
Comp first frees its entry through the same arbiter and only then enters the
response arbiter, so the reserved credit it carries never finds the entry
live. The way is released together with that early entry free. The next
request of the line can be dispatched once the entry is free, and it must not
find the way still held by a tracker that only has its Comp left to send. A
tracker finishes at the earliest in the cycle after its last
completion message, and every finish waits for the registered state of its
ack count and write acceptance.

While fewer than a quarter of the trackers are busy, a ReadShared or ReadOnce
reserves its data-buffer line at F2. A forward that needs the line then
leaves F3 in the cycle the line is granted, and a line that the F3 result does
not use is returned through the bookkeeping arbiter. Under load no line is
reserved ahead, so reads that miss cost no data-buffer traffic.

Requests from the I/O port, atomics, Sync operations, sync cancels and drain
requests run on the same trackers. Their steps after F3 are listed below. Of
these only the atomic and the Sync send responses to an agent, and each ends
through the bookkeeping arbiter, whose finish register also carries the
hand-over or completion pulse.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - request
     - tracker steps
   * - I/O read
     - a pool data-buffer line, then a memory read into it, or SnpCopy to the
       Unique owner followed by its SnpData, or a memory read when the owner
       has no copy. At finish ``io_rdy`` hands the line and the read error to
       the I/O port, and the line is not released. A copy surrendered from a
       write-back buffer is also written to memory and its owner removed from
       the filter first, and the tracker finishes only after the memory port
       has read both halves of the line (``wr_read``).
   * - I/O full or partial write
     - ``io_acq`` at F3, the write's set-aside line taken with ``take_db_line_fixed``,
       SnpInv to every holder, so dirty data merges under the line's byte
       mask. Once every SnpResp and announced SnpData has arrived and
       ``io_commit_ok`` is set for the slot, the line is written to memory
       without release. ``io_commit`` leaves at finish, after the memory port has
       read both halves of the line (``wr_read``).
   * - Atomic
     - a pool line and an operand slot (``atomic_send``, operand flag 1), then
       SendData to R once the slot is reserved and SnpRecall to every holder,
       R included. A memory read follows only when no SnpData came back.
       ``atomic_exec`` starts the operation, the line is written to memory
       after ``atomic_exec_done``, and ``atomic_result`` asks for the CompData
       once the write has been accepted. A failed memory read skips the
       operation and the write, and the CompData carries err = 1. The tracker
       finishes at the CompAck.
   * - Sync
     - as the atomic up to the memory read, with the operand flag and SendData
       for a SyncWrite only. ``atomic_exec`` is made also after a failed read,
       with ``atomic_exec_sync`` and ``atomic_exec_rd_err``. At
       ``atomic_exec_done`` the line is written to memory if the word changed
       or SnpData came back, and err and deferred are kept for the Comp. The
       Comp then leaves as a final Comp (entry free first), after the write
       has been accepted. There is no CompAck and no ``atomic_result``.
   * - sync cancel
     - as the Sync, with the operand flag 0, no SendData, word operation
       ``BZ_SYNC_OP_CANCEL`` for the agent in the request's source field, and
       no response. ``drain_fin`` pulses at finish.
   * - drain
     - with ``BZ_ACT_DRAIN`` a pool line and SnpRecall to the masked holders
       the filter returned, dirty data written to memory. ``BZ_ACT_NONE``
       finishes at once. Either way ``drain_fin`` pulses at finish.

A tracker that cannot proceed records one wait cause and is woken only by the
matching event.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - wait cause
     - woken by
   * - a way in set S
     - a tracker or recall entry releasing a way in S
   * - any recall entry
     - any recall entry finishing
   * - its own line's recall
     - that recall entry finishing

Wake-up events are taken from the registered finish outputs, as the
filter sees the releases, and are recorded from the cycle an attempt enters
F0 until it leaves F4, and a failed attempt that saw the event of its cause retries at
once instead of waiting, so no wake-up is lost. Way waiters are served oldest
first within one set. A miss waits for a way only when its own set has no way
for it, so a waiter in one set never holds up a miss in another. Recall-entry
waiters are served oldest first. Whenever a waiter is served or changes its
cause, the next-oldest waiter of the same kind is woken, so a waiter that
moves from a way to a recall entry never strands the one behind it. Every such
wait is inside the home and never returns a request to the buffer.

A recall entry sends its snoops only once the tracker has cleared it at the
recall fence. A WriteBack that finds its requester owner sends SendData and
waits for WbData, and a miscorrected filter entry of the same line can be
chosen as a victim in that time. Its SnpRecall would take the data from the
write-back buffer, the agent would never answer the SendData, and the WriteBack
and the agent's reserved credit would never complete. An entry that takes a
victim owing snoops therefore sends its index to the tracker
(``recall_fence_valid``), and the tracker checks one waiting entry per cycle.
The entry's set is registered, compared in the next cycle with the set of every
tracker that owes WriteBack data (``wb_owed``, from the F3 result until both
WbData beats are in), and the match vector is registered. An entry with no
match is cleared (``recall_fence_clear``) and goes on to its data-buffer line
or its job. An entry with a match takes the fence slot in its turn. The slot
keeps the matched trackers, drops each one as its data arrives and clears the
entry when it is empty. A matched entry that finds the slot taken or whose turn
it is not is checked again. The turn passes round the eight entries, so a
stream of new WriteBacks in one set cannot hold an entry back for ever. Only
the set is compared, because the tracker lines are in register files, so a
recall of another line of the set also waits until that WbData has arrived.
Without such a WriteBack the fence adds five cycles from the victim to
the line request or job.

The trackers also record every write-back buffer surrendered to a snoop
(bz_trk_surrender), so that the agent's WriteBack of that line completes with
Comp even when a miscorrected filter entry names the agent as owner again. A
tracker snoop answered with wbb = 1 reads its tracker's line from one more line
copy in the cycle of the collector's event, which carries the responder
(``evt_node``), and a recall snoop answer (``recall_rsp_flit``) takes its recall
entry's line. The note is written in the next cycle into the lowest free of
the agent's five slots, one for each credit that an agent can hold, because a
WriteBack keeps its credit until it completes. A note that finds no slot free
is dropped. The lookup of an agent's own request (not a remove lookup, I/O,
drain or sync cancel) keeps its agent and line from the filter's handshake,
reads the agent's row at F1 (``f1_valid``) and compares the five slots with its
line at F2. A note of that agent written at F1 leaves the old line in the read
data, so its slot is masked out of the F2 compare and its line compared at F1
instead, and a note written at F2 is compared directly. A WriteBack that hits
sets a bit in the shared F3 registers and in each group's copy, which selects
``BZ_ACT_COMP`` in place of the filter's action before the F3 decode. The
WriteBack then sends Comp, takes no data-buffer line and owes no WbData, and
the filter entry is written as the filter decided. Every slot hit by an own
request is cleared when its lookup completes at F3 with status OK, because an
agent sends no other request for a line while its WriteBack of that line is
outstanding. Each slot keeps its lines in a register file of its own (64 x 36,
one row per agent), so that the chosen slot drives one write enable rather than
a write mask, and each agent's set terms take the lowest free slot from its own
valid bits. The five register files and the line copy take one
``fakeregfile_128x64`` macro each. The RTL holds
485 flip-flops for the record at full size (320 valid bits, 106 in the lookup
stages, 50 note registers and nine F3 copies) and six for ``evt_node`` in the
response collector.

Snoops and responses
--------------------

The snoop generator takes jobs from trackers and recall entries (line, snoop
type, pointers or group vector, requester to exclude, forward target) and emits
one snoop per cycle from an output register that drives the snoop channel. It
keeps the link credits of that channel and loads the register only with a
credit in hand. A job taken into an empty queue is expanded in the cycle it is
taken, so a job taken in cycle t is valid at ``m_snp_valid`` in cycle t + 1.
The queue is a four-entry register array inside the generator, not the
shared ``bz_fifo``, because ``bz_fifo`` registers its head and would add a
cycle to the 7-cycle latency of a snoop to an owned line.
The response collector matches snoop responses and completion acks to trackers and recall entries by their HID, counts acks, and
passes credit returns to the request buffer. A response that no unit expects is
dropped and logged.

Forwarding races are resolved at the agent by the write-back buffer rule of the
interface specification. Because a tracker holds its line until the
requester's completion ack, no snoop overtakes the data it refers to, which
removes the cases of the reference thesis on software coherence schemes
(Non-FIFO Order In Message Passing section) in which a forward reaches a site
before its fill.

Data paths
----------

Read data from memory for a plain fill goes from the AXI R channel through the
memory port's two-entry skid buffer straight to the data egress, one cycle
after the R beat. All other data goes through the data buffer: write-back
data, dirty copies from snoops, I/O write and read data, atomics and fills that
must wait for acks. A tracker or recall entry reserves a data-buffer line before
it sends the message that will bring data in, so inbound data is always
accepted.

The data buffer holds 32 lines of two 32-byte halves in a register-file array
with one read port, one write port and byte write enables. Lines 0 to 23 form
the pool that trackers and recall entries reserve. Lines 24 to 31 are set aside
for I/O writes and never enter the pool. Every cycle the buffer performs one
write and one read. Each port is granted one cycle ahead, round robin among the
requesters that wait, so every ready leaves a register. A requester that is the
only one waiting keeps its grant and streams one transfer per cycle.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - port
     - requesters
   * - write
     - inbound data (``dat``), memory fills (``buffer_write``), I/O write beats
       (``io_write``), atomic results (``atomic_write``)
   * - read
     - read-outs to the mesh (``send_data``), memory write data (``buffer_read``), I/O reads
       (``io_read``), atomic operands (``atomic_read``)

A read returns its half-line in the cycle after the transfer. Read-outs to the
mesh pass a three-entry output FIFO, and a read-out is read only when space for
it is reserved.

An inbound data flit is first taken into an input register, which is the
``dat`` requester of the write port. The home-ID lookup, the merge and the line
write all start from this register, and no mesh input reaches the pins of the
register files in the cycle it arrives. The flit is written at the earliest in
the cycle after its transfer, and its data event (``dat_evt_valid``) or drop
report (``dat_err``) follows in the cycle after the write. A reader that acts
on the event therefore finds the data in the line. The ready of the register is
loaded from the next write grant of the arbiter. It is high while the register
is empty or is being written, and a stream that keeps the grant moves one flit
per cycle.

A pool line only ever receives whole beats, so each of its halves keeps three
bits, valid, filled from memory and fill error. The fill error marks the
CompData beat read out of that half, so a good beat ahead of a failed one
leaves with err = 0. A set-aside line keeps a byte mask per half.
The byte enables of a write keep what is newer in the line.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - write
     - bytes written
   * - SnpData or WbData
     - a pool half unless it already holds inbound data, in a set-aside line
       the bytes not yet valid
   * - memory fill
     - a pool half unless it is already valid, in a set-aside line the bytes
       not yet valid
   * - I/O write beat
     - the bytes under its strobes, which become valid
   * - atomic result
     - the bytes under its strobes

Dirty data therefore replaces bytes that came from memory, whichever arrives
first, and I/O bytes survive both. A memory write takes its strobes from the
byte mask of a set-aside line and from the valid bits of a pool line.

The free count of the pool is a register updated by takes and releases. A recall
entry takes the lowest free line while one is free, and a tracker takes the
highest while three are free, so the recall engine finds a line even when both
take one in the same cycle. A release waits until the queued read-outs of its
line have been read, counting a read-out queued in the same cycle. A tracker
reserves a set-aside line with ``take_db_line_fixed``, which makes its HID the owner of
the line so that a dirty copy for that HID lands there. The ownership ends with
``io_clear``, a release of the line, or a new reservation by the same HID. The last
case also covers recall entries. A recall entry is freed once the memory port
accepts its write, while the line still waits for the port to read it, and the
entry's next reservation ends the ownership of that line. Without this, inbound
data for the recall HID would match two lines. A finishing I/O write releases
its set-aside line, which only ends the ownership, so data that arrives later
for that HID is reported as unexpected. The ``take_db_line_line`` answer is the
registered pool line in every case, and a tracker that reserved a set-aside line
uses the line it named.

Memory port
-----------

The port issues two-beat INCR bursts with the HID as ID, so returns are routed
by ID in any order. A read taken from a tracker or recall entry enters a
two-entry queue, and its context (data-buffer line, target, txn and granted
state) and line address are written into register-file RAMs indexed by HID. A
read taken into an empty queue is compared in the same cycle with the table
below and with the writes in the two holding registers, and if none has its
line it goes straight into the AR register, so it is valid at
``m_axi_arvalid`` in cycle t + 1. Any other read enters the queue and is
checked at its head, at the earliest in cycle t + 1.

The port keeps the line of every write until its B response in a table of 16
entries, and a write waits while the table is full or while a write of its line
is pending. A write whose data-buffer line the port releases after its second
read is reported accepted (``wr_acc``) as it enters the table. A write that
leaves its line with the writer (an I/O write's set-aside line, or the pool line
of an I/O read that is also written to memory) is reported (``wr_read``) in the
cycle after the second read of the line instead, because the writer may clear
the line or hand it on as soon as it is told. The two reports are separate
registered pulses, so both can occur in one cycle. A read at the head of the queue whose line has a
pending write is parked on that write's table entry, and the queue moves on.
An entry holds at most one parked read and stays taken until the read has
issued, so the read issues with the entry's line once the B response has
arrived, ahead of new reads. Only a read of a line that already has a parked
read waits in the queue, behind it, which keeps same-line order. Reads of other
lines are never held by a waiting read.

R beats enter a two-entry skid buffer, so RREADY is a register. The head drives
either the data egress (a streamed fill) or the data buffer (a fill into a
line) from registers, and the context of its HID comes out of the RAM as the
head is loaded. The read is reported done after its last beat was sent or
written. A read or write that ended with an error response also raises its own
registered pulse (``rd_err_valid``, ``wr_err_valid``) in the cycle of its done
report, and these pulses drive the error logs of the control block directly.

Each writer (the trackers and the recall engine) hands its write to a holding
register of its own, with a registered ready, so each can pass one write every
other cycle, the rate of the two W beats of a line. The two holding registers
are served round robin. The write data is read from the data buffer two beats
per line into a three-entry W FIFO whose space is reserved before each read,
and ``m_axi_wstrb`` comes from the data buffer.

The flit FIFOs of the mesh ingress, the W FIFO and the read-out FIFO of the data
buffer keep their head in a register and the entries behind it in a register
file (bz_ram_fifo). An entry that arrives while the FIFO is empty goes straight
to the head register, so these FIFOs add no cycle to an unloaded path. Inbound
data flits are the exception. The ingress registers ``s_dat_flit`` before its
data FIFO, so that the block input does not write the register file directly,
and the data buffer takes the flit into its own input register before the
line lookup (Data buffer), so inbound data takes two cycles more. No latency
target covers inbound data.

I/O port
--------

The I/O port owns request-buffer entries 64 to 71 and eight data-buffer lines.
Write lines are allocated in AW order. A write enters the request buffer only
when all its data is in its line and the previous write of its ID has acquired
its line (holds a tracker and has passed F2). It commits only after that
previous write has committed, so writes of one ID overlap their snoops and
memory work. Entering any earlier would let two IDs writing the same two lines
in opposite orders each hold a line that the other waits for, and would let a
write hold a line while its data could not arrive. Reads enter the buffer on
acceptance. The tracker hands a read's pool line to the port, which returns the
beats in order per ARID and then frees the line, so a read held by RREADY keeps
only its own line. Per-ID order is kept by a predecessor pointer per slot and a
last-slot table per ID, and line addresses and burst shapes sit in small
register files.

Both data paths move one beat per cycle (``make test-io``,
``io_unit_burst_rate``). The burst shape of the next write is
read from its register file while the current burst still takes beats, so
bursts follow each other without a gap. A W beat goes to the beat register
toward the data buffer, or to a skid register behind it when the data buffer
holds the beat register. WREADY is a register and falls once the skid register
is full.

The read side fetches the next burst the same way but starts at most one burst
every second cycle, so that RREADY does not reach the slot logic. Bursts of two
or more beats still follow each other without a gap. A beat passes a read stage,
which reads the data buffer for a data beat and holds the beat until the read
port grants it. An error beat passes the stage without a read, so it keeps its
place among the data beats. The half-line returns one cycle later and enters a
three-entry R FIFO of flip-flops (bz_fifo) whose head register drives the R
channel. A beat is issued only while fewer than three beats are owed to R,
which covers the three cycles from issue to the FIFO head, so every returning
read finds room.

Atomics and drain
-----------------

An atomic's tracker reserves one of four operand slots in bz_atomic before it
sends SendData and recalls every copy. A Sync operation other than SyncWrite
reserves its slot with ``atomic_send_operand`` low, and its operand then counts
as in at once. Once every SnpResp is in, it reads memory
unless a response announced dirty data. bz_atomic takes the AtomicData flit into
the slot of its HID. The execute port takes every request in the cycle it is
offered and writes the HID, line, operation, size, offset and sync fields to
the row of its slot in a register file, which is read when the operation
starts. Its read register holds the fields until the next start.
An operation whose operand is in is started round robin among the slots, so an
atomic whose memory read ended before its AtomicData arrived holds only its own
slot. The unit runs one operation at a time. It reads the half-line
from the data buffer, selects the lane, adds the low halves and compares the
halves in one cycle, adds the high halves and selects the result in the next,
and writes the value back under a byte mask to every lane of the beat. The old
value is kept in a second register file until the tracker asks for the CompData
flit, after the memory write has been accepted. A tracker whose memory read
failed skips the operation and asks for CompData once it holds its operand
slot and its SendData has been sent, and the result is parked in that slot
until AtomicData has arrived. The result port takes every request in the cycle it is
offered. A request whose operand is in is sent at once when the output is free
and no parked request is ready. Any other request is parked in the slot of its
HID with the node, txn and error bit of the flit, and a parked request whose
operand is in is picked round robin among the slots. The flit leaves two cycles
after it is picked, from the output register. A failed read that waits for a
late AtomicData therefore holds only its own slot, and the results behind it
leave. The slot is freed when its CompData is sent, so a late
operand never lands in the slot of a later atomic with the same HID. Operand,
compare value, execute fields and old value sit in register-file wrappers. The
old values take eight rows, of which four are used, because the ASAP7 wrapper
builds an array of four rows and 64 bits from 320 flip-flops. The tags, flags
and parked result fields are flip-flops, 24 for each slot.

A word operation (``atomic_exec_sync``) reads the half-line of its word like an
atomic, unless the memory read failed, and hands the old word to bz_sync. The
atomic unit holds every ``sync_op_*`` field from the handshake until
``sync_done_valid``, and bz_sync reads them there instead of keeping a copy. The
unit writes ``sync_done_word`` back under the byte mask of the word when
``sync_done_write`` is set, raises ``atomic_exec_done_valid`` with the changed,
err and deferred bits, and frees the slot, because no result request follows.
The sync value flits of bz_sync leave through the result output as CompData
with HID 0x7F. ``sync_dat_ready`` is a register that offers the output to
bz_sync whenever it is free, except for the one free cycle after a sync value
that left while an atomic result was ready, which goes to that result. An
atomic result therefore waits for at most one sync value before each result
ahead of it, and a sync value can leave every second cycle.

The drain engine (bz_drain) waits for the requests that were live at START.
It then enters a sync cancel for every masked agent whose deferred-read table
entry is valid, in agent order with one cancel read outstanding at a time,
starts the filter walk and enters a drain request for every entry that the
walk reports into the shared pool. Cancels and drain requests together are at
most four live at a time, and a drain recall follows its line's order like any
request. The filter lookup rejects copy requests from masked agents from the
start of the drain, and ``sync_refuse_mask`` makes bz_sync refuse their sync
reads.

When the walk ends, the engine takes a copy of the tracker live vector
(``trk_live``) and of the recall-entry valid vector, and clears a bit when that
tracker or recall entry goes idle. DONE sets once both copies are empty, no
drain request is counted and no masked agent has a valid table entry. Every
tracker live at the end of the walk is waited for, not only those that name a
masked agent. A transaction whose lookup has already rewritten the entry (an
atomic, an I/O write or a ReadUnique) can still be snooping a masked agent, and
the walk no longer finds that agent. A tracker stays idle for at least two
cycles before it is allocated again, so a tracker refilled after the walk never
holds DONE back. The wait at START works on the request-buffer live bits, and
there an entry refilled in the cycle it frees is waited for again, as the Drain
section of the specification allows.

Synchronization words
---------------------

A Sync request runs on a tracker like an atomic. The filter decides it as an
atomic (``BZ_ACT_RECALL_RD``, entry Invalid). The tracker sends SendData for a
SyncWrite only, recalls every copy and reads memory unless a holder returned
dirty data. It then hands the operation to the atomic unit with the sync
fields on the execute port. The atomic unit reads the half-line that holds the
word from the data buffer, passes the old word to bz_sync and writes the new
word back under a byte mask when bz_sync returns one. The tracker writes the
line to memory when the atomic unit reports that the word changed or when a
holder returned dirty data. It sends the Comp with the err and deferred bits
of the execute result, after the memory port has accepted the write when there
is one. A sync cancel (internal opcode 12, kind drain) takes the same path and ends
without a Comp.

bz_sync holds the deferred-read table, one entry per agent, and runs one word
operation at a time. The atomic unit waits for the result of each operation,
so a walk never meets another operation.

Unit ports
~~~~~~~~~~

The sync flow adds the ports below. Every output leaves a flip-flop or a
register-file read port.

.. list-table:: Tracker to atomic unit
   :header-rows: 1
   :widths: 32 8 60

   * - signal
     - dir
     - meaning
   * - ``atomic_send_operand``
     - to atomic
     - set with ``atomic_send_valid`` when an AtomicData flit will arrive for
       the slot (Atomic, SyncWrite). When it is 0 the slot counts its operand
       as in
   * - ``atomic_exec_sync``
     - to atomic
     - the execute request is a word operation of bz_sync
   * - ``atomic_exec_sync_op[2:0]``
     - to atomic
     - ``BZ_SYNC_OP_*``: read, take, write, clear or cancel
   * - ``atomic_exec_agent[5:0]``, ``atomic_exec_txn[3:0]``
     - to atomic
     - requester and its txn, or the agent of a cancel
   * - ``atomic_exec_slice_addr[35:0]``
     - to atomic
     - line of the operation
   * - ``atomic_exec_rd_err``
     - to atomic
     - the memory read failed, and the data-buffer line holds no valid data
   * - ``atomic_exec_done_changed``
     - from atomic
     - the word was written in the data buffer (with
       ``atomic_exec_done_valid``)
   * - ``atomic_exec_done_err``, ``atomic_exec_done_deferred``
     - from atomic
     - err and deferred of the Comp

.. list-table:: Atomic unit and bz_sync
   :header-rows: 1
   :widths: 32 8 60

   * - signal
     - dir
     - meaning
   * - ``sync_op_valid``
     - to sync
     - word operation request
   * - ``sync_op_ready``
     - from sync
     - word operation taken
   * - ``sync_op_code[2:0]``
     - to sync
     - ``BZ_SYNC_OP_*``
   * - ``sync_op_agent[5:0]``, ``sync_op_txn[3:0]``
     - to sync
     - requester and txn, or the agent of a cancel
   * - ``sync_op_slice_addr[35:0]``, ``sync_op_word[2:0]``
     - to sync
     - line and word index
   * - ``sync_op_old[63:0]``
     - to sync
     - the word as read from the data buffer
   * - ``sync_op_value[62:0]``
     - to sync
     - value of a SyncWrite
   * - ``sync_op_rd_err``
     - to sync
     - the memory read failed, so ``sync_op_old`` is not valid
   * - ``sync_done_valid``
     - from sync
     - one-cycle result of the operation taken last
   * - ``sync_done_write``, ``sync_done_word[63:0]``
     - from sync
     - the word is to be written with ``sync_done_word``
   * - ``sync_done_err``, ``sync_done_deferred``
     - from sync
     - err and deferred of the Comp
   * - ``sync_dat_valid``
     - from sync
     - a sync value is waiting to be sent
   * - ``sync_dat_ready``
     - to sync
     - the result output takes the sync value
   * - ``sync_dat_agent[5:0]``, ``sync_dat_txn[3:0]``
     - from sync
     - destination and txn of the value
   * - ``sync_dat_err``, ``sync_dat_value[62:0]``
     - from sync
     - err bit and value of the CompData

.. list-table:: bz_sync, drain engine, control block and event decoder
   :header-rows: 1
   :widths: 32 8 60

   * - signal
     - dir
     - meaning
   * - ``sync_valid[63:0]``
     - sync to drain
     - valid bits of the table, registered
   * - ``sync_refuse_mask[15:0]``
     - drain to sync
     - clusters whose sync reads are refused, zero while no drain is active
   * - ``cancel_read_valid``, ``cancel_read_agent[5:0]``
     - drain to sync
     - read of one entry's line for a cancel, one outstanding at a time
   * - ``cancel_read_ready``
     - sync to drain
     - the read is taken
   * - ``cancel_line_valid``, ``cancel_line_slice_addr[35:0]``,
       ``cancel_line_word[2:0]``
     - sync to drain
     - one-cycle answer to the read with the line and word index of the
       entry, which the drain engine puts in the cancel's offset
   * - ``sync_err_valid``, ``sync_err_cause[2:0]``
     - sync to control
     - error of a list, ``BZ_SERR_*``. ``sync_err_valid`` also goes to the
       event decoder as event 0x26
   * - ``sync_err_slice_addr[35:0]``, ``sync_err_word[2:0]``
     - sync to control
     - the word of the error, turned into a byte address by the control
       block
   * - ``sync_defer_evt``, ``sync_resume_evt``, ``sync_cancel_evt``
     - sync to event decoder
     - event pulses 0x23, 0x24 and 0x25

bz_sync
~~~~~~~

The valid bits of the 64 entries are flip-flops, because the drain engine and
the refusal check read all of them at once, and they drive ``sync_valid``. The
rest of each entry (``BZ_SE_*`` in ``bz_defs.vh``) is a row of a 64 x 56
register file (``bz_ram_1r1w``) with one read and one write port. The write
port belongs to the word operations, and the read port serves the word
operations and the drain engine's cancel reads. The atomic unit holds the
``sync_op_*`` fields from the handshake until ``sync_done_valid``, so bz_sync
keeps no copy of the line, the old word or the value.

An operation is taken in the idle state and decided in the next cycle from the
old word, the valid bits and ``sync_refuse_mask``. A refusal is decided before
a failed memory read is looked at, because it does not depend on memory. An
operation that needs a table entry then alternates between a read cycle and a
check cycle, in which the entry comes from the read register and is compared
with the line, word index, valid bit and previous link. The steps are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - operation
     - table accesses
   * - deferral, WAITERS = 0
     - requester's entry written in the decide cycle
   * - deferral, WAITERS = 1
     - TAIL entry read and checked, its next link rewritten when it passes,
       then the requester's entry written
   * - SyncClear of a list
     - HEAD entry read and checked
   * - resume walk
     - one read and one check per entry, from HEAD
   * - cancel
     - own entry read, cleared and its flit sent, then the previous entry and
       the next entry read and checked. A cancel in mid-list rewrites the next
       entry's previous link in its check cycle, then reads the previous entry
       again and rewrites its next link
   * - other operations
     - none

A new entry's next link names its own agent until a read is linked behind it.
A walk that follows such an unlinked next link in a corrupted list therefore
comes back to the entry it has just cleared and stops there with cause 2.

The walk reads an entry only while the value flit register is free or being
taken, so a passing entry can load its flit in its check cycle. It therefore
processes one entry every two cycles while ``sync_dat_ready`` stays high, and
the atomic unit can take a sync value every second cycle. A passing entry is
cleared in the cycle its flit is loaded, and an entry flit is never loaded
without that clear. The walk counts the entries it has passed and stops at
``BZ_SYNC_WALK_MAX``. With 64 agents that stop cannot be reached, because every
passed entry is cleared, and the unit testbench reaches it with a bound of four.

The result (``sync_done_*``) leaves a register one cycle after the last step.
``sync_op_ready`` is high in that cycle again. A cancel in mid-list leaves the
word as it was but still sets ``sync_done_write``, because an unlink counts as
a change of the word.

A cancel read gets ``cancel_read_ready`` from a register in a cycle in which the
word operation will not read, or after it has waited two cycles, when the
operation stalls for one cycle. The table answers in the next cycle with
``cancel_line_valid`` and the line from the read register, so a cancel read is
granted within three cycles of its request.

The old word that the atomic unit hands over for a cancel is the word at the
offset of the cancel's execute request. A cancel whose entry holds another word
index cannot check its links, and it logs cause 4 and leaves the word
unchanged, like any other failed link check. The cancel must therefore carry
the entry's word index in its offset.

Deadlock freedom
----------------

The argument follows the message-class rules of the reference thesis on
software coherence schemes (Protocol Correctness section).

* Inbound responses and data never wait on a buffer, because their space was
  reserved before they were asked for.
* Agents answer snoops without waiting on their own requests.
* Requests wait only for trackers and lines, and trackers finish using only
  snoops, responses, data and memory.
* Resources are taken in one order: buffer entry, tracker, way or recall entry,
  data-buffer line. No tracker holds a data-buffer line while it waits for a way
  or a recall entry, and the can-allocate check keeps a miss from reading
  memory before its way is certain.
* The recall engine always has a data-buffer line it can take.
* An I/O write takes its buffer entry only after its predecessor of the same
  ID holds its line and only with its data in hand, so per-ID order adds no
  cycle to the wait graph.

The legal-configuration sets of the same thesis become the invariants that the
checkers and the reference model assert: one writer or many readers per line,
a filter covering every line held, and every accepted request completing
exactly once with no write lost.

Unit outputs
------------

A signal between units leaves a flip-flop, or the clocked read port of a
register file where the table says so, with the exceptions given after the
table. The table lists every output of the request buffer, the filter and the
trackers that reaches another unit.
"Register file" means the output of a 1R1W register file read in the previous
cycle, shown through the copy that the port keeps while the receiver stalls.

.. list-table::
   :header-rows: 1
   :widths: 22 18 22 38

   * - output
     - to
     - leaves
     - reason
   * - ``in_ready``, ``io_ready``, ``drain_ready``
     - mesh ingress, I/O port, drain engine
     - flip-flop
     - the source turn is decided a cycle ahead (see Request buffer)
   * - ``dispatch_valid``, ``dispatch_idx``, ``dispatch_slice_addr``,
       ``dispatch_payload``, group copies
     - tracker
     - flip-flop
     -
   * - ``credit_valid``, ``credit_flit``, ``free_*`` credit returns,
       ``rb_live``, ``chain_append``
     - mesh egress, drain engine, control block
     - flip-flop
     -
   * - ``lookup_ready``, ``lookup_held``
     - tracker
     - flip-flop
     -
   * - ``init_done``, ``f1_valid``, ``f1_hid``, ``f1_set``, ``f2_valid``,
       ``f2_hid``, ``f2_set``, ``f3_*`` result fields and group copies,
       ``victim_*``, ``ecc_*``, ``scrub_set``, ``scrub_pass``, ``walk_end``,
       ``walk_set``, ``walk_hit_valid``, ``walk_hit_slice_addr``, event
       pulses
     - tracker, recall engine, control block, drain engine
     - flip-flop
     - ``f1_valid`` and ``f2_valid`` are the registered lookup-valid bits of
       their stages, and ``scrub_pass`` is registered one cycle after the
       last set reaches F3, which only delays the pass count
   * - ``inj_done``
     - control block
     - flip-flop
     - registered one cycle after the entry write that took the mask. The
       arm is still high in that cycle, so the registered pulse itself keeps
       a second entry from taking the mask, and no low cycle of ``inj_valid``
       is needed between two injections. An ECC_INJ write in the cycle of the
       entry write or in the cycle of ``inj_done`` keeps its own arm, because
       that ``inj_done`` reports the injection of the earlier arm. The control
       block registers the ECC_INJ write strobe for one cycle and ignores an
       ``inj_done`` that arrives with it.
   * - ``lookup_valid``, ``lookup_slice_addr`` and the other lookup fields
     - filter
     - lookup register (line and remove owner from register files), or the
       dispatch head register in the request buffer through a 2-to-1 select
     - the head looks up in the cycle of its dispatch (cycle 2 of the
       latency budget), and a register here would cost a cycle that the
       7-cycle limit does not have. The path starts at the head register in
       the request buffer and ends at the filter's hold, F1 and ready
       registers, and no ready returns along it.
   * - ``f1_way_block``, ``f1_recall_block``
     - filter
     - flip-flop
     - registered in every cycle for the access that may read the bank
   * - ``rd_slice_addr``, ``rd_tgt``, ``rd_txn``, ``rd_line``,
       ``mem_write_slice_addr``, ``mem_write_line``, ``job_la``, ``job_op``,
       ``job_exclude``, ``job_exclude_valid``, ``job_coarse``, ``job_ptr0``,
       ``job_ptr0_valid``, ``job_ptr1``, ``job_ptr1_valid``, ``job_vector``,
       ``job_fwd_tgt``, ``job_fwd_txn``, node and txn fields of ``rsp_flit``,
       ``send_data_header`` and ``atomic_result_header``, ``send_data_line``,
       ``atomic_exec_line``, ``atomic_exec_aop``, ``atomic_exec_size``,
       ``atomic_exec_offset``, ``atomic_exec_sync``, ``atomic_exec_sync_op``,
       ``atomic_exec_agent``, ``atomic_exec_txn``,
       ``atomic_exec_slice_addr``, ``atomic_send_operand``, deferred bit of
       ``rsp_flit``
     - memory port, snoop generator, mesh egress, data buffer, atomic unit
     - register file
     - the valid and the other fields of these ports leave flip-flops.
       ``rd_line``, ``job_fwd_tgt`` and ``job_fwd_txn`` pass an AND gate with
       the port's ``rd_to_buffer`` or forward flag register, so they are zero
       for a streamed read and a job that does not forward. The deferred bit
       passes an AND gate with the port's register that marks the final Comp
       of a Sync, because the other trackers leave stale bits in that
       register file
   * - ``free_idx``, ``take_db_line_release_line``, ``io_rdy_line``
     - request buffer, data buffer, I/O port
     - register file
     - read with every bookkeeping grant and shown in the next cycle without a
       held copy, which is the cycle of ``free_valid``,
       ``take_db_line_release_valid`` and ``io_rdy_valid``
   * - ``expect_snp``, ``expect_snp_last``, ``expect_ack``
     - response collector
     - flip-flop
     - entry registers loaded with the next state of the ack count and the
       completion-ack flag
   * - ``free_valid``, ``release_*``, the other ``rd_*``,
       ``mem_write_*``, ``job_*`` and ``take_db_line_*`` fields,
       ``send_data_*``, ``io_*``, ``atomic_*``, ``rsp_*``, ``drain_*``,
       ``trk_live``
     - request buffer, filter, memory port, snoop generator, data buffer,
       I/O port, atomic unit, mesh egress, drain engine
     - flip-flop
     - ``take_db_line_fixed_line`` is the slot register plus the constant
       base of the set-aside lines, which synthesis reduces to wires

In the other units every output leaves a flip-flop or a RAM read port,
except on the way into the control block.

* The event decoder (bz_ctrl_events) has no register. Its inputs are unit
  outputs and handshake terms that ``bz_home`` forms with AND gates (request,
  response, dispatch, AR and AW transfers, and trackers full), two of which
  take the block inputs ``m_axi_arready`` and ``m_axi_awready``. Its output
  ``evt`` ends at the control block's occurrence register.
* ``req_err_valid`` is formed in ``bz_home`` from the request transfer and the
  error code of the mesh ingress.
* ``drain_walk`` and ``drain_done`` of the drain engine are decodes of its state
  register.

A path from a unit register through the gates of ``bz_home`` and the event
decoder into the control block crosses two unit boundaries and logic that no
unit holds, so the port delays of the unit flows do not bound it. Only
``make synth`` times it, as part of the whole block.

Budgets
-------

Latency
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - work
   * - 0
     - request flit valid at ``s_req``, taken by the ingress register
   * - 1
     - line compare, buffer write, dispatch-queue bypass into the head
       register and its copies
   * - 2
     - tracker allocation, lookup taken with the registered
       ``lookup_ready``, F0 from the head register
   * - 3
     - F1
   * - 4
     - F2 decision into the filter's result registers and their copies,
       entry read-out into the F3 registers and their copies, data-buffer
       line reserved for a read that may be forwarded
   * - 5
     - F3, result applied from the copies of the group, command into the
       tracker's output register
   * - 6
     - read taken by the memory port, same-line check and AR register, or
       job taken by the snoop generator and expanded into its output register
   * - 7
     - ``m_axi_arvalid`` or ``m_snp_valid`` at the port

The unloaded path takes the full 7-cycle limit (``make test-top``,
``tgt_latency``: 7 cycles to AR valid and 7 cycles to the forwarded snoop). The
registered ready adds no cycle, because the filter takes the lookup in the
cycle it is offered, and the hold is used only when F4 writes the bank, which
cannot happen on an unloaded path. A lookup that meets a forced slot in cycle 2
would take 8 cycles, but a force needs 16 cycles with a due background read and
a lookup in every one of them, so it does not occur on an unloaded path. Every
register copy is loaded in the same cycle as the register it copies, so the
copies add no cycle. The cycle that the registered F2 decision adds is taken
back after the tracker. A read taken into an empty memory-port queue is checked
against the pending writes in the cycle it is taken and goes straight into the
AR register, and the snoop generator's output register drives the snoop channel
itself, so no egress register follows it. A ReadShared forwarded from its owner
meets the limit only because its data-buffer line is reserved at F2. The
tracker loads the request into its data-buffer output register
(``take_db_line_valid``) in cycle 4, the data buffer answers in cycle 5, and
the snoop job leaves F3 in that cycle with the line. F1 holds the macro
clock-to-output (0.22 ns), the bank select (about 0.3 ns) and the raw compare
(about 0.45 ns). SECDED correction (about 1.1 ns) is off this path, because F2
acts only on a row whose syndromes are all zero.

Throughput
~~~~~~~~~~

At 0.45 lines per cycle, 64 trackers allow 142 cycles per read miss. The
estimate is 5 cycles from tracker allocation to AR, 100 in memory, 2 to the
first data flit, one more beat, 10 to the agent, 10 for the completion ack and
2 to free, about 130 cycles. The R channel and the data egress run at 0.9
flits per cycle in that test, so the R skid buffer and the egress keep their
grant on the stream and pass one beat per cycle.

A lookup that meets an F4 write of its bank costs the port one cycle, as
described under Lookup entry. At full size this is at most one lookup in 16,
against the one lookup per line and the retries that the ``tgt_throughput``
run needs at 0.45 lines per cycle. A forced background read costs the port one
cycle, and one more when it meets a write of its own bank.

Flip-flops
~~~~~~~~~~

The limit is 30,000 flip-flops outside the macros. Queues, per-ID contexts,
tracker line addresses and snoop targets, the request buffer's payload and
second line copy, and the data buffer's lines sit in register-file macros
behind the RAM wrappers (see RAM mapping below).

The table gives the counts that ``make synth`` reports at full size on the RTL
of commit 3ca78a8, whose total of 29,450 is 550 under the limit. Against the
28,965 of commit 0847e6c, the record of surrendered write-back buffers added
485 flip-flops to the trackers. The response collector stays at 35, because
the netlist keeps no register of its own for ``evt_node``, which loads the same
field of the response flit as the credit-return agent. Before that, the recall
fence added 174 flip-flops to the trackers and 4 to the recall entries, the
second starve count and the read history of the background slot 7 to the
filter, and the request buffer lost the 2 bits of its source pointer. The same
target counted 28,782 on commit c134883, 28,717 on commit 4c1c2ea (33 fewer
than on commit c134883 in the filter and 32 fewer in the data buffer), and
29,853 on commit c606dbd, before the synchronization words.

Registering the lookup entry raised the counts of ``make synth`` by 231
flip-flops in the filter (160 of them in the copies of the F2 decision and
most of the rest in the hold), by 832 in the trackers (512 in the copies and
192 in the expectation registers) and by 452 in the request buffer, whose new
registers are listed under Request buffer. The early same-set flags and the
copy of the drain mask raised the filter's count by 31, and the input
register of inbound data flits raised the data buffer's by 275.

The tracker's buffer indices, requesters, txn IDs and data-buffer lines were
moved into register files after commit c606dbd (see Trackers), which adds 9
macros. The sync flow widened the execute port's register file instead of
adding entry flags, and the execute, slot and deferred-bit ports read their
register files again while they wait instead of keeping a copy, which adds two
more. Between commits c606dbd and 09da634 the tracker's count fell from 8,587
to 7,332 with these changes, the drain engine's rose from 218 to 318 with the
cancels, the control block's from 855 to 910 with the sync error log, and the
filter's from 4,481 to 4,516 with the per-entry copies of the F3 row bypass
select.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - unit
     - flip-flops
   * - mesh ingress
     - 720
   * - mesh egress
     - 334
   * - request buffer
     - 6,112
   * - filter pipeline
     - 4,556
   * - recall entries
     - 757
   * - trackers
     - 7,991
   * - snoop generator
     - 541
   * - response collector
     - 35
   * - data buffer
     - 1,951
   * - memory port
     - 2,268
   * - I/O port
     - 2,144
   * - atomic unit
     - 510
   * - drain engine
     - 318
   * - control block
     - 910
   * - bz_sync
     - 303
   * - total
     - 29,450

Clock
~~~~~

``make synth`` on the RTL of commit 3ca78a8 meets the 1,876 ps clock in setup
at both corners, timed on the synthesized netlist before placement and with
ideal clocks. The worst setup slack is +124.8 ps at the slow corner and
+744.9 ps at the fast corner. The worst path runs from the block input
``s_axi_arlen``, behind its input delay, into the I/O port's ``s_axi_arready``
register, and the worst path that starts at a register (+229.5 ps) runs from
the data buffer's input flit register into the write mask of its line register
file. The hold slack is +47.8 ps at the slow corner and -2.0 ps (total
-929.1 ps) at the fast corner, and the worst fast-corner hold paths run from
flip-flops into register-file inputs, which need 50 ps of hold. The flow repairs hold only after clock-tree synthesis, which the full
size is not run through.

RAM mapping
~~~~~~~~~~~

Every RAM is a bz_ram_* wrapper, whose simulation model is a plain array with
a registered read. The read data changes only at a read and keeps its value in
every other cycle, also in a cycle in which a one-port array is written. A
two-port read of the row written in the same cycle returns the old contents.
In the ASAP7 build the wrapper maps the array onto the PDK's macros, and a
two-port array is written under a bit mask in which a wr_mask bit of 1 writes
its bit. bz_ram_1r1w sets every mask bit, and bz_ram_1r1w_be sets the eight
bits of each byte from its byte enable. A one-port array of 256 rows takes
256 x 256 fakeram macros and
the narrowest macro that holds the rest of the row, and one of 64 rows takes
64 x 256 macros. A two-port array of up to 128 rows takes one 128 x 64
register file (fakeregfile) per 64 bits of width, with the pad bits never
written or read. A two-port array of at most four rows and at most 64 bits (one
macro column) is built from flip-flops instead (rows and read register),
because it would use four of the 128 rows of its macro.

The other two-port arrays are under 4,096 bits as well, but built from
flip-flops they would take their rows plus a read register, 30,403 flip-flops
at full size, which the limit cannot hold. They keep their macros for that
reason. The table lists every array at full size, with the layout size in
parentheses where it differs.

.. list-table::
   :header-rows: 1

   * - array
     - rows x bits
     - mapping
   * - filter bank (bz_sf_bank), 16 (1) banks
     - 256 x 815 (256 x 879)
     - 3 fakeram 256 x 256 and one 256 x 64 (256 x 128) per bank
   * - data buffer lines (bz_data_buf)
     - 64 x 256
     - 4 register files, bit mask from the byte enables
   * - data buffer output FIFO rows (bz_data_buf)
     - 1 x 280
     - 5 register files
   * - mesh ingress request FIFO rows
     - 6 x 68
     - 2 register files
   * - mesh ingress response FIFO rows
     - 6 x 30
     - 1 register file
   * - mesh ingress data FIFO rows
     - 2 x 280
     - 5 register files
   * - request buffer payload and line copy
     - 96 x 29, 96 x 36
     - 1 register file each
   * - tracker line copies with requester and txn ID (lookup, F3, job,
       memory read), line copies (memory write, read at the response
       collector's event for the surrendered-buffer record)
     - 64 x 42, 64 x 50, 64 x 50, 64 x 46, 64 x 36, 64 x 36 (16 rows)
     - 1 register file each
   * - surrendered-buffer record lines (bz_trk_surrender), one array per slot,
       five slots
     - 64 x 36 each
     - 1 register file each
   * - tracker job fields, atomic-execute fields, lookup owner
     - 64 x 35, 64 x 60, 64 x 6 (16 rows)
     - 1 register file each
   * - tracker operand flag (atomic slot), deferred bit (response)
     - 64 x 1 each (16 rows)
     - 1 register file each
   * - tracker requester and txn ID (response, data read-out, atomic
       result), buffer index
     - 64 x 10, 64 x 10, 64 x 10, 64 x 7 (16 rows)
     - 1 register file each
   * - tracker data-buffer line (memory read, memory write, data read-out,
       bookkeeping, atomic execute)
     - 64 x 5 each (16 rows)
     - 1 register file each
   * - memory port read context and line address
     - 72 x 17, 72 x 40 (24 rows)
     - 1 register file each
   * - memory port W FIFO rows
     - 1 x 289
     - 5 register files
   * - I/O port read burst shapes, read and write line addresses, write queue
     - 8 x 23, 8 x 36, 8 x 36, 8 x 27
     - 1 register file each
   * - atomic unit operands
     - 4 x 128
     - 2 register files
   * - atomic unit execute fields
     - 4 x 66 (4 x 64)
     - 2 register files (flip-flops)
   * - atomic unit old values
     - 8 x 64, four rows used
     - 1 register file
   * - deferred-read table (bz_sync)
     - 64 x 56
     - 1 register file

The full size has 125 macros: 64 in the filter, 25 in the trackers, 9 in the
data buffer, 8 in the mesh ingress, 7 in the memory port, 5 in the atomic unit,
4 in the I/O port, 2 in the request buffer and 1 in bz_sync, as ``make synth``
on the RTL of commit 3ca78a8 reports them by unit. The layout size has 63 in
``make synth-layout`` on the same RTL, with one filter bank of 4 and 3 in
the atomic unit.

Protocol models
---------------

Three Murphi models run under rumur with ``make model``, in six runs. The
message model (bz_msg, and bz_msg_4agent with four agents) follows one line
through the home and its agents with write-backs and recalls, and treats any
message that a state does not expect as an error. The pipeline model (bz_pipe,
and bz_pipe_2set with two sets sharing the recall entries) runs the filter
stages F0 to F4 cycle by cycle with the bypasses, claims, wait causes and
wake-ups above. The synchronization words model (bz_sync, and bz_sync_memerr
with failing memory reads) follows one sync word with its deferred-read table,
list and drain cancel. The models check ownership, data, order, deadlock and
that every request can complete. The Protocol models document describes
them.
