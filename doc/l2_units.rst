=================================
Siwa-SAU Shared L2 Unit Structure
=================================

1 Units
=======

The shared L2 is built from the units below. ``sau_l2`` instantiates one of
each and one ``sau_l2_bank`` per bank. Every unit takes the configuration
struct as its parameter ``Cfg`` and the port transfer types as type
parameters where it sees them. The transfer and unit interface types are in
``sau_l2_pkg``.

======================  ===============================================================
Module                  Contents
======================  ===============================================================
``sau_l2``              top: wiring, no logic beyond constant ties
``sau_l2_ingress``      port queues, decode and checks, per-bank round robin, reservation, port resets and epochs
``sau_l2_bank``         one bank: ``sau_l2_tag``, ``sau_l2_track`` and ``sau_l2_data``
``sau_l2_tag``          arbitration of the bank's sources, tag and sharer lookup, decision
``sau_l2_track``        line trackers, park buffer, re-admission, fill gathering
``sau_l2_data``         data macros, forwarding, merge, atomic ALU, responses, victim read
``sau_l2_resp``         output queues, bank merge, invalidation slots, discards
``sau_l2_drain``        drain epochs and counts, acknowledgments
``sau_l2_axi``          AXI4 master, read routing, write-back buffers, bus errors
``sau_l2_maint``        clean-all and flush-all walker
``sau_l2_regs``         APB4 registers, counters, error log, interrupt
``sau_atomic_alu``      the ten atomics, shared with the synchronization unit
``sau_ram_1rw``         one-port RAM wrapper (data and tag macros)
``sau_ram_1r1w``        1R1W RAM wrapper (sharer register files)
======================  ===============================================================

2 Unit interfaces
=================

Vectors indexed by port ``[P]`` or bank ``[B]`` are packed arrays with index 0
in the lowest position. ``P`` is ``num_ports`` and ``B`` is ``num_banks``. A
signal said to be in cycle ``c`` is valid during ``c`` and acted on at its
end. Unless a row says otherwise, outputs come from registers or from a
short path after them.

2.1 Ingress
-----------

``sau_l2_ingress`` holds one queue of ``port_queue_depth`` decoded requests per
port. A request enters its queue at its handshake and may be admitted from
the next cycle. Each bank's candidate is picked round robin over the ports
whose head is for that bank and is not held (section 6.2 of the
specification). A candidate is admitted in a cycle in which
``new_valid_o[b]`` and ``new_accept_i[b]`` are both high, and is then popped
and its response beats reserved.

=======================  =====  =======================  =====================================================
Port                     Dir    Type                     Meaning
=======================  =====  =======================  =====================================================
``req_rst_ni``           in     ``[P]``                  port resets, active low, used as synchronous levels
``req_valid_i``          in     ``[P]``                  request valid
``req_ready_o``          out    ``[P]``                  request ready
``req_i``                in     ``req_t [P]``            request
``in_reset_o``           out    ``[P]``                  the port is in reset this cycle (``!req_rst_ni``)
``reset_epoch_o``        out    ``[P][2]``               current reset epoch
``drain_epoch_i``        in     ``[P]``                  drain epoch a handshake in this cycle takes
``store_hs_o``           out    ``[P]``                  a ``WRITE`` or atomic handed over this cycle
``discard_o``            out    ``[P][2][3]``            stores discarded from the queue this cycle, per drain epoch
``room_i``               in     ``[P][4]``               free unreserved beats of each output queue
``reserve_o``            out    ``[P]``                  a request of the port admitted this cycle
``reserve_line_o``       out    ``[P]``                  it reserves 4 beats, else 1
``new_valid_o``          out    ``[B]``                  bank candidate valid
``new_req_o``            out    ``sau_l2_breq_t [B]``    bank candidate
``new_accept_i``         in     ``[B]``                  the bank admits a candidate this cycle; independent of ``new_valid_o``
``hazard_next_i``        in     ``sau_l2_hazard_t [B]``  the data hazard that ``hazard_i`` carries in the next cycle
``done_i``               in     ``sau_l2_done_t [B]``    requests ended in each bank, for the epoch counts
``hazard_i``             in     ``sau_l2_hazard_t [B]``  data hazard of the compare stage, read by assertions only
=======================  =====  =======================  =====================================================

The checks of section 3.5 of the specification are made as the request
enters its queue, and their status travels in ``sau_l2_breq_t.status``. An
error request is never held by the hazard.

The hold of each head is read from a register. It is formed one cycle
ahead from ``hazard_next_i`` for the head that the queue will have, which
keeps the bank's hazard off every path into the round robin. This relies on
``hazard_next_i`` being equal to ``hazard_i`` of the next cycle, and an
assertion compares the registered hold with the hold formed from
``hazard_i``.

2.2 Bank
--------

``sau_l2_bank`` has the parameter ``Bank`` (its index) besides ``Cfg``.

=======================  =====  ===========================  =================================================
Port                     Dir    Type                         Meaning
=======================  =====  ===========================  =================================================
``in_reset_i``           in     ``[P]``                      ports in reset
``new_valid_i``          in     1                            new request offered
``new_req_i``            in     ``sau_l2_breq_t``            new request
``new_accept_o``         out    1                            no higher source takes this cycle and park credit is left
``hazard_o``             out    ``sau_l2_hazard_t``          the compare stage's request when it may write
``hazard_next_o``        out    ``sau_l2_hazard_t``          the same of the tag-read stage, from its register
``bout_o``               out    ``sau_l2_bout_t``            data-out stage response
``bout_next_o``          out    ``sau_l2_bout_t``            valid, port, reset epoch and line size that ``bout_o`` carries next cycle
``done_o``               out    ``sau_l2_done_t``            data-out stage end of a request
``inv_o``                out    ``sau_l2_inv_t [P]``         invalidation offered to each core port
``inv_grant_i``          in     ``[P]``                      the offer to the port entered its slot this cycle
``inv_ack_i``            in     ``sau_l2_inv_ack_t [P]``     an invalidation of this bank is gone
``fill_req_o``           out    ``sau_l2_fill_req_t``        fill read request
``fill_req_ready_i``     in     1                            taken this cycle
``fill_beat_i``          in     ``sau_l2_fill_beat_t``       read beat for one of this bank's trackers
``wb_o``                 out    ``sau_l2_wb_t``              victim line into a write-back buffer, always taken
``wb_done_i``            in     ``sau_l2_wb_done_t``         write-back answered
``walk_i``               in     ``sau_l2_walk_t``            walker step offered
``walk_ready_o``         out    1                            the step is admitted this cycle
``walk_result_o``        out    ``sau_l2_walk_result_t``     the step's decision
``walk_busy_o``          out    1                            a tracker taken by a walker step is working
``events_o``             out    ``sau_l2_events_t``          counter events of this cycle
=======================  =====  ===========================  =================================================

The bank keeps its own count of free write-back buffers, taken at the
decision and returned by ``wb_done_i``, so ``wb_o`` always finds room.
``bout_o`` and ``done_o`` are valid in the same data-out cycle. A request
whose response is discarded still reports ``done_o``.

Inside the bank, ``sau_l2_tag`` runs stages 0 to 3, ``sau_l2_data`` stages 4
to 6, and ``sau_l2_track`` holds the trackers and the park buffer that the
decision reads and updates. The decision hands ``sau_l2_dreq_t`` to the
data path. Its ``offset`` field is address bits 5 to 2, ``set`` and ``way``
locate the line, and ``tracker`` names the fill's gather buffer or the
victim's write-back. The interface between ``sau_l2_tag`` and
``sau_l2_track`` is described in section 3.

2.3 Data path
-------------

``sau_l2_data`` has the parameters ``Cfg`` and ``Bank``.

=======================  =====  ===========================  =================================================
Port                     Dir    Type                         Meaning
=======================  =====  ===========================  =================================================
``dreq_i``               in     ``sau_l2_dreq_t``            request in the data-read stage
``fill_tracker_o``       out    3                            tracker of the fill in the data-out stage
``fill_data_i``          in     512                          that tracker's gathered line
``bout_o``               out    ``sau_l2_bout_t``            response, data-out stage
``done_o``               out    ``sau_l2_done_t``            request end, data-out stage
``wb_o``                 out    ``sau_l2_wb_t``              victim line, data-out stage
=======================  =====  ===========================  =================================================

2.4 Responses
-------------

``sau_l2_resp`` has the type parameter ``rsp_t`` and the ports below.

=======================  =====  ===========================  =================================================
Port                     Dir    Type                         Meaning
=======================  =====  ===========================  =================================================
``in_reset_i``           in     ``[P]``                      ports in reset
``reset_epoch_i``        in     ``[P][2]``                   current reset epochs
``bout_i``               in     ``sau_l2_bout_t [B]``        responses of the banks' data-out stages
``bout_next_i``          in     ``sau_l2_bout_t [B]``        their headers one cycle ahead
``inv_i``                in     ``sau_l2_inv_t [B][P]``      invalidation offers
``inv_grant_o``          out    ``[B][P]``                   offer taken into the port's slot
``inv_ack_o``            out    ``sau_l2_inv_ack_t [B][P]``  invalidation gone
``reserve_i``            in     ``[P]``                      reservation of an admitted request
``reserve_line_i``       in     ``[P]``                      4 beats, else 1
``room_o``               out    ``[P][4]``                   free unreserved beats
``rsp_valid_o``          out    ``[P]``                      response beat valid
``rsp_ready_i``          in     ``[P]``                      response beat ready
``rsp_o``                out    ``rsp_t [P]``                response beat
=======================  =====  ===========================  =================================================

2.5 Drain
---------

``sau_l2_drain`` has the ports below.

=======================  =====  ===========================  =================================================
Port                     Dir    Type                         Meaning
=======================  =====  ===========================  =================================================
``drain_req_i``          in     ``[P]``                      drain request level, read only by the request register
``drain_ack_o``          out    ``[P]``                      one-cycle acknowledgment, driven by a register without asynchronous clear
``drain_epoch_o``        out    ``[P]``                      epoch of a handshake in this cycle, flip included
``store_hs_i``           in     ``[P]``                      store handshakes
``done_i``               in     ``sau_l2_done_t [B]``        request ends
``discard_i``            in     ``[P][2][3]``                queue discards per epoch
=======================  =====  ===========================  =================================================

2.6 Memory port
---------------

``sau_l2_axi`` carries the ``m_axi_*`` ports of the top (section 9.1 of the
specification) and the ports below.

=======================  =====  ===========================  =================================================
Port                     Dir    Type                         Meaning
=======================  =====  ===========================  =================================================
``fill_req_i``           in     ``sau_l2_fill_req_t [B]``    fill reads
``fill_req_ready_o``     out    ``[B]``                      read taken into the AR register
``fill_beat_o``          out    ``sau_l2_fill_beat_t [B]``   R beats routed to their bank
``wb_i``                 in     ``sau_l2_wb_t [B]``          write-back buffer pushes
``wb_done_o``            out    ``sau_l2_wb_done_t [B]``     B responses routed to their bank
``bus_err_o``            out    ``sau_l2_bus_err_t``         a failed fill or write-back, once per burst
=======================  =====  ===========================  =================================================

2.7 Maintenance and registers
-----------------------------

``sau_l2_maint`` takes ``cmd_valid_i`` and ``cmd_i`` (``sau_l2_maint_e``) from
the registers, drives ``busy_o`` and a one-cycle ``done_o``, and per bank
``walk_o``, ``walk_ready_i``, ``walk_result_i`` and ``walk_busy_i``.
``sau_l2_regs`` carries the APB ports, ``irq_o``, ``maint_cmd_valid_o``,
``maint_cmd_o``, ``maint_busy_i``, ``maint_done_i``, ``bus_err_i`` and
``events_i [B]``.

3 Bank internals
================

3.1 Structure
-------------

``sau_l2_tag`` runs stages 0 to 3 and owns the tag macro, the sharer
register files and the valid, dirty and tree flops. ``sau_l2_track`` holds
the line trackers, the fill gather buffers and the park buffer, and changes
them only at the edges that end the arbitration and decision cycles.
``sau_l2_data`` runs stages 4 to 6. The types that pass between the units
are in the bank section of ``sau_l2_pkg`` and are listed below.

========================  ==============  ===========================================================
Type                      From            Contents
========================  ==============  ===========================================================
``sau_l2_trk_view_t``     trackers        per tracker: taken, excludes its way, line, set and way
``sau_l2_entry_view_t``   trackers        per park entry: taken and line, with the age matrix
``sau_l2_fill_offer_t``   trackers        the oldest gathered fill
``sau_l2_readmit_t``      trackers        the oldest ready entry and its request
``sau_l2_decide_t``       decision        up to two trackers taken, the fill passed, the park change
``sau_l2_dreq_t``         decision        the request of the data-read stage, from a register
========================  ==============  ===========================================================

3.2 Tag pipeline
----------------

The arbitration stage takes a gathered fill, else the oldest ready park
entry, else the walker step, else the ingress candidate. A re-admission or a
walker step that would read data is held while the compare stage holds a
possible writer of its macro pair. A re-admission is held only for another
line, and a walker step for any line of the pair. A held source gives the
cycle to the next one, and no younger park entry takes its place. The
trackers make the re-admission's hold themselves, because the path from the
park buffer through ``new_accept_o`` into the ingress is the longest of the
block. They compare every entry's line with ``hazard_next_o`` and register
the result, which is the hold against ``hazard_o`` in the next cycle. The
hold of an entry that parks at that edge is stale, but such an entry is
never ready in the cycle after its park.
``new_accept_o`` is high when no higher source takes the cycle and the free
park entries outnumber the new requests in stages 1 to 3.

The tag-read stage reads the set's row of the tag macro, 32 bits per way
with the tag in the low bits, and both sharer register files (four ways of
16 bits each). The tag macro has no write mask, so a fill writes the whole
row. Each fill tracker has a copy of its set's row, taken at the miss's
decision and patched by every later tag write of that set, and the fill
writes that copy with its own tag in its way.

The compare stage compares the eight tags, reads the valid, dirty and tree
flops of the set, and compares the request's line with every tracker and
park entry and its set with every tracker that holds or reserves a way. The
results are registered. The decision corrects them for the decision one
cycle ahead from a register of that decision's outcome: its new valid,
dirty, tree and sharer values when the set is the same, the trackers it
took, and the park entry it filled. The sharer files are written by every
decision with the set's whole row. The valid, dirty and tree flops are
written in the cycle after the decision from a copy of the decision
register, so the late outcome never reaches the enables of the 64 sets.
The compare stage takes the sharer row and the valid, dirty and tree bits
from the decision register when the sets match, because neither store holds
that decision yet.

The compare stage registers its same-set flag once for each group of
corrected state (valid, dirty, tree, and the sharers of each way). These
copies and the copy of the decision register carry the ``keep`` attribute,
so synthesis does not join them and no select needs a buffer tree. The free
trackers, the lowest free park entry and the lowest ways of a mask are
picked one-hot with their indexes ORed together, which synthesis builds
without a chain of muxes. The picks use no ``$onehot``, which the proof
front end does not take.

The decision takes the outcomes of the specification in order. The victim
is the lowest invalid way that is not excluded, else the tree's way when it
is not excluded, else the lowest way left. A way is excluded while a fill
reserves it or an invalidate or clean tracker holds its line. A miss also
never picks the way that the decision just before it wrote in the same set.
A request of that line two cycles behind the writer is not held in
arbitration, and if the line were evicted between them, that request would
miss and read a dirty victim of the writer's macro pair in the cycle of the
write. The tree has
``ways − 1`` node bits per set, numbered from the root as 1 with children
``2n`` and ``2n + 1``. A node bit of 1 points to the upper half, and a hit
or fill sets every node on its way's path to point away from it.

3.3 Trackers and park buffer
----------------------------

A tracker is taken at a decision and ends as listed below. A tracker that
ends frees its slot for the next decision.

==========  ====================================================  ===========================================
Kind        Work                                                  Ends
==========  ====================================================  ===========================================
Fill        read request, four beats, fill offer                  at the fill's decision, or when a beat fails
Invalidate  invalidations to the cores of its mask                when every one is acknowledged
Evict       invalidations and the write-back of a dirty line      when both are done
Clean       write-back                                            when the write-back is answered
==========  ====================================================  ===========================================

A fill tracker offers its read on ``fill_req_o`` from the cycle after its
decision. Of several, the lowest-numbered goes first, and an offered read
stays offered until it is taken. The gathered fill is offered in the cycle
after its last beat, the oldest tracker first. Invalidations are offered
from the cycle in which the taking request is in the data-out stage. A
granted invalidation waits for its acknowledgment, which may come in the
cycle of the grant. The trackers register the acknowledgments and count
them one cycle later, and a tracker's end is taken from its pending and
sent bits less the counted acknowledgments, never from the grant. The port
inputs reach both through the output queues, and the ends feed the
readiness of every park entry.

A park entry records its request, its line and what it waits for. An entry
waiting for a tracker is ready when that tracker's work is done (the fill
admitted, or the tracker ended), an entry waiting for the free trackers is
ready when any tracker ends, and a chained entry is ready once the entry
ahead of it has left. A new entry is written not ready. In the cycle after
its park it also reads its tracker's registers (ended, or a fill already
admitted), or a registered flag of a tracker end in the cycle of its park,
and is ready at the end of that cycle when either shows the work done. The
late outcome of the decision therefore reaches only the write enables of
the park. A fill whose beats carry an error marks every entry of its line
with the bus error, including one that parks in the same cycle.

The bank counts its free write-back buffers. A buffer is taken by the
decision that takes an evict or clean tracker with a write-back, and
returned by ``wb_done_i``.

3.4 Data path
-------------

``sau_l2_data`` holds the bank's 32 KiB in four one-port 256 x 256 macros,
arranged in two pairs. The low set bit picks the pair, and each access reads
or writes the whole 64-byte line, 32 bytes in each macro of the pair. The row
of a line is ``{set[5:1], way}``, and line bits 255 to 0 sit in the first
macro of the pair.

A request in the data-read stage reads its line when the decision performs it
(``READ``, ``READ_LINE``, ``WRITE`` and atomics) or when it carries a victim
for a write-back. Fills write the whole line and read nothing. The line is
written in the data-write stage from a register, so the macro data pins never
see the end of the ALU.

The line is taken from the pipeline, and the macros are not read, when a
writer of the same location is found in one of the places below. Writers are
fills, and ``WRITE`` and atomics that the decision performs. The youngest
writer is taken first.

=========================  ============================  ====================
Writer at the data read    Taken in the data-out stage   Register
=========================  ============================  ====================
in the data-out stage      from the data-write stage     ``write_line_q``
in the data-write stage    written the cycle before      ``written_line_q``
written the cycle before   written two cycles before     ``older_line_q``
=========================  ============================  ====================

Forwarding compares the location (pair and row) rather than the line address,
because the decision hands the data path a set and a way. Requests that only
read are not forwarding sources, since the macro holds the same line. Each
64-bit word of the old line has its own registered copy of the source
selects, so that no select drives the whole line.

Note that the third source is never needed for correct data. The macro
already holds a row written two cycles before the data-out stage when it is
read. It is kept because the specification forbids the macro read in that
case, and it costs one 512-bit register.

The data-out stage picks the old line, then the chunk (``offset[3:2]``) and
the 64-bit word (``offset[3:1]``). A ``WRITE`` merges its masked bytes into
the chunk. An atomic goes through one ``sau_atomic_alu``, with its operand and
compare value placed in the operated half in the data-read stage. A 32-bit
atomic operates on the upper half when ``offset[0]`` is set. A ``READ``
returns its chunk with the bytes outside the mask set to zero, and an error
response carries zero data.

3.5 Decisions
-------------

The bank makes the choices below where the specification leaves the
outcome open.

=====================================================  ====================================================================
Case                                                   Outcome
=====================================================  ====================================================================
Flush step on a clean line without sharers             needs a free tracker, else retried, and takes none
Walker step and a possible writer of its pair          held in arbitration for any line of the pair
Fill whose read fails                                  entries of its line at that edge answer ``L2_ST_BUS_ERR``, later ones refill
Victim of a miss right behind a write of its set       the written way is not picked (section 3.2)
Counter events                                         ``events_o`` is high in the cycle after the decision
=====================================================  ====================================================================

3.6 Checks run
--------------

The bank is checked by the bank testbench, which covers the data path, and
by the top-level tests. The results of the last runs are listed below. The synthesis figures of
the last table come from two sets of sources, because they moved between
runs that differed only in logic off the bank's paths.

=============================================  ==========================================================
Run                                            Result
=============================================  ==========================================================
Lint of the L2 build                           no warning from either tool
Elaboration check of the L2 build              passed
Bank testbench, full and formal size           1,212,824 checks passed, none failed
Bank testbench, Verilator                      1,207,260 checks passed, none failed
Top-level tests, simulator of record           64 runs passed, none failed
Top-level tests, Verilator                     64 runs passed, none failed
=============================================  ==========================================================

The synthesis report gives the worst setup slack of each bank unit below, on
the ideal clock of 2,222 ps with its 100 ps of setup uncertainty and before
any repair. The layout estimate meets the clock with 2 to 11 ps to spare in
every run.

=================  =================  =================  ==========================================================
Unit               Bank sources       Current sources    Worst path on the current sources
=================  =================  =================  ==========================================================
``u_tag``          +67.7 ps           +92.8 ps           tracker valid, through the decision, into the tracker take
``u_track``        +33.8 ps           −19.6 ps           tracker valid, through the free tracker picks, into the loads of the tracker fields
``u_data``         +60.5 ps           +181.7 ps          chunk offset, through the ALU, into ``write_line_q``
=================  =================  =================  ==========================================================

The first column is the bank's own commit, the second the current sources
(``make synth``). The bank's logic is the same in both, and an earlier build
of the same bank logic gave −56.5 ps and −128.0 ps. Synthesis spends on area the slack that it expects to be
spare by its layout estimate, and leaves the nets of the free tracker picks,
which load every field of two trackers, unbuffered before repair. The
deepest logic of the bank is the decision itself, from the tracker and set
state to the take of a tracker.

The formal size of the bank is linted by slang only, because Verilator warns
of index widths there that the shipped builds do not have.

4 Memory port, walker and register decisions
============================================

4.1 Memory port
---------------

``bus_err_o`` has two entries of ``sau_l2_bus_err_t``, fills in entry 0 and
write-backs in entry 1, because a fill and a write-back can fail in the same
cycle and each adds one to ``ERR_COUNT``. ``sau_l2_regs`` takes the same pair
as ``bus_err_i``.

The AR register has one skid entry, and ``fill_req_ready_o`` depends on that
entry alone, so ``ARREADY`` never reaches a bank. A fill request offered in
cycle ``d + 1`` is taken at its end and ``ARVALID`` is high in ``d + 2``.
An R beat taken in cycle ``c`` is on ``fill_beat_o`` of its bank in
``c + 1``, with its beat index counted per ID and its error bit set for
SLVERR or DECERR. A failed fill is reported once, after its last beat, with
the kind of its first failing beat.

A write-back buffer is held from the push on ``wb_o`` until its B response.
The AW of the lowest queued buffer of the bank picked round robin is loaded
when the AW register is free or being taken. W beats of a burst start no
earlier than the cycle after its AW handshake, so no W beat ever leads its
AW. ``wb_done_o`` is valid in the cycle after the B handshake.
``RREADY`` and ``BREADY`` follow ``rst_ni``.

4.2 Maintenance walker
----------------------

A bank admits walker steps back to back. Each step's result arrives at its
decision, and a step answered with retry rewinds the bank to that step. The
results of steps admitted after it are then ignored, and those steps are
offered again in order. A step performed twice in this way finds its line
clean or invalid the second time and changes nothing.

``done_o`` is high in the first cycle in which every bank has passed its last
step, no step is in flight and ``walk_busy_i`` is low, and ``busy_o`` falls
at the end of that cycle. The walker relies on ``walk_busy_i`` being high
from the cycle after a decision that takes a tracker.

4.3 Registers
-------------

The register unit makes the choices below where the specification leaves
the outcome open.

=====================================================  ==============================================
Case                                                   Outcome
=====================================================  ==============================================
Accepted ``MAINT_CMD`` write in access cycle ``c``     walker starts at the end of ``c + 1``, ``MAINT_STATUS.busy`` high from ``c + 1``
Fill and write-back error in one cycle, log empty      the fill is logged, both are counted
Error in the cycle of a write that clears the log      the error is logged
Log cleared                                            ``ERR_ADDR`` and ``ERR_INFO`` read zero
``ERR_INFO`` write with bit 0 clear                    no effect, ``PSLVERR`` low
``IRQ_STATUS`` bit set and cleared in one cycle        the bit stays set
Bank event in cycle ``c``                              its counter moves at the end of ``c + 1``
=====================================================  ==============================================

5 Testbench readings
====================

The top-level testbench reads the specification as below where it leaves a
case open. Each reading is the one that a requester or the memory system
can rely on, and each is checked in every test.

==================================================  ====================================================================
Case                                                Reading checked
==================================================  ====================================================================
Drain request low while an acknowledgment comes     allowed in the first two cycles in which the request is low, and only as the drain's first acknowledgment
Store leaving its drain count                       no later than the cycle before its first beat is on ``rsp_o``, and no earlier than its handshake + 6 or the cycle in which the beat 8 places ahead of it was taken, whichever is later
Store discarded by a port reset                     leaves its count no earlier than its handshake + 6 or the reset's first cycle, whichever is earlier, and has no later bound
Drain raised after an abandoned one                 acknowledged no later than the cycle after both the abandoned epoch's last store and every store handed over before the resulting flip have left their counts
Earliest drain acknowledgment                       after every store handed over ahead of the earliest possible flip has left its count
Abandoned drain                                     flipped when its latest flip lies before its fall, not flipped when its earliest flip lies after it, and otherwise taken to flip as late as the cycle before its fall
Error answers (codes 1 to 3) and per-line order     exempt, since they never park
``ST_BUS_ERR`` answer                               only for a request whose line had a failed fill during its lifetime
W beat and its AW                                   the W beat may share the AW's cycle, never lead it
``WRITEBACKS`` and ``MISSES`` at rest               equal to the bank's AW and AR bursts
``INVALIDATES`` at rest, no port reset              equal to the invalidation beats that the cores accepted
AR of a line                                        never while a fill or an unanswered write-back of the line is open
==================================================  ====================================================================

The reset epoch test (``l2_reset_epochs``) keeps each port's epoch as
section 11.2 of the specification gives it, and reads the ready rule as
below. The rest of the block is idle during these checks.

==================================================  ====================================================================
Case                                                Reading checked
==================================================  ====================================================================
Handshake while the next epoch holds a request      a failure up to 7 cycles after the last R beat of that request's fill
Request held back by the epoch rule                 taken no later than 11 cycles after the last R beat of the held request's fill
Request presented in the first cycle after a reset  taken unless a request of the next epoch can still be in flight, a discarded hit counting up to 9 cycles after its handshake
==================================================  ====================================================================

6 Bank testbench readings
=========================

The unit testbench of ``sau_l2_bank`` plays the ingress, the response unit,
the memory port and the walker, and reads the bank's ports as below where the
specification and section 2.2 leave a case open. Cycle ``s`` is the cycle in
which a new request is admitted (``new_valid_i`` and ``new_accept_o`` high),
and ``e`` the cycle of a fill's last beat on ``fill_beat_i``.

=====================================================  ====================================================================
Case                                                   Reading checked
=====================================================  ====================================================================
Response of a hit or an error request                  ``bout_o`` and ``done_o`` valid in ``s + 5``
Uncontended miss, ``fill_req_ready_i`` high            fill read taken in ``s + 4``, ``bout_o`` valid in ``e + 7``
``bout_o.data``                                        ``READ`` in bits 127 to 0, an atomic's old value in bits 63 to 0, zeros elsewhere
Admitted ``WRITE`` or atomic without error             ``hazard_o`` valid with its line and pair in ``s + 2``
Order of one line's answers                            admission order over all ports; error answers (codes 1 to 3) exempt
``ST_BUS_ERR`` answer                                  required when admitted before the failed fill's read was taken, allowed up to ``e + 8 + 2 × trackers``
Invalidation to a port in reset                        acknowledged in the cycle of its grant or the next; the bank may also drop it
Write-back of a line not written since its fill        a failure, because clean victims and clean lines are not written back
Refill of a line in a set not yet past ``ways`` lines  a failure, because a miss takes an invalid way first
Walker step result                                     ``walk_result_o`` valid 3 cycles after ``walk_ready_o``
Walker write-back results                              counted also for steps whose results are ignored after a retry
``events_o`` at rest                                   misses equal fill reads, write-backs equal ``wb_o`` pushes, atomics equal atomics answered OK, invalidations equal grants when no port was reset
Fill beats                                             one per cycle, a tracker's beats in order, the first 3 or more cycles after the read is taken
Write-back answer                                      6 or more cycles after the push on ``wb_o``
=====================================================  ====================================================================

7 Ingress, response and drain decisions
=======================================

7.1 Ingress
-----------

Each port queue is a ring of ``port_queue_depth`` entries, and its head
is the entry at the read pointer. The bank arbiters read registered flags
of the head instead of the entry: its line size, and for each bank whether
the head is for that bank and not held. A bank's round-robin pointer moves
past a port only when that port's candidate is admitted. The port resets
arrive late in the cycle, so each bank's search also finds the runner-up,
which takes the grant when the winner is in reset.

The pop comes from ``new_accept_i`` late in the cycle. It moves the read
pointer and selects the next value of each head flag, and it never reaches
the wide fields of an entry. The flags are decoded ahead of the pop for the
entry behind the head and for the arriving request, which becomes the head
when it enters an empty queue or one whose only entry is popped.

The hold bits are formed the same way. In every cycle the head, the entry
behind it and the arriving request are each compared with
``hazard_next_i``, and the pop picks the result for the head of the next
cycle. The registered bit then equals the hold that section 6.7 of the
specification gives for that head against the compare stage.

The in-flight count of a reset epoch runs from a request's admission to
its ``done_i``. A flag set by a handshake and cleared by an epoch change
records whether the port has handed over a request in its current epoch.
The epoch advances in the first cycle of a reset only while the flag is
set. ``req_ready_o`` is registered from the next in-flight count of the
epoch after the current one and is high only while that count is zero.
A handshake therefore leaves the next epoch empty, and no reset enters an
epoch with a request in flight.

The ingress makes the choices below where the specification leaves the
outcome open.

====================================================  ==============================================================
Case                                                  Outcome
====================================================  ==============================================================
First cycle after ``rst_ni`` rises                    ``req_ready_o`` low, and free to rise from the next cycle
``keep`` on an opcode other than ``WRITE``            cleared before the bank sees it
``keep`` on a ``WRITE`` from an accelerator           cleared before the bank sees it
``WRITE`` or atomic answered with an error            counted by ``store_hs_o``, so its ``done_o.store`` must be set
Winner and runner-up of a bank both in reset          no new request admitted by that bank in that cycle
Request handed over, then discarded by a port reset   counts as handed over, so that reset advances the epoch
====================================================  ==============================================================

7.2 Responses
-------------

A response on ``bout_i`` carries its first beat in data bits 127 to 0, and
a line response carries chunk ``j`` in bits ``128j + 127`` to ``128j``.
Write positions in the output queue are found from the registered write
pointer and each bank's offset behind it, so the data of every bank pass a
single select. Which banks enter a port's queue and their offsets are
registered a cycle ahead from ``bout_next_i``, the headers that the banks'
data-read registers hold. The epoch compare of that header reads the
ingress's epoch and port reset of the cycle before the response enters,
which equal the registered copies that the queue counts use. A copy lags
the ingress by one cycle after a port reset, and every response of that
cycle is dropped. It can only be of an older epoch, because the new epoch
has nothing in flight and a new request needs a handshake after the reset.

The response unit makes the choices below where the specification leaves
the outcome open.

====================================================  ==============================================================
Case                                                  Outcome
====================================================  ==============================================================
Response for a port in reset                          dropped at entry whatever its epoch, reservation returned
Response in the first cycle after a port reset        dropped at entry, reservation returned
Invalidation accepted by the core in cycle ``c``      ``inv_ack_o`` high in ``c``, slot takes a new offer from ``c + 1``
Offer to a port in reset                              granted at once, acknowledged in the next cycle
Slot held when a port reset begins in cycle ``r``     dropped, acknowledged in ``r + 1``
Offer in ``r`` from the bank of the dropped one       waits one cycle, because the bank's acknowledgment names one tracker
``room_o``                                            free unreserved beats at the end of the previous cycle
====================================================  ==============================================================

7.3 Drain
---------

Each port captures ``drain_req_i`` in one register, which the block reset
clears asynchronously, and every drain rule reads that copy. A request that
falls between clock edges is therefore seen by all rules from the same
cycle, and no other register and no output sees ``drain_req_i``. The drain
logic of cycle ``c`` sees the request of ``c − 1``. For a request that rises
in ``t`` it sees the rise in ``t + 1``, which is also the earliest flip, and
the acknowledgment is high no earlier than ``t + 2``.

Each port keeps its current epoch, a count per epoch and the state of its
drain. A drain that has risen but not flipped waits on the registered count
of the other epoch, so the flip never depends on a request ending in the
same cycle. ``drain_epoch_o`` is the current epoch, inverted in the flip
cycle, and is formed from registers only. The awaited count is the one
``drain_epoch_o`` does not name, and the acknowledgment is registered from
its next value while the registered request is high.

The acknowledgment register is the one register of the unit without an
asynchronous clear. The synchronization unit samples ``drain_ack_i`` in
several registers, so ``drain_ack_o`` must change only at clock edges, also
when ``rst_ni`` falls between them. While ``rst_ni`` is low the cleared
request register holds the input of the acknowledgment register low, and
the register clears at the first clock edge in reset.

Each port has the registers below.

==============  ======  =========================  ==========================================================
Register        Bits    Reset                      Contents
==============  ======  =========================  ==========================================================
``req_q``       1       asynchronous               ``drain_req_i`` of the cycle before
``req_seen_q``  1       asynchronous               ``req_q`` of the cycle before, for the rise
``epoch_q``     1       asynchronous               current epoch
``count_q``     2 × 4   asynchronous               stores outstanding per epoch
``pending_q``   1       asynchronous               a risen drain has not flipped
``waiting_q``   1       asynchronous               a flipped drain waits for its old epoch
``ack_q``       1       first clock edge in reset  drives ``drain_ack_o``
==============  ======  =========================  ==========================================================

The count width is that of the full configuration, where a port holds at
most ``port_queue_depth + out_queue_beats`` (12) stores.

The drain unit makes the choices below where the specification leaves the
outcome open.

====================================================  ==============================================================
Case                                                  Outcome
====================================================  ==============================================================
``drain_req_i`` already high when ``rst_ni`` rises    a rise in the first cycle, acknowledged in the third
Drain abandoned after its flip                        the epoch stays flipped
====================================================  ==============================================================
