Bludenz-HN design review
========================

The plan of the slice was reviewed before design work by working concrete cases
through it: operations meeting on the same state, full queues, errors and
resets in mid-operation, and recomputed budgets. Every fault found is listed
with its failing case and the change that removed it. DR-1 to DR-12 come from
the first pass over the plan, DR-13 to DR-18 from a second pass over the
fixed plan, and DR-19 and DR-20 from the review of the registered lookup
entry of the Architecture document. DR-S1 to DR-S6 concern the
synchronization words. Top-level tests run under ``make test-top`` and are
named drNN_short_name, tgt_name and, for the synchronization words,
sync_short_name. The filter pipeline unit tests run under ``make test-sf`` and
the request buffer unit tests under ``make test-rb``. ``make formal-rb``
proves per-line arrival order and bounded dispatch of the request buffer by
k-induction of depth 3 at 4 entries, 2 lines and 2 recall entries, and
``make formal``, which ``make ci`` runs, holds the same two proofs. ``make
model`` runs the message model (bz_msg, bz_msg_4agent), the pipeline model
(bz_pipe, bz_pipe_2set) and the synchronization words model (bz_sync,
bz_sync_memerr) outside ``make ci``, and ``make synth`` runs outside it as
well. The status column says what has been run and with what result. Every
top-level test named there is a row of ``dv/tests/top.list`` that
``dv/tests/known_issues.txt`` does not list, and passes in ``make test-top``
on commit 4fdca93.

.. list-table::
   :header-rows: 1
   :widths: 6 26 9 24 17 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - DR-1
     - A ReadShared picks as victim line V, held modified by agent A, in the
       cycle that a ReadUnique for V passes the line compare. The ReadUnique
       misses, reads stale memory and is granted while A still holds V
       modified.
     - data corruption
     - A lookup compares its line with the recall entries and with victims
       chosen by older accesses in F3 and F4, and on a match waits for that
       recall and looks up again.
     - bz_pipe, test-sf (lookup of a line being victimized),
       dr01_victim_in_flight, dr04_wait_recall_line
     - bz_pipe, test-sf, dr01_victim_in_flight and dr04_wait_recall_line
       pass.
   * - DR-2
     - A tracker frees with a waiter on its line while an older request for
       another line heads the tracker queue. The waiter's line has no holder
       and the waiter is never dispatched. A request chained on a recall is
       likewise never dispatched.
     - hang
     - A live request holds its line until it completes. Chains link live
       requests of one line in arrival order, and heads enter a FIFO dispatch
       queue when their line is stable or their recall ends.
     - formal-rb, test-rb, dr02_all_trackers_same_line, dr02_recall_chain,
       tgt_fairness_recall (fairness with the line under recall)
     - formal-rb, test-rb, dr02_all_trackers_same_line, dr02_recall_chain
       and tgt_fairness_recall pass.
   * - DR-3
     - With all trackers busy, a request reaching dispatch finds its line held
       and is appended behind a younger request for the same line.
     - wrong order
     - A request's place in its chain is fixed at acceptance and never
       changes at dispatch.
     - formal-rb, test-rb, dr02_all_trackers_same_line
     - formal-rb, test-rb and dr02_all_trackers_same_line pass.
   * - DR-4
     - Every recall entry is busy with victims of other sets and a miss in a
       full set waits for a recall entry that only wakes its own set. A
       wake-up can also arrive during a failed attempt, and newer misses can
       take a freed way ahead of the waiter.
     - hang, starvation
     - One recorded wait cause per tracker, woken by its matching event.
       Wake-ups during a failed attempt are kept, and waiters are served
       oldest first.
     - bz_pipe, bz_pipe_2set, dr04_all_ways_busy (way in the set),
       dr04_recall_entries_busy (any recall entry), dr04_wait_recall_line
       (recall of its own line), dr16_wait_cause_change (oldest first),
       tgt_fairness_recall, and the assertion ``a_way_source`` of
       ``bz_tracker_chk`` in every top-level test
     - bz_pipe and bz_pipe_2set pass, oldest-first service not modelled.
       dr04_all_ways_busy, dr04_recall_entries_busy, dr04_wait_recall_line,
       dr16_wait_cause_change and tgt_fairness_recall pass.
       ``a_way_source`` checks only the way cause: the oldest way waiter of a
       set may not wait 16 cycles while no other tracker of its set can free
       a way. No assertion checks that a tracker waiting for a recall entry
       or for the recall of its own line has a pending wake-up source. Those
       waits end only through the recall entries, whose completion is
       bounded by ``a_entry_done_in_bound``, and through the cycle watchdog
       of every test.
   * - DR-5
     - Two back-to-back misses in a set with one invalid way both install in
       that way. One entry is lost while its line is held, and a later
       ReadUnique makes two writers.
     - data corruption
     - F3 takes the newest row of the set, victim choice excludes ways hit by
       younger accesses, and a miss reads memory only when a way is certain.
     - bz_pipe, test-sf, dr05_rand_few_sets
     - bz_pipe, test-sf and dr05_rand_few_sets pass.
   * - DR-6
     - A forward (ReadOnce, I/O read or ReadShared) meets the owner's delayed
       WriteBack. The filter keeps the owner, its WriteBack later gets a
       SendData it cannot answer, or the dirty data never reaches memory.
     - hang, lost write
     - A snoop answered from the write-back buffer says so. The dirty data
       goes home except on a forward for unique, the home removes the agent,
       and the WriteBack completes without data.
     - bz_msg, bz_msg_4agent, dr06_wb_crossing_rs, dr06_wb_crossing_ru,
       dr06_wb_crossing_ro, dr06_wb_crossing_inv (SnpCopy of an I/O read and
       the other snoops of the I/O port), wbb_every_snoop
     - Model runs and the five top-level tests pass.
   * - DR-7
     - The drain recall of a line overtakes a masked agent's own fill of it,
       so the agent installs an uncovered copy. Or a masked agent reads a
       line behind the walk and DONE sets while it holds the line.
     - data corruption, hang
     - Drain requests go through line order, copy requests from masked agents
       get an error response from the start of the drain, and DONE waits for
       every tracker and recall entry that is live when the walk ends.
     - drain_copy_error, dr07_drain_masked_traffic, drain_one_cluster,
       drain_chain, drain_waits_io_snoop
     - drain_copy_error, dr07_drain_masked_traffic, drain_one_cluster,
       drain_chain and drain_waits_io_snoop pass. The last checks that DONE
       waits for an I/O write and an atomic that still snoop a masked agent.
   * - DR-8
     - The slice alone is reset while a memory read is outstanding, and the
       next read on that ID receives the old data. Agents still count their
       credits as used, and an access right after reset reads an
       unwritten filter row.
     - data corruption, hang
     - rst_n resets the whole coherence domain, and no inbound credit or AXI
       ready is given before the init walk has ended.
     - dr08_reset_mid_traffic, dr08_reset_first_cycle,
       dr08_io_first_cycle, and in every test the assertions
       ``a_ready_after_init`` and ``a_reset_outputs_low`` of
       ``bz_io_port_chk`` (AWREADY, WREADY and ARREADY low in reset and
       until the init walk ends) and ``a_credit_after_init`` of
       ``bz_mesh_ingress_chk`` (no inbound credit before the walk ends)
     - dr08_reset_mid_traffic, dr08_reset_first_cycle and
       dr08_io_first_cycle pass.
   * - DR-9
     - F1 needed about 2.2 ns and F2 about 2.0 ns against a 1.876 ns clock.
       Splitting both put the AXI read at cycle 8, over the latency limit.
     - missed target
     - Raw compare beside the syndromes in F1, action only on a clean row in
       F2, correction by write-back and replay, victim choice and encode in
       F3.
     - tgt_latency, make synth timing of the filter stages (outside make ci)
     - tgt_latency passes with 7 cycles to AR and to the forwarded snoop
       (limit 7) with the F2 decision registered at the filter's boundary and
       the cycle taken back in the memory port and the snoop generator, and
       still passes with the registered lookup ready. make synth at full size
       on the RTL of commit 3ca78a8 meets the clock with a worst setup slack
       of +124.8 ps at the slow corner, with the lookup ready a register and one
       copy of the F2 decision, F3 read-out and dispatch head per tracker group
       (Architecture, Clock), and gave +179.3 ps on commit c606dbd.
   * - DR-10
     - Tracker occupancy of 133 cycles left 9 cycles of margin against the 142
       allowed at 0.45 lines per cycle, less than the queueing on the R and
       data egress path at 0.9 utilisation.
     - missed target
     - R pass-through when the skid buffer is empty, trackers free in the
       cycle of the completion ack, dispatch payload read ahead.
     - tgt_throughput, tgt_throughput_jitter
     - tgt_throughput passes with 0.468 lines per cycle (limit 0.45) and
       tgt_throughput_jitter reports 0.452 (make test-top). The R
       pass-through was later replaced by a two-entry skid buffer with a
       registered RREADY, which costs one cycle per fill and still meets the target.
   * - DR-11
     - A pending-write table for 72 writers and the byte-valid masks overran
       their shares of the flip-flop budget.
     - missed target
     - Pending-write table of 16 entries with a wait when full, budget
       restated.
     - make synth flip-flop count by unit (outside make ci)
     - make synth counts 29,450 flip-flops outside macros at full size on
       the RTL of commit 3ca78a8 with every unit in (limit 30,000), with queues, per-ID
       contexts, line addresses and the data buffer's lines in register-file
       macros, and counted 29,853 on commit c606dbd, before the
       synchronization words.
   * - DR-12
     - Two I/O IDs write the same two lines in opposite orders. If each write
       enters the request buffer on arrival, each ID holds a line that the
       other waits for.
     - hang
     - A line write enters the request buffer only after the previous write
       of its ID holds its line.
     - dr12_io_crossed_writes
     - dr12_io_crossed_writes passes. Both IDs complete with their writes
       in AW order per ID.
   * - DR-13
     - An agent's write-back buffer answers a forward and keeps answering.
       A later group broadcast reaches it after the line has moved on and
       returns the stale data, which the home writes to memory.
     - data corruption
     - The first snoop answered from the buffer surrenders the data, and
       every later snoop is answered as no copy until the WriteBack completes.
     - bz_msg, bz_msg_4agent, dr13_wbb_surrender
     - Model runs and dr13_wbb_surrender pass.
   * - DR-14
     - Two accesses to one set three cycles apart. The younger reads the
       macro before the older writes it, compares its line against the stale
       row and acts on an entry that has just become a victim.
     - data corruption
     - An access in F1 takes the new row of an older same-set access in F4
       instead of the macro row, so spacings of one to four cycles all see the
       newest row.
     - bz_pipe (spacings 1 to 4)
     - bz_pipe passes.
   * - DR-15
     - Eight I/O writes hold their lines and trackers while their data has not
       arrived, and the data buffer is full of lines reserved behind those
       lines, so the W channel can never drain.
     - hang
     - Eight data-buffer lines are set aside for I/O writes in AW order, and a
       write enters the request buffer only with all its data in its line.
     - dr15_io_write_data_late
     - dr15_io_write_data_late passes.
   * - DR-16
     - The oldest way waiter is woken, finds the way gone and changes its wait
       to a recall entry. The next waiter, which could use a later way, is
       never woken. A global oldest-first rule also holds a miss whose own set
       has a way behind a waiter of another set.
     - hang
     - Oldest first among way waiters of one set only. The next-oldest waiter
       is woken whenever a waiter is served or changes cause, and a miss waits
       for a way only when its own set has none.
     - bz_pipe, dr16_wait_cause_change, tgt_fairness_recall
     - bz_pipe passes for kept wake-ups only. Oldest-first service and the
       change of cause are not modelled. tgt_fairness_recall and
       dr16_wait_cause_change pass.
   * - DR-17
     - Shared credits return to their agent on completion. Six idle agents
       each keep four, the pool is empty, every other agent is limited to its
       reserved credit, and a drain can never enter a request.
     - hang, missed target
     - Entries return to the pool on completion, idle agents return unused
       credits with CreditReturn, and drain requests take pool entries ahead
       of new grants.
     - test-rb (credit_shared, fair), dr17_idle_credit_return
     - credit_shared and fair pass under test-rb. dr17_idle_credit_return
       passes.
   * - DR-18
     - A miss at F2 sees one candidate way in a set with no invalid way and
       reads memory. A younger same-set access then hits that way, so at F3
       the miss has fill data and a data-buffer line but no way.
     - hang
     - With no invalid way left, each younger same-set access in F1 counts
       as taking one candidate way, and the miss waits before reading memory
       if none remains. A younger access in F0 that hits the victim finds it
       at its own F2 compare and waits for the recall.
     - bz_pipe, test-sf (miss with a younger hit at spacings 1 to 4),
       dr18_can_allocate
     - bz_pipe and test-sf pass. dr18_can_allocate passes.
   * - DR-19
     - Lookup B of bank k is taken while F4 writes bank k and enters the hold.
       In the next cycle a forced scrub read of bank j meets the F4 write of
       bank j, and accesses of bank j that read in the three cycles after it
       write again. The forced slot keeps B from reading although bank k is
       free, three F0 slots pass with no read, and ``lookup_ready`` is low for
       five cycles.
     - lost cycles
     - In a cycle in which the forced read meets a write of its own bank, the
       held lookup reads if its bank is free and the force stays for the next
       cycle.
     - test-sf (hold_meets_forced_scrub_own_bank,
       hold_meets_forced_walk_own_bank, hold_meets_forced_scrub,
       hold_meets_forced_walk), a_hold_bound and a_hold_forced in the filter
       checker
     - The four test-sf cases pass. With the own-bank write the held lookup
       waits one cycle and ``lookup_ready`` is low for two.
   * - DR-20
     - The head of a wait chain finishes and the dispatch queue is empty. Its
       successor is pushed into the queue in the cycle after the tracker
       decided, but its payload and line exist only in the request buffer's
       RAMs, so with the read-ahead it is read one cycle after the push and
       popped one cycle later. Every hand-over in a chain, and every head
       released by a recall, reaches a tracker two cycles later than before.
     - lost cycles
     - The RAM read of a successor, or of a head released by a recall, is
       issued in the push cycle from the link or block registers of the freed
       entry, so the head is valid two cycles after the free, as before the
       read-ahead. The Request buffer section gives the cost of every case.
     - test-rb (handover, recall_release), tgt_fairness,
       tgt_fairness_recall
     - handover and recall_release pass under test-rb with no cycle added.
       tgt_fairness and tgt_fairness_recall pass.
   * - DR-S1
     - Agent A holds line L modified with new data in word 1. B's SyncRead of
       full word 0 recalls L and A returns the dirty line. The word is
       unchanged, so nothing is written and A's store is lost. A SyncClear of
       an empty word and a refusal after the recall lose it in the same way.
     - data corruption
     - The line is written whenever the word changes or a holder returned
       dirty data, refusals after the recall included.
     - bz_sync, sync_dirty_line, sync_word_index
     - bz_sync passes under ``make model``, and a copy of the model without
       the fix fails (Protocol models, Synchronization words model).
       sync_dirty_line and sync_word_index pass.
   * - DR-S2
     - A word left from before a reset has tail 9. Agent 9 is deferred on W2
       with 12 behind it. A SyncRead of the stale word from agent 3 links
       9.next = 3, so the walk of W2 stops at 3 and agent 12 is never
       resumed.
     - hang, another word changed
     - A deferral checks the tail entry as the walk does. On failure it
       starts a new list holding the requester alone and logs the word.
     - sync_stale_word, sync_reset_stale_word, sync_reset_mid_walk
     - sync_stale_word, sync_reset_stale_word and sync_reset_mid_walk pass.
   * - DR-S3
     - After a reset a stale empty word has head 5. SyncClear leaves it,
       agent 3 is linked behind the stale tail, and the next SyncWrite stops
       at the head entry 5, which is not valid, so agent 3 waits forever.
     - hang
     - Software clears sync words after a reset with a zero write or
       SyncClear, and SyncClear zeroes a word whose head entry is not valid
       or names another word.
     - sync_reset_clear, sync_reset_mid_walk
     - sync_reset_clear and sync_reset_mid_walk pass.
   * - DR-S4
     - An I/O write zeroes a word on which agent 9 is deferred. A drain of
       its cluster enters a cancel whose link check fails, the entry stays
       valid and DONE never sets. A cancel whose memory read fails does the
       same.
     - hang
     - A cancel always clears its entry and sends CompData with err = 1. It
       repairs the word and the neighbours only when its read succeeded and
       the links check, and otherwise logs a sync error.
     - sync_cancel_errors, sync_corrupt_list, sync_drain_deferred,
       sync_cancel_walk_race
     - sync_cancel_errors, sync_corrupt_list, sync_drain_deferred and
       sync_cancel_walk_race pass.
   * - DR-S5
     - A sync read refused during a drain gets only Comp with err = 1, and
       one whose memory read failed gets only CompData with err = 1. An
       agent waiting for both messages never ends the read, and its limit of
       one sync read blocks it.
     - lost completion, hang
     - Every Sync operation gets exactly one Comp, which returns its credit.
       A refused one gets only that Comp with err = 1. Every other sync read
       also gets exactly one value CompData, at once, on resume, or with
       err = 1 after a failed read or a cancel.
     - bz_sync, bz_sync_memerr, sync_err_outcomes, sync_event_counts,
       sync_resume_overtake, with the completion checks of the agent model,
       the invariant checker and the port monitor of the sync error tests
     - bz_sync and bz_sync_memerr pass under ``make model``.
       sync_err_outcomes, sync_event_counts and sync_resume_overtake pass.
   * - DR-S6
     - The head's previous link has no defined value, and after a take the
       new head's link names the cleared take. A walk that checks it strands
       the list. The place of the value in a resume flit for words 4 to 7 was
       not given.
     - minor
     - The head's previous link is never checked, unlinking the head uses
       the word's HEAD field, and the value is in bits [62:0] of the data
       field at every word index.
     - sync_waiters_63 (takes in mid-list), sync_word_index and
       sync_dirty_line (word indices 0 to 7), sync_drain_deferred (cancel of
       a take at the head)
     - sync_waiters_63, sync_word_index, sync_dirty_line and
       sync_drain_deferred pass.
