===================================
Siwa-SAU Design Review
===================================

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in
it. They worked concrete cases through it and reported only faults they
could show. A second reading of the plan and the requirements added the
cases marked R2. The Murphi models of the lock protocol and the lock-bank
pipeline (``make model``), run alongside the lock-bank RTL, added the cases
marked P. Every finding below was settled in the specification, and the
RTL follows it.

The table gives each failing case, its severity, the fix and the test or
run that covers it. A test named here is a top-level test of the testbench
(``make test``) unless it names a unit testbench or a protocol model
(``make model``).

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A drain acknowledgment completes R1's release and grants R2; a
       force-advance written in the next cycle advances the lock again,
       taking it from R2 or pushing ``serving`` past ``next``.
     - serious
     - A force-advance names the serving value read by the supervisor and
       is refused unless the lock is HELD or RELEASING at that value.
     - lock-bank unit test (force-advance cases); lock protocol model
   * - DR-2
     - R1 releases a lock with no waiters, the lock becomes free and R1
       releases again. A stale owner field accepts it and ``serving``
       passes ``next``.
     - serious
     - A release is accepted only from the owner of a HELD lock, and the
       owner is cleared when the lock becomes free.
     - lock-bank unit test (double release); ``bad_release``
   * - DR-3
     - R1's take is accepted and R1 is reset for one cycle before the take
       writes its wait entry. The take then leaves a ticket the restarted
       core does not know.
     - serious
     - Accepted requests of a requester in reset are killed before they
       execute.
     - ``req_reset``; lock-bank unit test (reset in every state)
   * - DR-4
     - Four drain acknowledgments in one cycle for locks of bank 0 need
       four writes into a bank event FIFO, and completions are lost.
     - serious
     - Completions stay in their release queue and are offered to the bank
       by age, then requester.
     - drain unit test; ``random_mixed``
   * - DR-5
     - Fabric build under response backpressure: four banks grant in one
       cycle with one message FIFO entry free, and grant messages are lost.
     - serious
     - The message FIFO takes four writes per cycle and a bank starts an
       advance only with an entry reserved.
     - ``fab_backpressure`` (long stalls while all four banks grant); fabric interface unit test
   * - DR-6
     - A canceled ticket blocks the requester's next take until it is
       skipped, also right after a requester reset.
     - minor
     - One wait entry and one canceled record per requester; a take is
       refused only for a busy entry or a pending ticket of the same lock.
     - lock-bank unit test (cancel into the record)
   * - DR-7
     - Fetch-adds two cycles apart on one word: the younger reads the SRAM
       while the older writes it and loses an increment.
     - serious
     - A write-back register holds the word written in the previous cycle
       as a forwarding source.
     - memory-lane unit test; ``same_word``
   * - DR-8
     - A second release after the drain request rose is not covered by the
       acknowledgment, and nothing raises the request again.
     - serious
     - The request rises whenever an uncovered release is queued and stays
       low one cycle after each acknowledgment.
     - drain unit test; ``parallel_release``
   * - DR-9
     - A waiter is granted in its take response cycle; the broadcast lands
       with the response and a core that watches later broadcasts waits
       forever.
     - serious
     - A waiting take response in flight is marked granted when its grant
       is broadcast in or before the response cycle.
     - ``random_mixed`` (take-response upgrade checked by the scoreboard)
   * - DR-10
     - A doorbell armed for a cycle late in a frame is skipped by an early
       frame pulse and never fires.
     - serious
     - In the reload cycle every armed doorbell of the old frame fires.
     - doorbell unit test (early pulse)
   * - DR-11
     - A release whose queue is full blocks another requester's take of a
       free lock in the same bank for a whole drain.
     - serious
     - A head that its bank cannot accept is passed over.
     - ingress unit test (release room)
   * - DR-12
     - A burst of starvation flags overflows the 16-entry event FIFO.
     - serious
     - Each flagged event waits in its own record (per requester or lock)
       for the FIFO, so a burst is delayed, not dropped.
     - fairness unit test (bursts larger than the FIFO); ``event_burst``
   * - DR-13
     - The doorbell unit was estimated at 80,000 cells, and its 32,768
       compare-register bits and 512 comparators come to far more.
     - minor
     - The 115,000-cell planning figure is replaced by the measured one.
       ``make synth`` gives 151,466 cells in the cluster build. Nearly all
       of them are the 512 64-bit compare registers with their load-enable
       multiplexers and output inverters, and the 512 64-bit equality
       compares with their reduction trees. The cluster build is laid out
       both at the layout size, with 4 doorbells per core, and at full size.
     - ``make synth`` (cell count); ``make pnr`` (layout size);
       ``make pnr-full`` (full size);
       ``doorbell_basic``, ``doorbell_corners`` and the doorbell unit test
   * - DR-14
     - The register-file macro has a write-mask pin that the plan said was
       absent.
     - minor
     - The RAM wrapper ties the mask to all ones.
     - memory-lane unit test
   * - R2-1
     - A release left in the queue from before a force-advance is
       acknowledged after the same core retook and released the lock. It
       passes the owner check and hands the lock over before the second
       critical section is drained.
     - serious
     - Each release-queue entry holds its ticket, and a completion acts
       only if ``serving`` still equals it.
     - lock-bank unit test (stale completion); lock protocol model
   * - R2-2
     - Releases of one core for two idle banks are offered one after the
       other from the queue head, so the second misses the 4-cycle
       hand-off.
     - serious
     - Each requester offers its oldest completion per bank, and entries
       leave the queue out of order.
     - drain unit test (parallel offers)
   * - R2-3
     - A late drain acknowledgment from before a block reset completes a
       release made after it.
     - serious
     - The L2 abandons a drain when its request falls and acknowledges at
       most ``drain_quiet_cycles − 1`` cycles later. Drain requests stay
       low that long after the block reset.
     - ``stale_ack``; lock protocol model
   * - R2-4
     - Fabric build: a request of a source held in reset blocks the shared
       request channel, or is kept and executed after the reset.
     - serious
     - The fabric interface takes and discards requests of a source in
       reset, with no state change and no response.
     - ``fab_reset``; fabric interface unit test
   * - R2-5
     - Fairness events held as pending bits lose their lock, ticket and
       wait when the wait entry is reused before the FIFO has room.
     - serious
     - The whole event is captured at the flag into a record per requester
       (waits) and per lock (holds); a flag that finds its record still
       queued is counted, not logged.
     - fairness unit test (record contents after the wait entry is reused); model self-test
   * - P-1
     - A force-advance of a RELEASING lock hands it to the next waiter before
       the old holder's writes are drained.
     - minor
     - Kept: a force-advance is a recovery action and gives no ordering for
       the old holder's writes, as the specification now states.
     - lock protocol model (visibility checked on every ordinary hand-off)
   * - P-2
     - After a force-advance and 256 further hand-offs during one drain, the
       old release's ticket matches again and the completion check passes.
     - serious
     - A force-advance of a RELEASING lock removes the overtaken release from
       the release queue; the ticket check stays as a second guard.
     - ``stale_release``; lock-bank and drain unit tests; lock protocol model
   * - P-3
     - A force-advance executed after ``serving`` has moved 256 steps since
       its inspect matches a later hold with the same serving value and
       revokes it. Skipped tickets count, so a few hand-offs can be enough
       at small ticket widths.
     - minor
     - Not fixed in hardware: the specification bounds the window in serving
       steps up to the command's execution.
     - lock protocol model (supervisor bounded as specified)
   * - P-4
     - A block-reset hold of drain requests shorter than the L2's late
       acknowledgment bound lets a stale acknowledgment complete a new
       release.
     - serious
     - The hold equals ``drain_quiet_cycles`` and the L2 bound is one less.
     - ``stale_ack``; lock protocol model
   * - P-5
     - A take whose execute cycle is the first cycle of its requester's reset
       writes a wait entry that the reset's cancel did not see.
     - serious
     - A request is killed if its requester is in reset in its execute
       cycle or before.
     - ``req_reset``; lock-bank unit test; lock-bank pipeline model
   * - P-6
     - A skip-loop lookup and a requester reset cancel write one wait entry
       in the same cycle, leaving a passed ticket in the canceled record.
     - serious
     - The lookup wins and the ticket is skipped; the reset leaves the record
       alone.
     - lock-bank unit test; lock-bank pipeline model
   * - P-7
     - A release accepted in the cycle the previous one executes finds the
       queue apparently empty and overflows it.
     - serious
     - Room counts the releases accepted in the previous cycle.
     - drain and ingress unit tests; lock-bank pipeline model

2 Job dispatcher
================

The job dispatcher's plan was reviewed in the same way, by a reviewer who
had no part in it and hunted faults in ordinary operation, at limits and
against the budgets. Every finding below was settled in the job dispatcher
interface specification, except where the fix column says otherwise. A test
named here is a top-level test of the dispatcher testbench (``make test``)
unless it names the queue's unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - JD-1
     - In the last cycle of frame F a submit asks for key (F+1):0. Its lead
       in key space is 3.9 million cycles, so it is accepted, but the frame
       pulse makes it due before its insertion and prefetch are done, and
       no offer cycle can be predicted.
     - serious
     - The offer rises at due + 2, or, for a job due in ``t + 3``, at
       ``t + 6``, the first cycle the pipeline allows. The job is reported
       late.
     - ``dsp_frame_end_key``
   * - JD-2
     - Head A is due and offered while its accelerator is busy. A submit
       brings a key 2^30 − 5 ahead of the time base, which against A's key
       looks earlier, so it is placed ahead of A and A's handshake removes
       the wrong job.
     - serious
     - Every entry keeps a sticky due mark, and a new job is placed behind
       every due entry, so the pairwise compare only meets keys inside the
       window.
     - ``dsp_far_key_busy``; queue unit test
   * - JD-3
     - The synchronization unit is reset and ``time_i`` drops to zero. A
       queued key reads as 126 frames past and is offered one cycle before a
       separately staged backward-step check flags the fault.
     - serious
     - The step compare runs on the registered time in the same cycle as the
       due compares, and a fault blocks every offer load of that cycle.
     - ``dsp_backward_step``
   * - JD-4
     - A drop-if-late job departs as a drop in the cycle its source's cancel
       executes. The cancel answers OK and frees the slot while the drop's
       end message is pending on it, so the job ends twice.
     - serious
     - A job counts as queued only until its offer loads or it departs. A
       cancel that meets either, or a fault, is refused with
       ``ST_NOT_QUEUED``.
     - ``dsp_cancel_meets``; queue unit test
   * - JD-5
     - Two accelerators start late jobs in one cycle with a late limit of
       zero. The event FIFO takes one event, and the other is neither logged
       nor counted, because it did not find the FIFO full.
     - serious
     - Every event not written in its own cycle, for any reason, is counted
       in ``LOST``.
     - ``dsp_late_all``
   * - JD-6
     - A 3-bit generation repeats after 8 reuses of a slot, so a late cancel
       of job 1 can remove job 9.
     - minor
     - The generation is 8 bits and slots are allocated round robin.
     - ``dsp_slot_reuse``
   * - JD-7
     - A forward step of 256 frames leaves the 31-bit key unchanged, and one
       of 128 frames or more turns due keys back into future ones.
     - minor
     - A forward step of 2^30 keys or more is a time fault.
     - ``dsp_forward_step``
   * - JD-8
     - A block estimated at 60,000 to 100,000 cells is laid out at full
       size, above the 40,000 cells at which the synchronization unit's
       layout was reduced.
     - minor
     - Not changed. The router on these machines takes 150,000 cells in
       about five minutes, and the 40,000-cell figure was wrong for it.
     - ``make pnr-dispatch`` (full size, 183,862 cells placed)
   * - JD-9
     - The end message carried the 64-bit start time, which needs 8,192
       flops that no table of the plan lists.
     - minor
     - The end message carries the lateness, saturated at 16 bits.
     - every top-level test (the scoreboard compares each end message)

3 Shared L2
===========

The shared L2's plan was reviewed in the same way, by a reviewer who had no
part in it and who read the requirements, the plan and the synchronization
unit's drain and requester-reset sections. Every finding below was settled
in the shared L2 interface specification. The Murphi models of the messages
and of the bank pipeline (``make model``), run before the tag pipeline and
trackers were written, added the cases marked LP. A test named here is a
top-level test of the L2 testbench (``make test``) unless it names the
bank's unit testbench or a protocol model.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - JL-1
     - An accelerator writes chunks 0 and 1 of one line in consecutive
       cycles. The second write reads the row before the first one's write
       lands and writes chunk 0 back to its old value. A ``READ_LINE`` right
       behind a ``WRITE`` likewise installs the old line in an L1 whose
       sharer bit is set after the write's decision.
     - serious
     - Every data read forwards at line granularity from the data-out and
       data-write stages and from the line written the cycle before, and
       then skips the macro read.
     - ``l2_jl1``; bank unit test; pipeline model
   * - JL-2
     - Cores 2 and 6 send ``READ_LINE`` of one line in consecutive cycles.
       Both read the empty sharer vector before either decision writes it,
       so the second write erases the first core's bit and a later write
       never invalidates that copy.
     - serious
     - The decision forwards its set's new valid bits and sharer vectors to
       the younger requests of the set in the tag-read and compare stages.
     - ``l2_jl2``; bank unit test; pipeline model
   * - JL-3
     - A miss picks a clean victim with no sharers. The victim's tracker
       ends at once, an accelerator writes the victim as a hit, and the
       miss's fill overwrites the way, so the write is lost. A second miss
       in the set can pick the same way.
     - serious
     - The victim is invalidated at the decision, the fill tracker reserves
       the set and way until its fill passes the decision, and victim choice
       skips reserved and held ways.
     - ``l2_jl3``, ``l2_ways_reserved``; bank unit test
   * - JL-4
     - A ``WRITE`` of 1 is parked behind a busy line. In the cycle before its
       re-admission a younger ``WRITE`` of 2 from the same port is admitted
       as new, passes the first one's decision, and is overwritten, so the
       line ends at 1.
     - serious
     - A request that parks on a line with park entries waits behind the
       youngest of them, and a re-admitted request keeps its entry until it
       has passed the decision. A request that parks again keeps its place.
     - ``l2_jl4``; bank unit test; pipeline model
   * - JL-5
     - A core releases a lock and goes on storing, so a count of writes in
       flight never reaches zero. A count frozen at the rise is emptied by a
       later hit while an earlier miss is in flight. A write discarded by a
       port reset or answered with an error hangs the drain.
     - serious
     - Two counts per port, one per drain epoch taken at the handshake. A
       rise flips the epoch and waits for the old count. A write leaves its
       count when performed, answered with an error or discarded. After an
       abandoned drain the next drain keeps its epoch until the abandoned
       epoch's count is empty and then flips, so its wait is bounded under
       any stream of stores.
     - ``l2_jl5``, ``l2_drain_idle``, ``l2_drain_abandoned_stream``
   * - JL-6
     - Two 1R1W 128 x 64 register files per bank hold 16 Kbit of sharer
       vectors where 8 Kbit are needed.
     - minor
     - Two 64 x 64 register-file macros per bank.
     - ``make synth`` (macro count)
   * - JL-7
     - With misses in all four banks in one cycle, the fourth AR cannot
       leave within 3 cycles of its decision, and a victim read or full
       write-back buffers delay the response after the last R beat.
     - minor
     - The miss targets hold for the uncontended miss, and the specification
       gives the arbitration for the rest.
     - ``l2_miss_timing``, ``l2_miss_arvalid``
   * - JL-8
     - An atomic on a line cached only by its requester must first
       invalidate that copy, so it cannot meet the fixed hit latency.
     - minor
     - The fixed latency covers writes and atomics on lines with no sharer
       to invalidate.
     - ``l2_smoke``, ``l2_atomics``
   * - JL-9
     - Invalidations formed at the decision can enter a core's queue two
       cycles ahead of a fill that left the decision earlier, so an L1 still
       waiting for the fill ignores the invalidation and installs the old
       line.
     - serious
     - Invalidations are offered to the output queues from the data-out
       cycle of the request that decided them, in bank order with the
       responses.
     - ``l2_jl9``; message model
   * - JL-10
     - After a port reset ends, a parked miss from before the reset answers
       with a tag that the core has already reused.
     - serious
     - Every admitted request carries its port's reset epoch, and a response
       from an older epoch is discarded. The epoch advances only at a reset
       that follows a handshake, and ready stays low while the next epoch
       holds a request in flight, so no run of resets reuses an epoch early.
     - ``l2_reset_parked``, ``l2_port_reset``, ``l2_reset_epochs``
   * - JL-11
     - The synchronization unit's fabric build has 32 drain requesters and
       the L2 has 20 ports, with no mapping.
     - minor
     - The L2 pairs with the cluster build. The fabric build's sources 20 to
       31 are acknowledged elsewhere in the SoC.
     - not testable at the L2's ports; stated in the specification
   * - LP-1
     - A core misses on a line and sends ``READ_LINE``, then writes the line
       with ``keep`` clear while it is pending. The fill carries the value
       from before the write, the line becomes valid, and a read hits a
       value older than the core's own write until the write's invalidation
       arrives.
     - serious
     - A write to a pending line marks it, and the fill of a marked line
       answers the read that missed and leaves the line invalid (L1 rule 2).
     - ``l2_model_pending_write``; message model
   * - LP-2
     - A request is decided in the cycle in which the tracker it parks on
       has its work done, or parks on the free trackers in the cycle in
       which a tracker ends. The wake-up has passed, so it is never
       re-admitted and its port stops.
     - serious
     - An entry that parks on a tracker whose work is already done, or on the
       free trackers in a cycle in which a tracker ends, is ready in the
       cycle after it parks and is re-admitted from ``d + 2``.
     - ``l2_model_late_parker``, ``l2_model_park_at_end``; bank unit test;
       pipeline model

4 Signals between the blocks
============================

The faults below were found after the synchronization unit and the job
dispatcher had been laid out, in a reading of every signal that crosses
between the three blocks, with one block in its block reset and the others
running, and of the layout constraints. Each was settled in the
specification of the blocks it concerns. A test named here is a top-level
test.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - XB-1
     - Core ``p`` releases a lock, ``drain_req_o[p]`` rises in cycle ``t``,
       the L2 flips the port's epoch in ``t`` and takes a ``WRITE`` of
       ``p`` in ``t``, and the unit's block reset falls late in ``t``. The
       request reaches the L2's epoch register, both store counts and the
       ingress epoch tag over paths of different length, so a split
       capture counts the store in one epoch and tags it with the other.
       A later drain of ``p`` is then never acknowledged, or acknowledged
       with the store in flight.
     - serious
     - The L2 captures ``drain_req_i`` in one register, and every drain
       rule reads that register. The flip and the acknowledgment move one
       cycle later (acknowledgment at ``t + 2`` with nothing outstanding).
     - ``l2_drain_fall_between_edges``; ``make crossings``
   * - XB-2
     - ``drain_ack_o`` was ``drain_req_i`` gated by a register, so a path
       ran from the unit's drain register through two cluster-wide wires
       and the L2's gate into the unit's acknowledgment cone. Each block's
       constraints budget its ports as if the other launched from a
       register, so neither timed the loop.
     - serious
     - ``drain_ack_o`` comes straight from a register. No output of a
       block depends combinationally on an input from another block.
     - ``make crossings``
   * - XB-3
     - The L2's block reset falls between clock edges while the unit runs.
       ``drain_ack_i`` falls within the cycle and reaches the unit's drain
       state, its completion offers and its oldest-entry picks, so a split
       capture can complete a release without lowering the request, or the
       reverse.
     - serious
     - The L2's acknowledgment register has no asynchronous clear. Its
       input is low in reset, so it clears at the first clock edge, and
       ``drain_ack_i`` changes only at clock edges.
     - ``make crossings``
   * - XB-4
     - The unit's block reset falls between clock edges. ``time_o`` falls
       to zero within the cycle and reaches the dispatcher's time register,
       its time step compare and its lead check. If the time register
       captures zero while the step compare captures the old time, no time
       fault is raised, and queued jobs whose keys read as past against
       zero are offered early.
     - serious
     - The unit's time base registers are cleared at a clock edge, so
       ``time_o`` changes only at clock edges. The dispatcher is unchanged.
     - ``make crossings``; the cluster and fabric scoreboards check
       ``time_o`` in every cycle from the first clock edge of a reset on
   * - XB-5
     - The layout constraints gave the virtual clock one latency at both
       corners, from the WC tree. An input's hold and removal checks at BC
       then launched 100 ps to 185 ps later than a neighbour's register on
       the same tree would, so a short input path that fails hold at BC
       passed sign-off.
     - serious
     - The early latency is the shortest insertion at BC and the late
       latency the longest at WC, each from the last run's clock tree
       report. The sign-off report gives the inputs' and the outputs' hold
       at each corner.
     - ``make pnr``, ``make pnr-full``, ``make pnr-dispatch``,
       ``make pnr-fabric``
