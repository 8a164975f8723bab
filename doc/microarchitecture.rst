=====================================
Siwa-SAU Microarchitecture
=====================================

1 Units
=======

``sau_core`` holds the units below and is wrapped by the two build tops.
Every unit takes the configuration struct as parameter ``Cfg`` and the
common clock ``clk_i`` and active-low asynchronous reset ``rst_ni``. The
transfer types are those of ``sau_pkg``. ``N`` is ``Cfg.num_req``, ``NB`` is
``Cfg.num_lock_banks`` and ``NL`` is the lane count (eight).

=================  =====================================================================
Module             Contents
=================  =====================================================================
``sau_ingress``    port queues with decode, error path, lane and doorbell round robin,
                   age-then-requester arbitration per lock bank
``sau_mem_bank``   two ``sau_mem_lane`` instances
``sau_mem_lane``   four-stage read-modify-write pipeline, forwarding, ALU
``sau_ram_1r1w``   RAM wrapper: flops below 4,096 bits, register-file macros above
``sau_lock_bank``  lock table, take, release, cancel, advance and skip loop, commands
``sau_waiter``     wait entries, canceled records, lookup ports, requester-reset cancels
``sau_drain``      release queues, drain handshake, completion offers and ages
``sau_resp``       response alignment to ``a + 4``, take-response upgrade, broadcast
``sau_timebase``   64-bit time base with frame reload
``sau_doorbell``   doorbell state, compares, claim, interrupt lines
``sau_regs``       APB slave and register map, supervisor commands
``sau_fairness``   wait and hold timing, event records, event FIFO and counters
``sau_fabric_if``  fabric build only: request table, virtual ports, response channel,
                   grant messages and the advance hold
=================  =====================================================================

``sau_core`` registers the requester resets into ``in_reset`` (reset value
all ones) and keeps a 32-bit free-running cycle counter ``stamp`` for hold
start times. Both are inputs of several units.

2 Timing contract
=================

Cycle ``a`` is the acceptance cycle of section 4 of the interface
specification. The ingress drives the accepted operation combinationally in
cycle ``a``; each target registers it at the end of ``a``. Results travel
to ``sau_resp`` as ``sau_result_t`` and must be valid in the cycle shown
below, as registered outputs of the target.

=====================  ===================  ====================================
Target                 Result valid in      Content
=====================  ===================  ====================================
error path (ingress)   ``a + 1``            status, data zero
lock bank              ``a + 2``            take, release and cancel responses
doorbell unit          ``a + 2``            doorbell and time responses
memory lane            ``a + 3``            old value
=====================  ===================  ====================================

``sau_resp`` loads the port response register at the end of ``a + 3``.
Targets kill their own work for a requester that is in reset in its execute
cycle or before. ``sau_resp`` drops every result of a requester in reset in
any cycle up to and including the response cycle.

3 Unit ports
============

3.1 sau_ingress
---------------

The ingress ports are listed below.

==================  =====  ==============================  ===============================================
Port                Dir    Type                            Meaning
==================  =====  ==============================  ===============================================
``req_valid_i``     in     ``[N]``                         port request valid
``req_ready_o``     out    ``[N]``                         port ready (queue room, not in reset)
``req_i``           in     ``req_t [N]``                   port request
``in_reset_i``      in     ``[N]``                         requester in reset
``lane_op_o``       out    ``sau_lane_op_t [NL]``          accepted memory operation, cycle ``a``
``db_op_o``         out    ``sau_db_op_t``                 accepted doorbell operation, cycle ``a``
``lock_evt_o``      out    ``sau_lock_evt_t [NB]``         accepted lock event, cycle ``a``
``lock_busy_i``     in     ``[NB]``                        bank accepts nothing this cycle
``err_o``           out    ``sau_result_t [N]``            error result, registered, ``a + 1``
``rel_room_i``      in     ``[N]``                         release queue has room
``rel_accept_o``    out    ``[N]``                         a release of this port accepted, cycle ``a``
``rel_cand_i``      in     ``sau_rel_cand_t [NB][N]``      oldest completion per bank and requester
``rel_pop_o``       out    ``[NB][N]``                     completion accepted by bank, one-hot by requester, cycle ``a``
``cmd_i``           in     ``sau_cmd_t``                   supervisor command, held until accepted
``cmd_age_i``       in     ``[AgeW]``                      supervisor command age
``cmd_accept_o``    out    1                               supervisor command accepted, cycle ``a``
``advance_hold_i``  in     ``[NB]``                        no completion or force-advance for this bank
==================  =====  ==============================  ===============================================

Each port queue keeps the steering fields of its head in a register beside
the storage: the target, the error status, a release flag and the lane and
lock bank decoded one-hot. The pop selects only these fields. The request
fields are read from storage at the read pointer.

Each port head keeps a saturating age counter that is zero in its first
cycle as head. A completion candidate carries its age from ``sau_drain``.
The bank picks the largest age, then the lower requester, then the
completion over the port head.

3.2 sau_mem_bank and sau_mem_lane
---------------------------------

``sau_mem_bank`` takes ``lane_op_i[2]`` and ``in_reset_i[N]`` and returns
``lane_res_o[2]``. ``sau_mem_lane`` has the same ports for one lane.

==================  =====  ======================  ==================================================
Port                Dir    Type                    Meaning
==================  =====  ======================  ==================================================
``op_i``            in     ``sau_lane_op_t``       operation, registered at the end of ``a``
``in_reset_i``      in     ``[N]``                 requester in reset
``res_o``           out    ``sau_result_t``        old value, valid in ``a + 3``
==================  =====  ======================  ==================================================

Stages: ``a + 1`` presents the read address, ``a + 2`` selects the operand
with forwarding, ``a + 3`` executes into the write-back register, and the
RAM is written from that register in ``a + 4``. Forwarding draws on the
execute stage, the write-back register and the register of the word written
in the previous cycle, so every operation sees the result of every operation
accepted before it. Writing from a register keeps the ALU off the write-data
pins of the four macros of a lane.

The execute stage and the forwarding select form a one-cycle loop, because
same-word operations issue back to back. The adder in it is a Kogge-Stone
network and the min and max compares reduce each 32-bit half as a tree,
since synthesis maps the plain operators in this loop to ripple chains.

3.3 sau_lock_bank
-----------------

``sau_lock_bank`` has a parameter ``BankId``.

==================  =====  ==========================  ==============================================
Port                Dir    Type                        Meaning
==================  =====  ==========================  ==============================================
``evt_i``           in     ``sau_lock_evt_t``          accepted event, registered at the end of ``a``
``busy_o``          out    1                           registered: accepts nothing this cycle
``in_reset_i``      in     ``[N]``                     requester in reset
``stamp_i``         in     ``[StampW]``                cycle counter for hold start
``rsp_o``           out    ``sau_result_t``            port response, ``a + 2``
``cmd_rsp_o``       out    ``sau_cmd_rsp_t``           supervisor command result, ``a + 2``
``grant_o``         out    ``sau_grant_t``             waiter granted, in the final loop step
``bcast_o``         out    ``sau_bcast_t``             registered broadcast, final step + 1
``rel_push_o``      out    ``sau_rel_push_t``          accepted release, in ``a + 1``
``rel_drop_o``      out    ``sau_rel_push_t``          release overtaken by a force-advance, ``a + 1``
``wait_entry_i``    in     ``sau_wait_entry_t [N]``    waiter table at the start of the cycle
``cancel_rec_i``    in     ``sau_cancel_rec_t [N]``    canceled records at the start of the cycle
``wait_set_o``      out    ``sau_wait_set_t``          take that waits, in ``a + 1``
``wait_cancel_o``   out    ``sau_wait_cancel_t``       cancel, in ``a + 1``
``lookup_o``        out    ``sau_lookup_t``            lock and ticket of the next loop step
``lookup_i``        in     ``sau_lookup_hit_t``        answer for the current step, registered
``consume_o``       out    1                           free the entry or record that was hit
``lock_table_o``    out    ``sau_lock_entry_t [64]``   registered lock table, for the fairness monitor
==================  =====  ==========================  ==============================================

A force-advance that acts leaves its lock RELEASING with no owner until the
final loop step, so the old holder's hold ends in its execute cycle.

The requester of an event is decoded into a one-hot select when the event is
registered. The table index is decoded there in two groups of bits, and the
execute cycle combines the groups into a one-hot entry select with one gate.
The lock entry and the requester's wait entry and record are read through
these selects. The loop keeps the select of its own lock, so the final step
writes that one entry without a decode.

A lookup is sent one cycle ahead of the step that uses it. In the check cycle
``a + 1`` it names the event's lock and ticket + 1, which is serving + 1
whenever the advance acts, and in each step it names the loop's lock and the
candidate + 1. ``lookup_o.valid`` is the busy register, so a lookup also goes
out in a cycle that no step follows, and its answer is then unused. The step
compares the candidate with next, reads the registered answer and raises
``consume_o`` in the same cycle.

3.4 sau_waiter
--------------

``sau_waiter`` holds one wait entry and one canceled record per requester.

==================  =====  ==========================  ==============================================
Port                Dir    Type                        Meaning
==================  =====  ==========================  ==============================================
``in_reset_i``      in     ``[N]``                     requester in reset
``wait_entry_o``    out    ``sau_wait_entry_t [N]``    registered table
``cancel_rec_o``    out    ``sau_cancel_rec_t [N]``    registered records
``wait_set_i``      in     ``sau_wait_set_t [NB]``     from each bank
``wait_cancel_i``   in     ``sau_wait_cancel_t [NB]``  from each bank
``lookup_i``        in     ``sau_lookup_t [NB]``       one lookup port per bank, for the next cycle
``lookup_o``        out    ``sau_lookup_hit_t [NB]``   hit, live WAITING of a requester not in reset
``consume_i``       in     ``[NB]``                    free what the registered lookup hit
==================  =====  ==========================  ==============================================

A hit that is not live (canceled record, CANCELED entry, or WAITING entry
of a requester in reset) is skipped by the bank. A requester reset cancels
the WAITING entry at the end of the cycle unless a bank consumes it in the
same cycle.

Each lookup port compares the lock and ticket with every entry and record in
the cycle of the lookup and registers, per requester, whether the entry or
the record holds the ticket and whether the entry is WAITING. The answer in
the next cycle is formed from these registers and ``in_reset_i`` of that
cycle. The registers stay exact because little can move the looked-up ticket
in between. Sets and cancels of a lock come only from its own bank,
which executes no event while its loop runs, and a consume frees the holder
of a different ticket. A requester reset is the one change, and it moves the
WAITING entry into the record, or marks the entry CANCELED when the record is
taken. The registers follow that move.

3.5 sau_drain
-------------

==================  =====  ==========================  ==============================================
Port                Dir    Type                        Meaning
==================  =====  ==========================  ==============================================
``rel_accept_i``    in     ``[N]``                     release accepted, cycle ``a``
``rel_push_i``      in     ``sau_rel_push_t [NB]``     release accepted by its bank, ``a + 1``
``rel_room_o``      out    ``[N]``                     queue room (section 5.4 of the specification)
``rel_cand_o``      out    ``sau_rel_cand_t [NB][N]``  oldest completion per bank, with its age
``rel_pop_i``       in     ``[NB][N]``                 completion accepted, one-hot by requester, cycle ``a``
``rel_drop_i``      in     ``sau_rel_push_t [NB]``     remove the requester's releases of this lock
``drain_req_o``     out    ``[N]``                     drain request
``drain_ack_i``     in     ``[N]``                     drain acknowledgment
==================  =====  ==========================  ==============================================

The completion offers come straight from registers, which are built without
the pop and the drop of the same cycle. In the cycle after a pop or a drop
on a bank, the offer register of that requester and bank may still name the
entry that left, and its valid bit is masked for that cycle. The bank is
busy in that cycle, because a pop is an accepted advance and a drop comes
from a force-advance that acts. The mask therefore delays no completion,
and the hand-off keeps its 4 cycles.

A push is held in a staging register for one cycle, which keeps the late
bank decision off the slot array. The register holds the pushing bank and the
slot chosen in the push cycle, and the entry is written to that slot at the
end of the next cycle. The staged entry counts as present for the room, the
rise and the drop, so the queue behaves at its ports as if the entry were
written at the end of the execute cycle. The lock and ticket of every bank's
push are registered once for all requesters. The room is counted from its own
copies of the staged push and of the slots that left, because it leaves the
unit toward the ingress arbitration.

3.6 sau_resp
------------

==================  =====  ==========================  ==============================================
Port                Dir    Type                        Meaning
==================  =====  ==========================  ==============================================
``in_reset_i``      in     ``[N]``                     requester in reset
``err_i``           in     ``sau_result_t [N]``        error results by port, ``a + 1``
``lock_rsp_i``      in     ``sau_result_t [NB]``       lock-bank results, ``a + 2``
``db_rsp_i``        in     ``sau_result_t``            doorbell result, ``a + 2``
``lane_res_i``      in     ``sau_result_t [NL]``       memory results, ``a + 3``
``wait_set_i``      in     ``sau_wait_set_t [NB]``     takes that wait, ``a + 1``, naming their lock
``grant_i``         in     ``sau_grant_t [NB]``        grants, for the take-response upgrade
``bcast_i``         in     ``sau_bcast_t [NB]``        broadcasts from the banks
``rsp_valid_o``     out    ``[N]``                     port response valid, ``a + 4``
``rsp_o``           out    ``rsp_t [N]``               port response
``bcast_o``         out    ``sau_bcast_t [NB]``        broadcast lanes
==================  =====  ==========================  ==============================================

The lock and ticket of every bank's wait-entry write are registered once for
all ports in ``a + 1``, and each port keeps only the bank that named it. In
``a + 2`` the port reads its take's lock and ticket from that register and
compares them with the grants.

3.7 sau_timebase and sau_doorbell
---------------------------------

``sau_timebase`` takes ``frame_pulse_i`` and drives ``time_o`` (64 bits),
``reload_o`` (high in the cycle after a pulse) and ``old_frame_o`` (the
frame number of the pulse cycle). Both frame increments start from
registers and are built as prefix trees, so the 41-bit carry never ripples.
The count registers have no asynchronous clear. The block reset clears them
at the first clock edge at which ``rst_ni`` is low, so ``time_o``, which the
job dispatcher samples in several registers, changes only at clock edges.
``sau_doorbell`` takes ``db_op_i``
(``sau_db_op_t``, registered at the end of ``a``), ``time_i``, ``reload_i``,
``old_frame_i`` and ``in_reset_i[N]``, and drives ``db_rsp_o``
(``sau_result_t``, ``a + 2``) and ``irq_o`` (one per core).

3.8 sau_regs
------------

``sau_regs`` is the APB slave. It drives ``cmd_o`` (``sau_cmd_t``) with
``cmd_age_o`` until ``cmd_accept_i``, takes ``cmd_rsp_i[NB]``, ``time_i``
and the fairness event interface, and drives ``sup_irq_o``. The address is
decoded in the setup phase and the register read in the access phase.

3.9 sau_fairness
----------------

``sau_fairness`` takes ``stamp``, the waiter table, the lock tables of all
banks in lock order and the class map and limits from ``sau_regs``. Each
wait entry counts its own length and is compared in cycle ``c − 1`` against
the limits and registered. For holds, ``stamp − limit`` is formed per class
in ``c − 1``, and each lock registers the bound of its class under the map
of ``c − 1``, so that in ``c`` it compares its hold start against a register
of its own, with no class select and no signal shared by all locks. The hold bounds and the
per-lock compare are each split into two 16-bit halves that work side by
side. The result is qualified with the entry still being WAITING or HELD
and not yet flagged, which sets ``starve_o`` for ``c + 1`` and captures the
event record. A record follows its item every cycle until it is pending, so
the flag compare does not feed its load, and a hold record forms its length
from the stamp directly. Records move into the event FIFO one per cycle by a
two-level priority pick.

The class and reflag counters are a three-stage pipeline. The flags of
cycle ``c`` are registered as one vector per class and one for reflags, each
vector is counted in slices of 32 items and the slice sums are totalled at
the end of ``c + 1``, and the totals are added into the 32-bit counters at
the end of ``c + 2``. Each
counter adds the lane total into its low bits, one more than the total has,
and the carry selects the upper bits either as they are or incremented from
the counter register. The
FIFO head, the counters and the event-logged pulse go to ``sau_regs``.

3.10 sau_fabric_if
------------------

``sau_fabric_if`` sits between the fabric channels and the per-source ports
of ``sau_core``. Its 64 table entries are FREE, QUEUED, ISSUED or DONE and
are taken lowest first. A linked list per source, with pointers to the
oldest entry in flight, the next to offer and the newest, offers each
source's requests to its core port in arrival order and matches the core's
responses back to their entries in program order. One round robin over the
table entries and the four bank message entries picks the transfer for the
response channel, which is held until it is taken. The round robin searches
groups of eight candidates side by side and then the groups, in the same
order as a single search. A bank's message entry
is written at the end of its grant cycle, and ``advance_hold_i`` of that
bank is high while the entry is full. Each source keeps its last delivered
waiting take response, so a grant sends a message exactly when that
response has already left.
