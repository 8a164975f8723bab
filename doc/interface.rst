===========================================
Siwa-SAU Interface Specification
===========================================

1 Description
=============

Siwa-SAU is a synchronization and far-atomics unit for a cluster of 16 DSP
cores and 4 accelerators. It contains 256 ticket locks with a now-serving
broadcast, 32 KiB of banked memory for 32- and 64-bit far atomics, 32 timed
doorbells per core, a fairness monitor and an APB register port. Every
response, broadcast, interrupt and starvation flag appears on a cycle that
this document fixes, so a testbench can check cycles as well as values.

The block is synchronous to one clock (``clk_i``). It is shipped in two
builds from one configuration struct (``sau_cfg_t`` in ``sau_pkg``):

* The cluster build (``sau_cluster``) has 20 request ports, numbered 0 to 19.
  Ports 0 to 15 belong to the DSP cores and ports 16 to 19 to the
  accelerators. It drives the broadcast bus directly.
* The fabric build (``sau_fabric``) has one request channel and one response
  channel towards the cluster interconnect, with up to 32 source IDs.
  Now-serving changes arrive as messages on the response channel.

Throughout this document a requester is a port of the cluster build or a
source ID of the fabric build. Requesters 0 to 15 are the DSP cores, which
own the doorbells.

1.1 Cycle convention
--------------------

Cycles are numbered by the rising edge that ends them. A handshake in cycle
``t`` means that valid and ready are both high in cycle ``t`` and the
transfer is taken at the edge that ends it. An output said to be high in
cycle ``c`` is driven from a register loaded at the edge that ends cycle
``c − 1``.

1.2 Configuration
-----------------

The configuration constants are listed below. Formal runs use the reduced
values of the formal column. The layout column (``SauLayoutCfg``) keeps every
unit and pipeline depth of the cluster build with fewer requesters, locks and
doorbells, and is the smaller of the two sizes at which the cluster build
is laid out; the other is the full cluster build. Its two requesters are
both DSP cores.

============================  ========  ========  ========  ========
Field                         Cluster   Fabric    Formal    Layout
============================  ========  ========  ========  ========
``num_req``                   20        32        4         2
``num_cores``                 16        16        2         2
``num_locks``                 256       256       4         8
``num_lock_banks``            4         4         2         4
``ticket_bits``               8         8         4         8
``num_mem_banks``             4         4         1         1
``lanes_per_bank``            2         2         2         2
``words_per_bank``            1,024     1,024     8         256
``doorbells_per_core``        32        32        4         4
``num_classes``               4         4         4         4
``port_queue_depth``          4         2         2         4
``release_queue_depth``       4         4         2         4
``fabric_table_depth``        64        64        8         64
``event_fifo_depth``          16        16        4         16
``drain_quiet_cycles``        8         8         8         8
``age_bits``                  10        10        6         10
============================  ========  ========  ========  ========

2 Ports
=======

2.1 Cluster build
-----------------

The ports of ``sau_cluster`` are listed below. Vectors indexed by requester
are packed arrays with requester 0 in the lowest position.

=====================  =====  ====================  ===========================================
Port                   Dir    Type                  Description
=====================  =====  ====================  ===========================================
``clk_i``              in     1                     Cluster clock
``rst_ni``             in     1                     Block reset, active low (section 9.1)
``req_rst_ni``         in     ``[20]``              Requester resets, active low (section 9.2)
``req_valid_i``        in     ``[20]``              Request valid
``req_ready_o``        out    ``[20]``              Request ready
``req_i``              in     ``sau_req_t [20]``    Request
``rsp_valid_o``        out    ``[20]``              Response valid, one cycle
``rsp_o``              out    ``sau_rsp_t [20]``    Response
``bcast_o``            out    ``sau_bcast_t [4]``   Broadcast lanes, one per lock bank
``drain_req_o``        out    ``[20]``              Drain request to the L2
``drain_ack_i``        in     ``[20]``              Drain acknowledgment from the L2
``frame_pulse_i``      in     1                     Frame pulse, already synchronized
``time_o``             out    64                    Time base of the current cycle (section 7.1)
``db_irq_o``           out    ``[16]``              Doorbell interrupt per DSP core
``sup_irq_o``          out    1                     Supervisor interrupt
``starve_o``           out    1                     Starvation flag (section 11)
``psel_i``             in     1                     APB select
``penable_i``          in     1                     APB enable
``pwrite_i``           in     1                     APB write
``paddr_i``            in     12                    APB address (byte)
``pwdata_i``           in     32                    APB write data
``pstrb_i``            in     4                     APB write strobes
``pprot_i``            in     3                     APB protection (ignored)
``prdata_o``           out    32                    APB read data
``pready_o``           out    1                     APB ready
``pslverr_o``          out    1                     APB error
=====================  =====  ====================  ===========================================

A response channel has no backpressure. The cluster wires ``bcast_o`` to
every port.

Inputs are sampled at the rising edge of ``clk_i`` and must change only at
clock edges, except ``rst_ni``, which is asserted asynchronously (section
9.1), and ``req_rst_ni``, which the block registers before use (section
9.2). The L2 meets this for ``drain_ack_i`` also across its own block reset,
because it drives the acknowledgment from a register that its reset clears
at a clock edge. ``time_o`` changes only at clock edges, also when
``rst_ni`` falls between them, because the time base is cleared at the
first clock edge with ``rst_ni`` low. The other registered outputs, among
them ``drain_req_o``, go low as soon as ``rst_ni`` falls. No output depends
combinationally on ``drain_ack_i``.

2.2 Fabric build
----------------

The fabric build replaces the request and response ports and the broadcast
bus with the channels below. The other ports are those of the cluster build,
``time_o`` included, with ``req_rst_ni``, ``drain_req_o`` and ``drain_ack_i``
sized for 32 sources.

=====================  =====  ======================  =========================================
Port                   Dir    Type                    Description
=====================  =====  ======================  =========================================
``fab_req_valid_i``    in     1                       Request channel valid
``fab_req_ready_o``    out    1                       Request channel ready
``fab_req_i``          in     ``sau_fab_req_t``       Source, tag and request
``fab_rsp_valid_o``    out    1                       Response channel valid
``fab_rsp_ready_i``    in     1                       Response channel ready
``fab_rsp_o``          out    ``sau_fab_rsp_t``       Response or now-serving message
=====================  =====  ======================  =========================================

The fabric build is described in section 8.

3 Requests and responses
========================

3.1 Request fields
------------------

A request (``sau_req_t``) holds the fields below.

==========  =====  ==============================================================
Field       Bits   Meaning
==========  =====  ==============================================================
``op``      5      Opcode (section 3.2)
``size64``  1      Memory operations: 1 for 64 bits, 0 for 32 bits
``addr``    16     Byte address, lock number or doorbell selector
``data``    64     Operand, swap value, new value of a compare-and-swap, arm time
``cmp``     64     Compare value of a compare-and-swap
==========  =====  ==============================================================

A response (``sau_rsp_t``) holds a 4-bit ``status`` and 64 bits of ``data``.
A refused request returns its status with ``data`` zero and changes no state.

3.2 Opcodes
-----------

The opcodes and their targets are listed below. Any other value of ``op`` is
answered with ``ST_BAD_OP``.

===================  =====  ==========  ===================================================
Opcode               Value  Target      Operation
===================  =====  ==========  ===================================================
``OP_FETCH_ADD``     0x00   memory      old + data
``OP_FETCH_AND``     0x01   memory      old & data
``OP_FETCH_OR``      0x02   memory      old | data
``OP_FETCH_XOR``     0x03   memory      old ^ data
``OP_SWAP``          0x04   memory      data
``OP_CAS``           0x05   memory      data if old equals cmp, else old
``OP_SMIN``          0x06   memory      signed minimum of old and data
``OP_SMAX``          0x07   memory      signed maximum of old and data
``OP_UMIN``          0x08   memory      unsigned minimum of old and data
``OP_UMAX``          0x09   memory      unsigned maximum of old and data
``OP_TAKE``          0x10   lock bank   take a ticket (section 5.2)
``OP_RELEASE``       0x11   lock bank   release a held lock (section 5.3)
``OP_CANCEL``        0x12   lock bank   cancel the requester's wait (section 5.6)
``OP_DB_RING``       0x18   doorbell    set a doorbell pending
``OP_DB_ARM``        0x19   doorbell    arm a doorbell with a time
``OP_DB_DISARM``     0x1a   doorbell    disarm a doorbell
``OP_DB_CLAIM``      0x1b   doorbell    read and clear a core's pending doorbells
``OP_DB_ENABLE``     0x1c   doorbell    write a core's interrupt enable mask
``OP_TIME_READ``     0x1d   doorbell    read the time base
===================  =====  ==========  ===================================================

3.3 Status codes
----------------

The status codes are listed below.

=======================  =====  =================================================================
Status                   Value  Meaning
=======================  =====  =================================================================
``ST_OK``                0x0    Done
``ST_BAD_OP``            0x1    Unknown opcode
``ST_MISALIGNED``        0x2    Memory address not aligned to the operation size
``ST_RANGE``             0x3    Address, lock, core or doorbell out of range
``ST_WAIT_BUSY``         0x4    Take refused: the requester's wait entry is busy
``ST_OWN_LOCK``          0x5    Take refused: the requester owns the lock
``ST_CANCEL_PENDING``    0x6    Take refused: a canceled ticket of this lock is still pending
``ST_NOT_OWNER``         0x7    Release refused: the lock is held by another requester
``ST_NOT_HELD``          0x8    Release refused: the lock is free or already releasing
``ST_NO_WAIT``           0x9    Cancel refused: no wait on this lock
``ST_IN_RESET``          0xa    Doorbell operation refused: the target core is in reset
``ST_STALE``             0xb    Force-advance refused: lock free or serving value differs
=======================  =====  =================================================================

3.4 Decode and errors
---------------------

Every request is decoded when it enters its port queue. A request that can
be refused without touching state goes to the error path. The checks are
applied in the order below, and the first that fails gives the status.

#. ``op`` is not in the table of section 3.2: ``ST_BAD_OP``.
#. Memory operation with a word address ``w`` of
   ``num_mem_banks × words_per_bank`` or more (``addr[15]`` set in the full
   builds): ``ST_RANGE``.
#. Memory operation not aligned (``addr[2:0]`` nonzero for 64 bits,
   ``addr[1:0]`` nonzero for 32 bits): ``ST_MISALIGNED``.
#. Lock operation with ``addr[15:8]`` nonzero or a lock number of
   ``num_locks`` or more: ``ST_RANGE``.
#. Doorbell operation other than ``OP_TIME_READ`` with ``addr[15:9]``
   nonzero, a core of ``num_cores`` or more, or a doorbell of
   ``doorbells_per_core`` or more: ``ST_RANGE``. The doorbell number is not
   checked for ``OP_DB_CLAIM`` and ``OP_DB_ENABLE``, which ignore it.

The error path accepts a request in the first cycle in which it is at the
head of its port queue and answers with the common latency.

3.5 Address fields
------------------

The address is interpreted by target as shown below.

===========  ===========================================================================
Target       Fields of ``addr``
===========  ===========================================================================
memory       byte address ``addr[14:0]``; word ``w = addr[14:3]``; for 32 bits,
             ``addr[2]`` selects the upper half of the word (little endian)
lock bank    lock number ``addr[7:0]``; lock bank ``addr[1:0]``
doorbell     doorbell ``addr[4:0]``, core ``addr[8:5]``; ``OP_DB_CLAIM`` and
             ``OP_DB_ENABLE`` ignore the doorbell field; ``OP_TIME_READ`` ignores ``addr``
===========  ===========================================================================

Word ``w`` lies in memory bank ``w[1:0]``, lane ``w[2]`` of that bank and
row ``w[11:3]``. The eight lanes are numbered ``w[2:0]``. In a build of
another size, word ``w`` lies in lane ``w mod L`` of the
``L = num_mem_banks × lanes_per_bank`` lanes, and lane ``k`` belongs to
memory bank ``k mod num_mem_banks``.

4 Request path and timing
=========================

4.1 Port handshake
------------------

Each port is a valid/ready channel. The requester holds ``req_i`` stable
while ``req_valid_i`` is high and ready is low. ``req_ready_o[r]`` is high
when port queue ``r`` holds fewer than ``port_queue_depth`` requests and
requester ``r`` is not in reset. A request taken in cycle ``t`` is at the
head of its queue from cycle ``t + 1`` if the queue was empty, otherwise
from the cycle after the request ahead of it is accepted.

4.2 Targets and acceptance
--------------------------

Only the head of a port queue can be accepted, and it is accepted by exactly
one target: a memory lane, a lock bank, the doorbell unit or the error path.
Requests of one requester are therefore accepted in program order, one per
cycle at most. Every target answers in cycle ``a + 4`` when it accepted in
cycle ``a``, so responses of one requester return in program order and never
two in one cycle. With no contention a request taken in cycle ``t`` is
accepted in ``t + 1`` and answered in ``t + 5``.

The arbitration rules are:

* Each memory lane accepts one request per cycle. It picks among the heads
  that address it by round robin: the search starts at the requester after
  the one it last accepted, starting at requester 0 after reset.
* The doorbell unit accepts one request per cycle by the same round robin
  over the heads that address it.
* The error path accepts every erroneous head at once.
* Each lock bank accepts at most one event per cycle by age, then requester
  (section 4.3).

4.3 Lock-bank order
-------------------

The events offered to lock bank ``b`` in a cycle are:

* port heads holding a lock operation on bank ``b``;
* for each requester, its oldest release completion on bank ``b``
  (section 5.4);
* the supervisor command (section 10.3) when it names a lock of bank ``b``.

Each event carries a timestamp: for a port head, the first cycle in which it
is the head; for a release completion, the cycle after its drain
acknowledgment; for the supervisor command, the first cycle in which it is
offered. The bank accepts the event with the earliest timestamp. Ties go to
the lower requester number, with the supervisor counting as requester
``num_req``, and between a requester's own completion and port head, to the
completion. Timestamps ``2^age_bits − 1`` or more cycles old count as equal
to each other.

A release at a port head is offered only while its requester's release
queue has room (section 5.4). A head that is not offered, and an event
offered to a busy bank, keeps its timestamp and waits without holding up
other requesters.

A lock bank is busy while it runs a serving advance (section 5.5). It
accepts no event in a busy cycle.

5 Ticket locks
==============

5.1 Lock state
--------------

Lock ``l`` lives in lock bank ``l mod 4``. Each lock holds the counters
``next`` and ``serving`` (8 bits, counting modulo 256), an owner and a
state, which is one of:

* FREE: ``serving`` equals ``next`` and there is no owner.
* HELD: the owner holds ticket ``serving``.
* RELEASING: the owner has released and its drain is outstanding.

Each requester has one wait entry (FREE, WAITING or CANCELED, with a lock
and ticket) and one canceled record (FREE or CANCELED, with a lock and
ticket). After the block reset every lock is FREE with both counters zero,
and every wait entry and record is FREE.

A lock has at most one outstanding ticket per requester, so ``next −
serving`` never exceeds ``num_req`` and the counters never wrap onto an
outstanding ticket.

5.2 Take
--------

A take of lock ``l`` by requester ``r`` executes in cycle ``a + 1``. It is
refused, with no change, when:

#. the wait entry of ``r`` is WAITING or CANCELED: ``ST_WAIT_BUSY``;
#. ``r`` is the owner of ``l`` and ``l`` is HELD or RELEASING:
   ``ST_OWN_LOCK``;
#. the canceled record of ``r`` holds a ticket of ``l``:
   ``ST_CANCEL_PENDING``.

Otherwise the ticket is ``next`` and ``next`` is incremented. If ``l`` was
FREE, ``r`` owns it at once (HELD) and the response is granted. Otherwise
the wait entry of ``r`` becomes WAITING on ``l`` with the ticket.

The take response has ``ST_OK``, the ticket in ``data[7:0]`` and the granted
flag in ``data[8]``. A waiting take response is marked granted when the
broadcast of its lock with its ticket as serving value (or, in the fabric
build, the grant it would cause) is in or before its response cycle. A
requester that is told it waits therefore watches only the broadcasts after
its response. In the fabric build a now-serving message (section 8.2) can be
presented before the take response that reported the wait. A source keeps a
message of a lock whose take is outstanding as its grant.

5.3 Release
-----------

A release of lock ``l`` by requester ``r`` executes in cycle ``a + 1``. It
is accepted only when ``l`` is HELD and ``r`` is its owner. The lock
becomes RELEASING and an entry holding ``l`` and its ``serving`` value
enters the release queue of ``r``. The response has ``ST_OK``. A release of
a lock held by another requester is refused with ``ST_NOT_OWNER``. A release
of a FREE or RELEASING lock is refused with ``ST_NOT_HELD``. Neither changes
state, and neither causes a broadcast.

5.4 Release queue and drain handshake
-------------------------------------

Each requester has a release queue of ``release_queue_depth`` entries. The
queue has room in cycle ``c`` when its entries plus the releases of that
requester accepted in cycle ``c − 1`` are fewer than
``release_queue_depth``. An entry is written at the end of the release's
execute cycle.

The drain handshake of each requester is a level request and a one-cycle
acknowledgment.

* ``drain_req_o[r]`` rises in cycle ``c + 1`` when, in cycle ``c``, it is
  low, no acknowledgment arrives and the queue holds an entry that no
  request has covered. The rise covers every entry in the queue in cycle
  ``c``.
* An acknowledgment is taken in any cycle ``d`` in which ``drain_ack_i[r]``
  and ``drain_req_o[r]`` are both high. Every covered entry becomes a
  release completion, and ``drain_req_o[r]`` is low in cycle ``d + 1``.
  An acknowledgment while the request is low is ignored.
* A release completion is offered to its lock bank from cycle ``d + 1`` on,
  with timestamp ``d + 1``. Each requester offers its oldest completion for
  each bank, so completions for different banks proceed in parallel and
  entries leave the queue out of order. The entry leaves the queue when its
  bank accepts it.

The L2 drains the requester's earlier writes before it acknowledges. A
requester must hand every write that a release is to cover to the L2 no
later than the cycle in which it hands the release to the block. The L2
abandons a drain when the request falls without an acknowledgment and never
acknowledges later than ``drain_quiet_cycles − 1`` cycles after such a fall.
After the block reset every drain request stays low for
``drain_quiet_cycles`` cycles, so a late acknowledgment of a drain from
before the reset can never complete a release made after it.

5.5 Serving advance
-------------------

A release completion and a force-advance are serving advances. An advance of
lock ``l`` accepted in cycle ``a`` is checked in cycle ``a + 1``:

* A release completion of requester ``r`` with ticket ``t`` acts only if
  ``l`` is RELEASING, its owner is ``r`` and ``serving`` equals ``t``.
  Otherwise it retires with no effect. A force-advance removes the release
  it overtakes (section 10.3), so this check is a second guard against a
  stale release completing a later release of the same lock.
* A force-advance acts as section 10.3 states.

An advance that acts sets ``serving`` to ``serving + 1`` and runs the skip
loop, one step per cycle from ``a + 2``:

#. If ``serving`` equals ``next``, the lock becomes FREE and its owner is
   cleared. The loop ends.
#. If a WAITING entry of a requester not in reset holds ``l`` and
   ``serving``, that requester owns the lock (HELD), its wait entry is freed
   and its hold starts. The loop ends.
#. Otherwise ticket ``serving`` is canceled: it lies in a canceled record,
   in a CANCELED wait entry, or in a WAITING entry of a requester in reset.
   That record or entry is freed, ``serving`` is incremented and the loop
   takes another step in the next cycle.

With ``k`` skips the final step is in cycle ``a + 2 + k``. The broadcast of
the final ``serving`` value, on the lane of the lock's bank, is in cycle
``a + 3 + k``. The bank is busy from ``a + 1`` to ``a + 2 + k`` and accepts
its next event in ``a + 3 + k``. An advance that retires with no effect
keeps the bank busy in ``a + 1`` only.

With no contention and no skip the broadcast therefore appears exactly 4
cycles after the drain acknowledgment (``d + 1`` accepted, ``d + 4``
broadcast).

5.6 Cancel
----------

A cancel naming lock ``l`` by requester ``r`` executes in cycle ``a + 1``.
It is refused with ``ST_NO_WAIT`` unless the wait entry of ``r`` is WAITING
on ``l``. If the canceled record of ``r`` is FREE, the ticket moves there
and the wait entry becomes FREE. Otherwise the wait entry becomes CANCELED
and stays busy until its ticket is skipped. The response has ``ST_OK`` and
the canceled ticket in ``data[7:0]``.

5.7 Events that meet
--------------------

All events of one lock bank are serialized by the order of section 4.3, and
each sees the state that the events before it left. Every decision in a
cycle uses the tables as they stand at the start of that cycle. The cases
below follow from that.

* A cancel and the release completion that would grant the canceled ticket,
  offered in one cycle: if the cancel goes first, the ticket is skipped; if
  the completion goes first, the waiter is granted and the cancel is refused
  with ``ST_NO_WAIT``.
* A take of a lock whose advance is running waits, because the bank is
  busy.
* A requester reset and a skip-loop step that reaches the requester's
  WAITING entry in the same cycle: the ticket is skipped.
* A requester reset that finds its canceled record occupied at the start of
  the cycle leaves the wait entry CANCELED, even if a loop step frees the
  record in that cycle.
* Takes of one lock by several requesters get consecutive tickets in bank
  order.

6 Synchronization memory
========================

The memory holds 4,096 words of 64 bits. Its contents are not reset. Every
operation reads and writes the whole word; a 32-bit operation changes only
its half and leaves the other half as it was. All operations return the old
value: the whole word for 64 bits, and the old half, zero-extended, in
``data[31:0]`` for 32 bits. Compare-and-swap returns the old value whether
or not it stores.

A memory operation accepted in cycle ``a`` executes in cycle ``a + 3`` and
answers in ``a + 4``, and its write reaches the memory at the end of
``a + 4``. A later operation on the same word sees the result from its own
execute cycle on, whatever the distance. A block reset asserted in cycle
``a + 4`` or earlier discards the write, together with the response. Operations on one word take
effect in lane acceptance order, and each sees the result of every
operation accepted before it, including one accepted in the cycle before.
Operations of different requesters on one word are therefore linearizable
in acceptance order, and back-to-back operations on one word need no gap.

7 Doorbells and time base
=========================

7.1 Time base
-------------

The time base is a 64-bit count made of a 41-bit frame number (bits 63 to
23) and a 23-bit cycle count (bits 22 to 0). It is zero after the block
reset and increments every cycle. When ``frame_pulse_i`` is high in cycle
``p``, the time base in cycle ``p + 1`` is the frame number of cycle ``p``
plus one, with cycle count zero. The time base never moves back.
``OP_TIME_READ`` returns the time base of its execute cycle ``a + 1``, and
``time_o`` carries the time base of every cycle.

7.2 Doorbell operations
-----------------------

Each core has ``doorbells_per_core`` doorbells, each with a pending bit, an
armed bit and a 64-bit compare value, and one interrupt enable mask. Any
requester can operate on any core's doorbells. Doorbell operations execute
in cycle ``x = a + 1``.

====================  ==============================================================  ===================================
Opcode                Effect at the end of ``x``                                      Response ``data``
====================  ==============================================================  ===================================
``OP_DB_RING``        the doorbell fires in ``x``                                     zero
``OP_DB_ARM``         compare value and armed set; fires in ``x`` if the value is     zero
                      at or before the time base of ``x``
``OP_DB_DISARM``      armed cleared                                                   ``data[0]``: it was armed and had
                                                                                      not fired in ``x``
``OP_DB_CLAIM``       the pending bits of the start of ``x`` are cleared              those pending bits
``OP_DB_ENABLE``      enable mask set to ``data[D-1:0]``                              previous mask
``OP_TIME_READ``      none                                                            time base of ``x``
====================  ==============================================================  ===================================

The enable mask has one bit per doorbell (``D = doorbells_per_core``), and
response bits above it read as zero. An operation on the doorbells of a core
that is in reset in ``x``, other than ``OP_TIME_READ``, is refused with
``ST_IN_RESET``.

7.3 Firing and interrupts
-------------------------

A doorbell fires in cycle ``c`` when it is armed at the start of ``c`` and
the time base of ``c`` equals its compare value, or when it is rung in
``c``. In the cycle ``p + 1`` after a frame pulse, every armed doorbell
whose compare frame equals the frame of cycle ``p`` fires too, because the
reload skipped its compare value. Firing sets the pending bit and clears the
armed bit at the end of ``c``. A doorbell that is already pending stays
pending, so one delivery is seen once. A claim in the cycle in which a
doorbell fires returns the earlier pending state and leaves the new firing
pending. An arm executed in the cycle in which the doorbell fires by its old
compare value leaves it pending and armed with the new value, unless the
arm itself fires it.

``db_irq_o[k]`` is high in cycle ``c + 2`` when an enabled doorbell of core
``k`` is pending at the end of cycle ``c`` and core ``k`` is in reset in
neither ``c + 1`` nor ``c + 2``. It is low otherwise.

8 Fabric build
==============

8.1 Request channel
-------------------

The fabric build has one request channel and one response channel in place
of the 20 ports. Each request transfer carries a 5-bit source ID and a
6-bit tag besides the request fields. Each source is one requester, and
everything that sections 3 to 7 say of requester ``s`` holds for source
``s``.

``fab_req_ready_o`` is high in cycle ``c`` when the shared table of
``fabric_table_depth`` entries has a free entry at the start of ``c``, except
in cycle ``R`` after the block reset (section 9.1). A
request taken in cycle ``t`` is written into the lowest free entry, unless
its source is in reset in ``t`` or is not below ``num_req``: such a request
is taken and discarded. It
changes no state and gets no response, so a source held in reset never
blocks the channel.

Each source has a virtual port, which behaves as port ``s`` of the cluster
build with a queue of ``port_queue_depth`` entries. The table offers each
source's requests to its virtual port in arrival order, the oldest from
cycle ``t + 1`` on, so a request taken in ``t`` with nothing ahead of it is
taken by the virtual port in ``t + 1``, accepted by its target in ``t + 2``
and answered by the target in ``t + 6``. Requests of one source therefore
keep their order, also on one address. The table never holds up a source
behind another, and the channel stays ready while the table has room.

A request that reuses a source and tag still outstanding is accepted and
handled as any other, and both responses carry the same tag.

8.2 Response channel
--------------------

The response channel carries two kinds of transfers (``sau_fab_rsp_t``):

* A response (``kind = FAB_RSP``) with the request's source and tag and the
  response of section 3. A response that the target gives in cycle ``r`` is
  pending from ``r + 1``. Its table entry is freed at the end of the cycle
  in which the response is taken from the channel.
* A now-serving message (``kind = FAB_SERVING``) to a waiter granted by a
  serving advance, with the lock in ``data[7:0]`` and the ticket in
  ``data[15:8]``, tag zero and status ``ST_OK``. It is pending from the
  cycle after the final loop step, the cycle in which the cluster build
  broadcasts. No message is sent when the waiter's take response is marked
  granted (section 5.2). Free locks and skips send nothing.

The channel is valid in every cycle in which a transfer is pending, except
when the only pending transfers are responses not yet presented whose
sources are in reset (section 8.3). A transfer once presented stays
unchanged until ``fab_rsp_ready_i`` is high. When no transfer is presented
from an earlier cycle, the channel presents the first pending transfer in
round-robin order over the table entries 0 to ``fabric_table_depth − 1`` and
then the message entries of lock banks 0 to ``num_lock_banks − 1``. The
search starts after the transfer presented last, at table entry 0 after the
block reset.

Each lock bank has one message entry, which is freed at the end of the cycle
in which its message is taken from the channel. In the fabric build a
release completion or a force-advance is offered to its lock bank (section
4.3) only while that bank's message entry is empty at the start of the
cycle, so a grant message is never lost under backpressure.

8.3 Source reset
----------------

A source reset (``req_rst_ni[s]``) has the meaning of section 9.2. In every
cycle in which source ``s`` is in reset, its table entries are freed at the
end of the cycle: requests not yet taken by the virtual port, requests in
flight in the block, and responses not yet presented on the channel. Such a
response is not presented in that cycle, even when no other transfer is
pending. A response already presented stays until it is taken, because a
presented transfer never changes, and a now-serving message already pending
for ``s`` is still sent.

9 Resets
========

9.1 Block reset
---------------

``rst_ni`` is asserted asynchronously and released synchronously to
``clk_i``, and it stays low across at least one rising edge of ``clk_i``,
at which the time base is cleared. It clears all control state: port queues, lock and waiter
tables, release queues, drain requests, arbitration pointers, doorbell
pending, armed and enable bits, the time base (at the first clock edge with
``rst_ni`` low, section 2.1), the fairness monitor and the registers. The memory and the doorbell compare values are not reset, and a
memory write still in flight is lost (section 6). Let
cycle ``R`` be the first cycle with ``rst_ni`` high. In cycle ``R`` every
requester counts as in reset, so no port is ready. A request presented in
cycle ``R`` is taken in ``R + 1``, and from ``R + 1`` on the block works
normally. Drain requests stay low in cycles ``R`` to
``R + drain_quiet_cycles − 1``.

9.2 Requester reset
-------------------

The block registers ``req_rst_ni``. Requester ``r`` is in reset in cycle
``c`` when ``req_rst_ni[r]`` was low in cycle ``c − 1`` (or in cycle ``R``).
In every cycle in reset:

* ``req_ready_o[r]`` is low, and the requests in port queue ``r`` are
  discarded.
* Every request of ``r`` accepted in cycle ``a`` with ``a < c ≤ a + 4`` is
  killed. A request killed before or in its execute cycle (``a + 1`` for
  lock and doorbell operations, ``a + 3`` for memory operations) has no
  effect: a take in flight leaves no ticket behind. A request killed after
  it executed keeps its effect. A killed request is never answered.
* The WAITING entry of ``r`` is canceled as by ``OP_CANCEL``, directly in
  the waiter table, and it is never granted.
* The doorbells of core ``r`` (for ``r < num_cores``) lose their pending,
  armed and enable bits, and ``db_irq_o[r]`` is low.

A lock held by ``r`` stays HELD until a force-advance. Releases that ``r``
executed before the reset stay in its release queue and complete through
the drain handshake. A request presented in the first cycle after the reset
ends is taken at once and handled normally.

10 Registers
============

10.1 Access
-----------

The registers are reached through an APB4 slave with 12-bit byte addresses
and 32-bit data. Reads and writes of registers complete with no wait state:
``pready_o`` is high in the first cycle of the access phase, and a read
returns the register as it stands in that cycle. A write takes effect at the
end of that cycle.
A write to the command register completes when its lock bank has executed
the command. An unmapped address, a write to a read-only register and a
refused command answer with ``pslverr_o`` high. A read of ``CMD`` returns
zero with no error. The two low address bits are ignored, and byte strobes
other than all ones are treated as all ones.

10.2 Register map
-----------------

The registers are listed below. Reset values are zero unless given.

==========  ===================  ======  ==========================================================
Offset      Name                 Access  Fields
==========  ===================  ======  ==========================================================
0x000       ``ID``               RO      block identifier, reset value 0x5341_0100
0x004       ``CONFIG``           RO      [7:0] ``num_req``, [15:8] ``num_cores``,
                                         [19:16] ``num_lock_banks``, [24] fabric build
0x008       ``CTRL``             RW      [0] starvation interrupt enable,
                                         [1] command-refused interrupt enable
0x010       ``CMD``              WO      [7:0] lock, [15:8] expected serving value,
                                         [16] 0 inspect, 1 force-advance
0x014       ``CMD_STATUS``       RO      [3:0] status of the last command
0x018       ``INSPECT0``         RO      [1:0] state, [12:8] owner, [23:16] next,
                                         [31:24] serving, of the last inspected lock
0x01c       ``INSPECT1``         RO      grant cycle of the last inspected lock if HELD or
                                         RELEASING, counted from 0 in cycle ``R`` of the
                                         block reset, modulo 2^32 (the frame pulse does
                                         not reload it)
0x020       ``TIME_LO``          RO      time base [31:0] of the access cycle; a read latches ``TIME_HI``
0x024       ``TIME_HI``          RO      time base [63:32] latched by the last ``TIME_LO`` read
0x030       ``IRQ_STATUS``       W1C     [0] fairness event logged, [1] command refused
0x040       ``WAIT_LIMIT0-3``    RW      wait limit of classes 0 to 3, in cycles, 4 bytes apart
0x050       ``HOLD_LIMIT0-3``    RW      hold limit of classes 0 to 3, in cycles, 4 bytes apart
0x060       ``EVENT_LEVEL``      RO      number of events in the event FIFO
0x064       ``EVENT_LOCK``       RO      head event: [7:0] lock, [15:8] ticket,
                                         [20:16] requester, [24] 1 for a hold, 0 for a wait
0x068       ``EVENT_WAIT``       RO      head event's wait or hold in cycles; a read pops the head
0x070       ``CLASS_EVENTS0-3``  RO      events logged per class, 4 bytes apart
0x080       ``REFLAGGED``        RO      flags that found their event record still queued
0x100       ``CLASS_MAP0-15``    RW      class of lock ``l`` in register ``l / 16``,
                                         bits ``[2·(l mod 16) + 1 : 2·(l mod 16)]``
==========  ===================  ======  ==========================================================

Only the ``CLASS_MAP`` registers that hold a lock of the build exist
(registers 0 to ``⌈num_locks / 16⌉ − 1``), and the others are unmapped.

``sup_irq_o`` is high in every cycle in which a bit of ``IRQ_STATUS`` is set
whose enable in ``CTRL`` is set. ``IRQ_STATUS[1]`` is set at the end of the
cycle in which a refused command completes, so it reads as set, and raises
``sup_irq_o``, from the cycle after ``pready_o``. A bit that is set in the
cycle of a write that clears it stays set.

10.3 Commands
-------------

A write to ``CMD`` offers a supervisor command to the lock bank of its lock
from the cycle after the first cycle of the write's access phase, with the
timestamp rules of section 4.3. When the bank accepts the command in cycle
``a``, the write completes with ``pready_o`` high in cycle ``a + 2``, and
``CMD_STATUS`` and the inspect registers hold the result from that cycle.
While a command is offered, ``pready_o`` stays low.

* A command naming a lock of ``num_locks`` or more is refused at once. Its
  write completes in its first access cycle with ``pslverr_o`` high, and
  ``CMD_STATUS`` reads ``ST_RANGE``.
* Inspect copies the lock's state into ``INSPECT0`` and ``INSPECT1`` and
  always succeeds.
* Force-advance is refused with ``ST_STALE`` unless the lock is HELD or
  RELEASING and its ``serving`` equals the expected value. Otherwise it
  clears the owner and advances the lock as in section 5.5, with no drain.
  For a RELEASING lock it also removes the old holder's release of that lock
  from its release queue at the end of the execute cycle, whether or not a
  drain request already covers it. A release by the old holder is refused.

A force-advance gives no ordering for the old holder's writes, which may
become visible after the next holder's. The expected serving value names a
hold only up to the 8-bit wrap, so the force-advance must execute before
``serving`` of the lock has moved 256 more steps since the inspect, counting
granted and skipped tickets alike. Because a command can wait behind the
events ahead of it in its bank, the supervisor must leave a margin for that
wait.

11 Fairness monitor
===================

11.1 Waits and holds
--------------------

Each lock has one of four threshold classes (``CLASS_MAP``). Each class has
a wait limit and a hold limit (``WAIT_LIMIT``, ``HOLD_LIMIT``). The monitor
times waits and holds in cycles.

* A wait starts in the execute cycle ``x`` of a take that waits. Its wait
  entry is WAITING from cycle ``x + 1`` until the cycle ``g`` in which it is
  granted or canceled, and the wait has length ``c − x`` in each cycle ``c``
  from ``x + 1`` to ``g``.
* A hold starts in the cycle ``h`` of its grant (the execute cycle of a take
  granted at once, or the final loop step of an advance). The lock is HELD
  from ``h + 1`` until the cycle ``e`` in which its release or force-advance
  executes, and the hold has length ``c − h`` in each cycle ``c`` from
  ``h + 1`` to ``e``.

A wait or hold exceeds its limit in the first cycle ``c`` in which its
length is greater than the limit of its lock's class and class map as the
registers hold them at the start of cycle ``c − 1``. ``starve_o`` is high in cycle ``c + 1``. Each wait
and each hold is flagged at most once. A wait that ends in cycle ``g`` is
flagged only if it exceeded its limit in ``g`` or before; a canceled wait
that had not exceeded is never flagged. The limit of a wait or hold in
progress follows register writes, so raising a limit can postpone a flag and
lowering it can bring one forward. ``starve_o`` is high for one cycle per
cycle with a flag, however many waits and holds exceed in that cycle.

11.2 Event log
--------------

The event (lock, ticket, requester, kind and the length in the flag cycle)
is captured whole in the cycle ``c`` of the flag, into the event record of
the requester for a wait or of the lock for a hold. ``CLASS_EVENTS`` of the
class that gave the limit counts the event at the end of cycle ``c + 2``, so
a read whose access phase is in cycle ``c + 3`` or later shows it. The
counters lag the flag because the flags of one cycle are summed in groups
first. Records enter the
``event_fifo_depth``-entry event FIFO one per cycle, waits before holds,
lowest requester first and then lowest lock. A record captured in ``c``
enters at the end of ``c + 1`` at the earliest, so ``EVENT_LEVEL`` and
``IRQ_STATUS[0]`` show it from ``c + 2``. Room in the FIFO is judged on its
level at the start of the cycle, so a pop in the same cycle makes no room
for that cycle. A record is never overwritten by a later wait of the same
requester.

A flag that finds its record still queued (including in the cycle in which
the record enters the FIFO) still raises ``starve_o`` but is not logged; it
is counted in ``REFLAGGED``. This can happen only when software leaves the
FIFO full for longer than the class limit. ``REFLAGGED`` counts such a
flag of cycle ``c`` at the end of cycle ``c + 2``, as ``CLASS_EVENTS`` does. Reading ``EVENT_LOCK`` or
``EVENT_WAIT`` of an empty FIFO returns zero, and such an ``EVENT_WAIT`` read
pops nothing.
