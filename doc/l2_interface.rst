==========================================
Siwa-SAU Shared L2 Interface Specification
==========================================

1 Description
=============

The shared L2 (``sau_l2``) is the cluster's last-level cache and its point of
coherence. Each of the 16 DSP cores has a private write-through L1 data
cache outside this block, and the 4 accelerators have no cache. The L2 keeps
the L1 copies coherent with a directory of sharers, executes the ten far
atomics of the synchronization unit in 32 and 64 bits on any line, and
answers the synchronization unit's drain handshake. Misses and write-backs
go to the SoC over one AXI4 master port.

The block is synchronous to one clock (``clk_i``, 450 MHz) and has one
active-low asynchronous block reset and one reset per port. The AXI port is
synchronous to the same clock. The block has one configuration struct
(``sau_l2_cfg_t`` in ``sau_l2_pkg``).

1.1 Cycle convention
--------------------

Cycles are numbered by the rising edge that ends them. A handshake in cycle
``c`` means that valid and ready are both high in ``c`` and the transfer is
taken at the edge that ends it. An output said to be high in cycle ``c`` is
driven from a register loaded at the edge that ends cycle ``c − 1``. A state
change said to happen at the end of ``c`` is seen by every rule of cycle
``c + 1``. Throughout this document ``a`` is the cycle of a request's
handshake and ``p`` a port.

1.2 Configuration
-----------------

The configuration constants are listed below. Formal runs and the protocol
models use the formal column, and the layout runs the layout column.

=====================  ======  =======  =======  ==============================================
Field                  Full    Formal   Layout   Meaning
=====================  ======  =======  =======  ==============================================
``num_ports``          20      3        4        request and response ports
``num_cores``          16      2        3        ports 0 to ``num_cores − 1`` are cores
``num_banks``          4       1        1        banks, interleaved on the line address
``sets_per_bank``      64      2        64       sets of one bank
``ways``               8       2        8        ways of one set
``trackers``           8       2        8        line trackers per bank
``park_entries``       8       2        8        park buffer entries per bank
``wb_buffers``         2       1        2        write-back buffers per bank
``tag_bits``           4       1        4        request tag width in use
``port_queue_depth``   4       2        4        request queue entries per port
``out_queue_beats``    8       8        8        response beats of one output queue
=====================  ======  =======  =======  ==============================================

The full block holds 128 KiB in lines of 64 bytes. The field widths of the
transfer types are those of the full block. Ports from ``num_cores`` upwards
are accelerators.

1.3 Address fields
------------------

A byte address has 32 bits. Bits 5 to 0 are the offset within the line and
bits 5 to 4 pick its 16-byte chunk. Above the offset come the bank field
(``log2(num_banks)`` bits), the set field (``log2(sets_per_bank)`` bits) and
the tag, which takes every remaining bit. In the full block the bank is bits
7 to 6, the set bits 13 to 8 and the tag bits 31 to 14 (18 bits). The line
address is bits 31 to 6.

2 Ports
=======

The ports of ``sau_l2`` are listed below. Vectors indexed by port are packed
arrays with port 0 in the lowest position.

=========================  =====  ==========================  ==============================================
Port                       Dir    Type                        Description
=========================  =====  ==========================  ==============================================
``clk_i``                  in     1                           Cluster clock
``rst_ni``                 in     1                           Block reset, active low (section 11.1)
``req_rst_ni``             in     ``[num_ports]``             Port resets, active low (section 11.2)
``req_valid_i``            in     ``[num_ports]``             Request valid
``req_ready_o``            out    ``[num_ports]``             Request ready
``req_i``                  in     ``req_t [num_ports]``       Request (section 3.1)
``rsp_valid_o``            out    ``[num_ports]``             Response beat valid
``rsp_ready_i``            in     ``[num_ports]``             Response beat ready
``rsp_o``                  out    ``rsp_t [num_ports]``       Response beat (section 3.4)
``drain_req_i``            in     ``[num_ports]``             Drain request, a level (section 8)
``drain_ack_o``            out    ``[num_ports]``             Drain acknowledgment, one cycle
``m_axi_*``                both   AXI4                        Memory port (section 9)
``irq_o``                  out    1                           Interrupt (section 10.4)
``psel_i``                 in     1                           APB select
``penable_i``              in     1                           APB enable
``pwrite_i``               in     1                           APB write
``paddr_i``                in     12                          APB address (byte)
``pwdata_i``               in     32                          APB write data
``pstrb_i``                in     4                           APB write strobes (ignored, full words)
``pprot_i``                in     3                           APB protection (ignored)
``prdata_o``               out    32                          APB read data
``pready_o``               out    1                           APB ready
``pslverr_o``              out    1                           APB error
=========================  =====  ==========================  ==============================================

``req_t`` and ``rsp_t`` are type parameters of ``sau_l2`` and of its units,
``sau_l2_req_t`` and ``sau_l2_rsp_t`` by default. The AXI signals are listed
in section 9.1.

Inputs are sampled at the rising edge of ``clk_i`` and must change only at
clock edges, with two exceptions. ``rst_ni`` falls asynchronously (section
11.1). ``drain_req_i`` falls between edges when the synchronization unit's
block reset is asserted, so the L2 captures each bit in one register before
any use (section 8). ``drain_ack_o`` is driven from a register that the
block reset clears at the next clock edge rather than asynchronously, so it
changes only at clock edges. No output depends combinationally on
``drain_req_i``.

3 Transfers
===========

3.1 Request
-----------

A request is one beat. Its fields are listed below, most significant first.

============  =====  ======================================================================
Field         Bits   Meaning
============  =====  ======================================================================
``op``        5      Opcode (section 3.3)
``tag``       4      Request tag, returned in the response
``addr``      32     Byte address
``size64``    1      Atomics: 1 for 64 bits, 0 for 32 bits; ignored otherwise
``mask``      16     ``READ`` and ``WRITE``: byte enables of the 16-byte chunk; ignored otherwise
``data``      128    ``WRITE``: the chunk; atomics: operand in bits 63 to 0, compare value in bits 127 to 64
``keep``      1      ``WRITE`` from a core: the writer's L1 keeps its copy (section 4.2)
============  =====  ======================================================================

For ``READ`` and ``WRITE`` the low 4 address bits are ignored, and for
``READ_LINE`` the low 6. An atomic acts on the naturally aligned word of
its size. A 32-bit atomic uses the low half of the operand and compare
fields.

3.2 Tags
--------

A port may have up to 16 requests in flight, one per tag. It must not reuse a
tag before the last beat of that tag's response has been accepted.

3.3 Opcodes
-----------

The opcodes are listed below. The atomics keep the synchronization unit's
codes.

=================  =====  ====================================================  ==================
Opcode             Code   Effect                                                Response
=================  =====  ====================================================  ==================
``L2_FETCH_ADD``   0x00   add the operand                                       1 beat, old value
``L2_FETCH_AND``   0x01   bitwise and                                           1 beat, old value
``L2_FETCH_OR``    0x02   bitwise or                                            1 beat, old value
``L2_FETCH_XOR``   0x03   bitwise exclusive or                                  1 beat, old value
``L2_SWAP``        0x04   write the operand                                     1 beat, old value
``L2_CAS``         0x05   write the operand where the old value equals compare  1 beat, old value
``L2_SMIN``        0x06   signed minimum                                        1 beat, old value
``L2_SMAX``        0x07   signed maximum                                        1 beat, old value
``L2_UMIN``        0x08   unsigned minimum                                      1 beat, old value
``L2_UMAX``        0x09   unsigned maximum                                      1 beat, old value
``L2_READ``        0x10   read of the masked bytes of one chunk                 1 data beat
``L2_READ_LINE``   0x11   read of the line; a core becomes a sharer             4 data beats
``L2_WRITE``       0x12   write of the masked bytes of one chunk                1 acknowledgment
=================  =====  ====================================================  ==================

An atomic returns the old value zero-extended in data bits 63 to 0 (a 32-bit
atomic in bits 31 to 0) and zeros above. A ``CAS`` that fails returns the
old value and leaves the word unchanged. A ``READ`` returns the chunk with
the bytes outside its mask set to zero. ``READ_LINE`` returns chunk 0 first.

3.4 Response beat
-----------------

A response beat has the fields below.

============  =====  ======================================================================
Field         Bits   Meaning
============  =====  ======================================================================
``kind``      2      ``L2_RSP_DATA`` (0), ``L2_RSP_ACK`` (1), ``L2_RSP_ATOMIC`` (2), ``L2_RSP_INV`` (3)
``tag``       4      The request's tag; zero for an invalidation
``status``    3      Status code (section 3.5); zero for an invalidation
``last``      1      Last beat of the response; always 1 for an invalidation
``line``      26     Invalidations: the line address; zero otherwise
``data``      128    Data beat or old value; zero for acknowledgments and invalidations
============  =====  ======================================================================

The kind follows the opcode: ``READ`` and ``READ_LINE`` answer with data
beats, ``WRITE`` and an unknown opcode with an acknowledgment, atomics with
``L2_RSP_ATOMIC``. The number of beats follows the opcode alone, so a
``READ_LINE`` answered with an error still has 4 beats, each with the error
status and zero data.

3.5 Status codes
----------------

The status codes are listed below.

=====================  =====  ==================================================================
Status                 Code   Meaning
=====================  =====  ==================================================================
``L2_ST_OK``           0      Performed
``L2_ST_BAD_OP``       1      Unknown opcode                                                    
``L2_ST_MISALIGNED``   2      Atomic address not aligned to its size
``L2_ST_EMPTY_MASK``   3      ``READ`` or ``WRITE`` with an all-zero mask
``L2_ST_BUS_ERR``      4      The line's fill returned SLVERR or DECERR (section 9.3)
=====================  =====  ==================================================================

A request answered with codes 1 to 3 has no effect and never parks. It
passes the bank of its address and is answered at the hit latency of
section 6.3. ``keep`` is ignored on every opcode but ``WRITE``, and on a
``WRITE`` from an accelerator.

4 Coherence
===========

4.1 Lines and sharers
---------------------

The L2 is inclusive. Every line an L1 holds is present in the L2 with that
core's bit set in the line's 16-bit sharer vector. A bit may stay set after
the L1 has dropped its copy. Accelerators are never sharers.

A ``WRITE`` or atomic is performed when the L2's copy holds its result and
every L1 copy that it invalidates is gone. While it waits for its
invalidations, its line is busy and no other request reads or writes it. So
no requester reads a new value while another can still read the old one
from its L1, and stores are multi-copy atomic.

4.2 Sharer rules
----------------

The decision stage (section 6) applies the rules below to a line that hits.

======================================  ==============================================  ================================
Request                                 Invalidated cores                               Sharer vector afterwards
======================================  ==============================================  ================================
``READ_LINE`` from core ``c``           none                                            old vector with ``c`` set
``READ_LINE`` or ``READ``, accelerator  none                                            unchanged
``READ`` from a core                    none                                            unchanged
``WRITE`` from core ``c``, ``keep``     every sharer but ``c``                          ``c`` alone if it was a sharer, else empty
``WRITE`` from core ``c``, no ``keep``  every sharer                                    empty
``WRITE`` from an accelerator           every sharer                                    empty
atomic from any port                    every sharer                                    empty
======================================  ==============================================  ================================

A ``WRITE`` or atomic with no core to invalidate is performed in the same
pass. One with cores to invalidate takes a tracker, clears the vector as
the table gives, and parks (section 6.5). Its tracker sends the
invalidations, and once every one is gone the request is re-admitted, finds
no core to invalidate and is performed.

An eviction invalidates every sharer of its victim (section 6.6).

4.3 Invalidations
-----------------

An invalidation is a response beat of kind ``L2_RSP_INV`` on the core's
response channel. It is counted as gone when the core accepts it, so there
is no acknowledgment channel. An invalidation addressed to a core in reset
is gone at once.

4.4 Obligations of an L1
------------------------

An L1 line is invalid, valid, or pending (its ``READ_LINE`` is in flight).
An L1 that follows the rules below, with the L2's own rules, sees on every
read hit the line's performed value or its own later write.

1. A read that misses sends ``READ_LINE`` and marks the line pending. The
   four beats make it valid.
2. A write that hits a valid line updates the L1 copy and sends ``WRITE``
   with ``keep`` set. A write to an invalid or pending line sends ``WRITE``
   with ``keep`` clear and leaves the L1 line as it is, except that a
   pending line is marked. The fill of a marked line answers the read that
   missed and leaves the line invalid.
3. An invalidation is applied when it is accepted. It drops a valid line and
   is ignored by an invalid or pending line, because the fill of a pending
   line was sent after the invalidation and is newer.
4. A line may be dropped at any time without telling the L2 (silent
   eviction).
5. A core's atomics go to the L2. The L1 applies nothing of them, and the
   L2 invalidates the core's own copy.

4.5 Obligations of a port
-------------------------

Every port must accept response beats within a bounded time that never
depends on its own requests being accepted. A port must not reuse a tag
before its response has ended (section 3.2).

5 Ordering
==========

Requests of one port to one line are performed, and answered, in the port's
order. An error response (codes 1 to 3) performs nothing and may overtake
the port's older requests to the line, because it never parks. Requests of one port to different lines may be performed and
answered in any order. Each line is served by one bank, and the order in
which the bank performs a line's requests is the single order of that line,
in which atomics are linearizable. A fill and a later invalidation of the
same line reach a core in the order in which the bank made them.

6 Bank pipeline
===============

6.1 Stages
----------

Each bank admits at most one request per cycle into a pipeline of the seven
stages below. A request admitted in cycle ``s`` is in stage ``k`` in cycle
``s + k``. Nothing in the pipeline stalls, so every request leaves it 6
cycles after its admission.

=====  ===============  ===================================================================
k      Stage            Work
=====  ===============  ===================================================================
0      Arbitration      source and port picked, response beats reserved, park credit taken
1      Tag read         tag macro read of the set (a fill writes its tag instead), sharer read
2      Compare          tag compare, valid, dirty and replacement bits read
3      Decision         hit, miss or park; victim; trackers; sharer, valid, dirty, LRU writes
4      Data read        data macro pair read of the line, unless forwarded (section 6.7)
5      Data out         merge, atomic, response and end into the port's output queue
6      Data write       data macro pair written
=====  ===============  ===================================================================

6.2 Sources
-----------

In each cycle the arbitration stage takes one of the sources below, in
priority order:

1. a fill whose four beats have arrived (the oldest tracker first);
2. the oldest re-admitted parked request (section 6.5);
3. the maintenance walker (section 10.2);
4. a new request, picked round robin over the ports whose queue head is for
   this bank.

The round robin starts its search at the port after the one last admitted,
at port 0 after the block reset. A port is passed over while it is in
reset, while its output queue has no room for the head's response (section
7.2), and while the head is held by the data hazard rule of section 6.7. New
requests are also held while the park buffer lacks room (section 6.5).

A port is still found by the search in the first cycle of its reset. In a
cycle in which the first two ports that the search finds are both in the
first cycle of a port reset, the bank admits no new request, even when a
later port competes. For example, when three ports hand over requests for
one bank in one cycle after the block reset and the lowest two enter reset
in the next cycle, the third is answered 8 cycles after its handshake
instead of 7.

6.3 Hit latency
---------------

A request handed over in cycle ``a`` to an idle bank is admitted in
``a + 1``, decided in ``a + 4`` and written to its port's output queue at
the end of ``a + 6``. Its first response beat is on ``rsp_o`` in ``a + 7``
when the queue is empty. This fixed latency of 7 cycles holds for ``READ``,
``READ_LINE``, a ``WRITE`` or atomic on a line with no core to invalidate,
and an error response. The 4 beats of a line leave on consecutive cycles
while the port accepts them.

6.4 Decision
------------

The decision stage takes the first outcome below that applies.

1. An error request (section 3.5) is answered with its status and changes
   nothing.
2. A re-admitted request whose park entry is marked with a bus error is
   answered with ``L2_ST_BUS_ERR`` and changes nothing.
3. A request whose line is held by a park entry parks behind it (section
   6.5). For a re-admitted request only older entries count.
4. A request whose line is held by a working tracker parks on that tracker.
5. A hit is served by the rules of section 4.2.
6. A miss picks a victim way of its set (section 6.6). It parks on the free
   trackers when no way can be picked (at the full size this meets every
   tracker busy, because each reserved way holds a tracker), when it needs two trackers and fewer
   are free, or when its victim is dirty and no write-back buffer is free.
   Otherwise it takes a fill tracker, and another for a valid victim, and
   parks on its fill tracker.

A line is held by a tracker from the decision that takes the tracker until
the tracker ends (section 6.8).

6.5 Park buffer and re-admission
--------------------------------

A parked request keeps its reserved response beats and waits in the bank's
park buffer. Each entry records what it waits for: a tracker, the free
trackers, or the entry ahead of it on the same line. A request that parks on
a line with entries waits for the youngest of them, so the entries of one
line form a chain in park order.

An entry becomes ready when what it waits for is done: its tracker's work is
done (section 6.8), any tracker ends, or the entry ahead of it leaves the
buffer. An event in cycle ``c`` lets the entry be re-admitted from ``c + 1``.
An entry parked by a decision in cycle ``d`` is not ready in ``d + 1``.
When it parks on a tracker whose work is already done, or on the free
trackers in a cycle in which a tracker ends, it becomes ready at the end of
``d + 1`` and can be re-admitted from ``d + 2``.
Ready entries are re-admitted one per cycle, the oldest first, ahead of new
requests. A re-admitted request keeps its entry until it has passed the
decision stage, so the line stays held against younger requests. There it
leaves the buffer, or parks again in its old place in the order, ahead of
every request parked after it.

A new request is admitted only while the free entries outnumber the new
requests in the tag-read, compare and decision stages, so every request
that may park finds an entry. Fills and walker steps never park.

6.6 Victims and way reservation
-------------------------------

A miss picks the lowest invalid way of its set. When every way is valid it
picks the pseudo-LRU way (a tree of 7 bits per set, updated by every hit and
fill). A way that is reserved by a fill, whose line is held by a tracker, or
that the decision of the cycle before wrote in this set is never picked. If
the pseudo-LRU way is excluded, the lowest way that is not is picked. The
last exclusion keeps the victim read of a dirty line away from the write of
the request right ahead, which the data hazard rule of section 6.7 lets
through because both have the same line address at admission.

A valid victim is invalidated in the L2 at the decision, and its tracker
invalidates every sharer and, if the victim is dirty, writes the line back.
The victim's data are read by the miss itself in its data-read stage and
handed to a write-back buffer from its data-out stage. The victim's line is
held until its invalidations are gone and its write-back has its B
response, so a new miss on it waits for both.

The fill tracker reserves its set and way from the decision until its fill
passes the decision stage. No request hits a reserved way.

6.7 Forwarding and the data hazard
----------------------------------

The tag macro is written only by a fill, in its own tag-read cycle and in
place of a read, so a younger request reads the new tag. Sharer vectors are
written at the decision. The new valid, dirty and replacement bits of a
decision in cycle ``d`` are held in the decision register during ``d + 1``
and written to the set's bits at the end of that cycle. The decision
register forwards the set's new values to the younger requests of that set:
to the request in the compare stage in ``d + 1``, whose sharer read and
valid, dirty and replacement read both miss the decision, and to the
request in the decision stage in ``d + 1``. Every decision therefore sees
the effect of every older one.

Each data access reads or writes the whole line, in the two macros of its
pair (the low set bit picks the pair). A data read takes the line from the
pipeline when the same line is in the data-out stage or in the data-write
stage, or was written in the cycle before, the youngest writer first, and
then the macro pair is not read. Fills, ``WRITE`` and atomics write; every
other request that reaches the data-read stage reads.

A read and a write of one macro pair cannot share a cycle. A data read is
therefore never admitted two cycles after a request that may write the
same pair at another line address: in arbitration the read waits, and the
stage takes a lower source, or none. Requests that may write are fills,
``WRITE`` and atomics. A request of the same line is forwarded and never
waits.

6.8 Trackers
------------

A bank has ``trackers`` line trackers of four kinds.

==========  ==========================================================  ===========================================
Kind        Taken by                                                    Work done when
==========  ==========================================================  ===========================================
Fill        a miss                                                      its fill is admitted
Invalidate  a ``WRITE`` or atomic hit with cores to invalidate          every invalidation is gone
Evict       a valid victim, a flush step                                invalidations gone and write-back answered
Clean       a clean step on a dirty line                                write-back answered
==========  ==========================================================  ===========================================

A fill tracker sends its read on AXI, gathers the four beats, and when the
last has arrived offers the fill to the arbitration stage. The fill writes
the tag, sets the line valid and clean with an empty sharer vector at its
decision, and writes the data. Its parked requests are re-admitted from the
cycle after the fill's admission, so they follow it through the pipeline
and hit. A tracker ends when its work is done, except that a fill tracker
holds its line until its fill passes the decision stage. A tracker's
invalidations are offered to the output queues from the cycle its request
is in the data-out stage. The tracker learns that an invalidation is gone
(section 4.3) one cycle later than it happens, so a tracker whose last
invalidation is accepted by its core in cycle ``c`` has its work done in
``c + 1``, when its write-back, if any, is already answered. An
invalidation dropped by a port reset in cycle ``c`` counts at the tracker in
``c + 2``.

6.9 Miss timing
---------------

For a miss decided in cycle ``d`` in a bank with a free tracker and no
victim to write back, ``ARVALID`` rises in ``d + 2`` when no other bank is
issuing a read. When its last R beat is taken in cycle ``r`` and nothing
contends, the fill is admitted in ``r + 2`` and the parked request in
``r + 3``, and its first response beat is on the port in ``r + 9``.

7 Responses
===========

7.1 Output queues
-----------------

Each port has one ordered output queue of ``out_queue_beats`` response
beats and one further slot for an invalidation. Beats leave in the order
they entered, one per cycle while ``rsp_ready_i`` is high. A presented beat
stays unchanged until ``rsp_ready_i`` is high, unless its port enters reset.
A response and its beats enter at the end of its data-out cycle. Responses
of several banks that enter in one cycle go in bank order, and an
invalidation entering in that cycle goes behind them.

7.2 Reservation
---------------

A request reserves the beats of its response (1, or 4 for ``READ_LINE``)
when it is admitted, and a port is not picked while its queue has fewer
free unreserved beats than its head needs. A reservation is released as
each beat is accepted or discarded.

7.3 Invalidation slot
---------------------

A port holds at most one invalidation at a time, in its slot, which
responses never take. When the slot is free, one invalidation offered to
the port enters it, taken round robin over the banks. A bank offers to each
port the invalidation of its lowest-numbered tracker that has one for it.

8 Drain
=======

The drain handshake is the synchronization unit's. ``drain_req_i[p]`` is a
level, and ``drain_ack_o[p]`` is high for one cycle. The L2 registers the
request, so the drain logic of cycle ``c`` sees the request of cycle
``c − 1``. The L2 acknowledges when every ``WRITE`` and atomic that port
``p`` handed over no later than the cycle in which ``drain_req_i[p]`` rose
has been performed, answered with an error, or discarded by a port reset.
A requester must hand every write that a release is to cover to the L2 no
later than the cycle in which it hands the release to the synchronization
unit.

Each port keeps two counts of its writes and atomics, one per drain epoch.
A request takes the port's current epoch at its handshake and leaves its
count in the cycle its response enters the output queue or is discarded, or
in the cycle a port reset discards it from the port queue. A drain flips the
epoch in cycle ``f`` and then waits for the old epoch's count to reach zero.
A handshake in ``f`` counts in the new epoch. The acknowledgment is high in
the cycle after the one in which the old epoch's count is zero at its end,
and no earlier than ``f + 1``.

For a request that rises in cycle ``t``, the flip cycle ``f`` is the first
cycle from ``t + 1`` on in which the other epoch's count was zero at the end
of the cycle before. That count is zero unless an earlier drain was
abandoned, so normally ``f = t + 1``, and with nothing outstanding the
acknowledgment is high in ``t + 2``.

The acknowledgment of cycle ``c`` is decided in ``c − 1`` from the registered
request, so it is high only if the request was high in every cycle from
``t`` to ``c − 2``. It can therefore be high in the first two cycles in which
the request is low, and the synchronization unit ignores it there. A
request that falls without an acknowledgment must stay low for at least two
cycles, and an acknowledgment in them belongs to the abandoned drain. A drain
whose request falls before its acknowledgment is decided is abandoned. Its
old epoch may still hold requests, and the next drain keeps the current
epoch until they have left. No handshake joins that epoch meanwhile, so the
wait is bounded under any stream of stores. The acknowledgment of a drain is
therefore high no later than the cycle after both of the following have
happened: every request of the abandoned drain's epoch has left its count,
which sets ``f``, and every request handed over before ``f`` has left its
count. A drain that is itself abandoned before ``f`` flips nothing. Because
the request is captured in one register, a request that falls between two
clock edges is seen as if it had fallen at one of them, and both counts
stay exact.

The L2 pairs with the synchronization unit's cluster build, whose 20 drain
pairs are its ports.

9 Memory port
=============

9.1 AXI signals
---------------

The master port follows AXI4 with the widths below. ``ARLOCK``, ``ARQOS``,
``AWLOCK`` and ``AWQOS`` are zero, ``ARPROT`` and ``AWPROT`` are 0 and
``ARCACHE`` and ``AWCACHE`` are 0x3.

=================  =====  ===================================================
Signal group       Bits   Use
=================  =====  ===================================================
ID                 5      bank in bits 4 to 3, tracker in bits 2 to 0
Address            32     line address, low 6 bits zero
``xLEN``           8      3 (4 beats)
``xSIZE``          3      4 (16 bytes)
``xBURST``         2      1 (INCR)
Data               128    chunk 0 first
``WSTRB``          16     all ones
=================  =====  ===================================================

The port names are ``m_axi_`` followed by the AXI signal name in lower case
and ``_o`` for an output or ``_i`` for an input: ``m_axi_awid_o``,
``m_axi_awaddr_o``, ``m_axi_awlen_o``, ``m_axi_awsize_o``,
``m_axi_awburst_o``, ``m_axi_awlock_o``, ``m_axi_awcache_o``,
``m_axi_awprot_o``, ``m_axi_awqos_o``, ``m_axi_awvalid_o``,
``m_axi_awready_i``, ``m_axi_wdata_o``, ``m_axi_wstrb_o``, ``m_axi_wlast_o``,
``m_axi_wvalid_o``, ``m_axi_wready_i``, ``m_axi_bid_i``, ``m_axi_bresp_i``,
``m_axi_bvalid_i``, ``m_axi_bready_o``, ``m_axi_arid_o``, ``m_axi_araddr_o``,
``m_axi_arlen_o``, ``m_axi_arsize_o``, ``m_axi_arburst_o``,
``m_axi_arlock_o``, ``m_axi_arcache_o``, ``m_axi_arprot_o``,
``m_axi_arqos_o``, ``m_axi_arvalid_o``, ``m_axi_arready_i``,
``m_axi_rid_i``, ``m_axi_rdata_i``, ``m_axi_rresp_i``, ``m_axi_rlast_i``,
``m_axi_rvalid_i`` and ``m_axi_rready_o``. ``xLOCK`` is 1 bit, ``xCACHE``
and ``xQOS`` 4 bits, ``xPROT`` and ``xSIZE`` 3 bits, ``xBURST`` and ``xRESP``
2 bits.

9.2 Reads and writes
--------------------

A fill is one 4-beat read with its tracker's ID. Gather space for every
tracker exists before its read is issued, so ``RREADY`` and ``BREADY`` are
high whenever the block is out of reset. Reads of several banks are issued
round robin, one per cycle. A write-back is one 4-beat write from one of
its bank's write-back buffers, with the ID of its tracker. Write bursts are
issued round robin over the banks, and the W beats of each follow its AW in
AW order, without gaps while ``WREADY`` is high. Beats may be returned in
any order of IDs.

9.3 Bus errors
--------------

A fill whose read returns SLVERR or DECERR on any beat allocates nothing.
Its reserved way is released, and every request parked on its line is
re-admitted and answered with ``L2_ST_BUS_ERR``. A write-back that returns
SLVERR or DECERR loses its data. Either error is logged (section 10.3) and
sets its interrupt status bit.

10 Registers and maintenance
============================

10.1 Register map
-----------------

The APB4 slave has no wait states. Reads and writes of the addresses below
complete with ``PSLVERR`` low. Every other address, and a write of a
read-only register, answers with ``PSLVERR`` high and no effect. Counters are
32 bits and wrap.

===========  ================  ======  ===============================================================
Offset       Name              Access  Contents
===========  ================  ======  ===============================================================
0x000        ``ID``            RO      0x4C32_0100
0x004        ``CONFIG``        RO      ports [7:0], cores [15:8], banks [19:16], ways [23:20], trackers [27:24], park entries [31:28]
0x008        ``GEOMETRY``      RO      sets per bank [15:0], line bytes [23:16], output queue beats [31:24]
0x010        ``MAINT_CMD``     RW      write 1 for clean-all, 2 for flush-all; reads the last command
0x014        ``MAINT_STATUS``  RO      busy [0]
0x020        ``IRQ_STATUS``    W1C     maintenance done [0], fill bus error [1], write-back bus error [2]
0x024        ``IRQ_ENABLE``    RW      the same bits
0x030        ``ERR_ADDR``      RO      byte address of the line of the first logged bus error
0x034        ``ERR_INFO``      RW      valid [0], write-back [1] (0 fill), DECERR [2] (0 SLVERR); write 1 to [0] clears the log
0x038        ``ERR_COUNT``     RO      bus errors seen, one per failed fill or write-back
0x100+32b    ``HITS``          RO      bank ``b``: decisions that found their line valid and not held
0x104+32b    ``MISSES``        RO      bank ``b``: decisions that took a fill tracker
0x108+32b    ``WRITEBACKS``    RO      bank ``b``: write-backs decided (victims, clean and flush steps)
0x10C+32b    ``INVALIDATES``   RO      bank ``b``: invalidations decided, one per core
0x110+32b    ``ATOMICS``       RO      bank ``b``: atomics performed
===========  ================  ======  ===============================================================

A ``MAINT_CMD`` write of another value, or one while the walker is busy,
answers with ``PSLVERR`` and is ignored. The log holds the first error until
it is cleared, and the count goes on.

10.2 Maintenance walker
-----------------------

A clean-all writes back every dirty line, and a flush-all writes back every
dirty line and invalidates every line, with its L1 copies. The walker steps
through every set and way of every bank, each bank on its own, as the
lowest-priority source of the bank's arbitration, while traffic goes on.

A step whose line is held by a tracker, or whose way is reserved, is tried
again later. A clean step on a valid dirty line takes a clean tracker and a
write-back buffer, clears the dirty bit and holds the line until its
write-back is answered. A flush step on a valid line takes an evict tracker,
and a write-back buffer if the line is dirty. A step that needs a tracker
or buffer that is not free is tried again later. Other steps change
nothing. A line written after the walker has passed it stays dirty, so
software stops its writers before a flush.

The walk is done when every bank has passed its last step and every tracker
that a step took has ended. ``MAINT_STATUS.busy`` falls and the
maintenance-done status bit is set in the same cycle.

10.3 Error log
--------------

The first bus error after the log is cleared records its line, its kind and
its response code. Every error adds one to ``ERR_COUNT``.

10.4 Interrupt
--------------

``irq_o`` is high while any bit of ``IRQ_STATUS`` is set whose bit in
``IRQ_ENABLE`` is set. It is driven from a register.

11 Resets
=========

11.1 Block reset
----------------

The block reset clears all control state. ``rst_ni`` must stay low across
at least one rising edge of ``clk_i``, because ``drain_ack_o`` clears at
that edge (section 2). Every line is invalid afterwards,
so dirty data are lost. The AXI interconnect is reset with the block. No
port accepts a request while ``rst_ni`` is low, and ``req_ready_o`` rises in
the second cycle after ``rst_ni`` rises.

11.2 Port reset
---------------

While ``req_rst_ni[p]`` is low, ``req_ready_o[p]`` and ``rsp_valid_o[p]`` are
low, the requests in the port's queue are discarded, and the port's output
queue is emptied. Requests of the port already admitted take effect. Each
admitted request carries its port's 2-bit reset epoch, which advances in the
first cycle of each reset, and a response from an older epoch is discarded,
even when it comes after the reset has ended. Invalidations sent to a port
in reset are gone at once. The port's drain handshake goes on.

The epoch advances in the first cycle of a reset only when the port has
handed over a request since it entered its current epoch. A reset of a port
that handed over nothing leaves the epoch as it is, because no request of
that epoch can be in flight.

A port can accept a request in the first cycle after its reset ends. The
one exception prevents an epoch from being reused while a request of it is
in flight: ``req_ready_o`` stays low until no admitted request of the epoch
that its next reset would enter is in flight. Together the two rules ensure
that a port never enters an epoch that holds a request in flight, whatever
the number and spacing of its resets.

12 Meetings
===========

The outcome wherever two requests meet on one resource is listed below.

====================================================  =====================================================================
Meeting                                               Outcome
====================================================  =====================================================================
Two requests on one line, one bank                    decided in admission order; the later parks while the line is held
Younger request on a line with parked requests        parks behind the youngest of them
Re-admitted request and a younger one on its line     the younger parks behind it until it has passed the decision stage
Two requests on one set, other lines                  each decision sees the older one's sharer, valid and LRU writes
A miss and a reserved or held way                     the way is skipped; with none left the miss parks on the free trackers
A miss with every tracker busy                        parks on the free trackers, re-admitted when any tracker ends
Park buffer without room                              new requests are not admitted; fills and re-admissions go on
Output queue without room for a response              the port is passed over until beats leave
Two banks' responses to one port in one cycle         enter in bank order
Invalidation with the port's slot taken               waits in its tracker; invalidations to other ports go ahead
Read two cycles behind a write of its macro pair      the read waits in arbitration (section 6.7)
Fill, re-admission, walker and new request            priority in the order of section 6.2
Two banks' reads or write-backs on AXI                round robin over the banks
Drain flip and a write handshake in one cycle         the write counts in the new epoch
Port reset and a queued request                       the request is discarded and leaves its drain count
Port reset and an admitted request                    performed; its response discarded
Walker step and a held line or reserved way           the step is tried again later
====================================================  =====================================================================

13 Protocol models
==================

13.1 Runs
---------

The coherence protocol and the bank pipeline were checked with two Murphi
models before the tag pipeline and trackers were written, and the pipeline
model has been kept to the timing of section 6 since. The message model
covers cores with L1s that follow section 4.4, the accelerator, one set of
one way for two addresses, the directory, the trackers, the park buffer and
ordered response channels with their invalidation slots. The pipeline model
is one bank cycle by cycle as section 6 fixes it. Both check that every read
returns the performed value, that a valid L1 copy holds the performed value
or its core's own later write, per-port order on a line, that every request
is answered exactly once, and that the block never reaches a stuck state.
The run l2-messages-accel also checks that every request can still be
answered from every state. The pipeline model also checks that a macro pair
is never read and written in one cycle, that no request is performed on a
busy line, that no two trackers work on one line and that a reserved way is
never hit. It writes the set's state at the decision and forwards it to
every younger request of the set, in place of the decision register of
section 6.7, because both give every decision the effect of every older one.

The runs are listed below. Every run ended with no error. Both models were
run at the formal size of trackers, park entries and write-back buffers with
at most two requests in flight, and neither was run with two cores, the
accelerator and three addresses at once, because those runs did not finish
within five minutes.

===================  ===============================================  ========================================
Run                  Size                                             Left out
===================  ===============================================  ========================================
l2-messages-accel    1 core, 1 accelerator, 2 addresses               a second core, a write to a pending line
l2-messages-pending  1 core, 1 accelerator, 2 addresses, 2 tags each  a second core, the progress check
l2-messages-cores    2 cores, 2 addresses                             the accelerator, the progress check
l2-pipeline-ports    2 cores, 1 set of 2 ways, 2 addresses            evictions, the progress check
l2-pipeline-evict    1 core, 1 set of 2 ways, 3 addresses             another core, the progress check
===================  ===============================================  ========================================

Neither model covers error responses, bus errors, port resets, the drain
handshake or the maintenance walker.

The last runs gave the results below. Each verifier ran with three threads
on a shared machine, so the times vary with its load.

===================  ==========  =======  ========
Run                  States      Seconds  Result
===================  ==========  =======  ========
l2-messages-accel    660,592     58       no error
l2-messages-pending  1,578,456   69       no error
l2-messages-cores    2,545,649   142      no error
l2-pipeline-ports    666,281     131      no error
l2-pipeline-evict    2,094,337   105      no error
===================  ==========  =======  ========

13.2 Counterexamples
--------------------

The models found the two faults below in the rules as first written. Both
rules were changed, and both models pass with the changes.

**Write to a pending line.** A core misses on line X and sends
``READ_LINE``, then writes X with ``keep`` clear because the line is
pending. The ``READ_LINE`` is performed first and its fill is sent with the
old value. The core accepts the fill and the line becomes valid, so a read
of X hits and returns a value older than the core's own write until the
write's invalidation arrives. The fix is in rule 2 of section 4.4: a write
marks a pending line, and the fill of a marked line answers the read that
missed and leaves the line invalid.

**Wake-up lost at parking.** A miss on line X evicts the dirty line V, whose
evict tracker holds V until its write-back is answered. An atomic of V
reaches the decision in the cycle in which the B response arrives. The
decision sees the tracker still working and parks the atomic on it, and the
tracker's work-done event falls in that same cycle, before the entry exists.
The atomic is never re-admitted, and the next request of V from its port
chains behind it, so the port stops. A miss that parks on the free trackers
in the cycle in which a tracker ends meets the same race. The fix is in
section 6.5: an entry that parks on a tracker whose work is already done, or
on the free trackers in a cycle in which a tracker ends, becomes ready in
the cycle after its park, so it is re-admitted from ``d + 2`` for a
decision in ``d``. The model shows the first case. The second is closed by
the same rule and was not shown separately.

The pipeline model also confirms three rules of section 6.7 by failing
without them. Without decision forwarding, two ``READ_LINE`` requests of one
line in consecutive cycles both read the old sharer vector, and the second
decision erases the first core's bit, so its copy is never invalidated.
Without row forwarding, a request right behind a fill reads the data row
before the fill's write has landed. Without the read hold, a read two cycles
behind a write of another line in the same macro pair meets the write in the
macro in one cycle.

13.3 Decisions
--------------

The models took the decisions below where this specification is silent. The
bank's RTL follows them.

1. A ``WRITE`` or atomic that hits with cores to invalidate while no tracker
   is free parks on the free trackers.
2. A miss whose victim is valid, clean and has no sharers still needs two
   free trackers. The victim's tracker has no work and is freed in the
   decision cycle.
3. The victim's row is read only when the victim is dirty.
4. Row forwarding compares the set and way of the data access, so a
   victim read takes the row of a write to the victim line from the
   pipeline. The read hold compares the pair and the line address, because
   arbitration does not know the way.
5. A fill tracker's work is done at the fill's admission and its end at the
   fill's decision. The end readies the entries waiting on the free
   trackers.
6. A chained entry is ready when no older entry of its line is left in the
   park buffer.
7. When several trackers have an invalidation for a port with a free slot,
   the lowest-numbered tracker goes first, as section 7.3 gives for one
   bank. The message model lets any of them go first.
8. A request is performed at its decision. Data are checked at the data-out
   stage against the line's value at that decision.

13.4 Tests
----------

Each counterexample is a top-level test of the L2's testbench. The cases are
listed below.

=============================  ==================================================  ==================================================
Test                           Stimulus                                            Expected outcome
=============================  ==================================================  ==================================================
Write to a pending line        core 0 sends ``READ_LINE`` X, then ``WRITE`` X      core 0's L1 model leaves X invalid after the
                               with ``keep`` clear before the fill arrives         fill, and its next read of X misses and returns
                                                                                   the written value
Park as an evict ends          core 0 makes line V dirty, then misses on X so      the atomic is re-admitted after the write-back
                               that V is evicted, and sends an atomic of V that    and answered, and core 0's next request of V is
                               is decided in the cycle of the write-back's B       answered
                               response
Park in the cycle of an end    two misses fill both trackers; a third miss of      the third miss is re-admitted and answered after
                               another line is decided in the cycle in which       the tracker ends
                               the last invalidation of a tracker is accepted
Back-to-back ``READ_LINE``     cores 0 and 1 send ``READ_LINE`` X in consecutive   a later accelerator ``WRITE`` X invalidates both
                               cycles on a resident line                           cores
Read behind a fill             a request of line X admitted in the cycle after     the response carries the filled data
                               the fill of X
Read two behind a write        a ``READ_LINE`` of line Y two cycles behind a       the read is held one cycle in arbitration and
                               ``WRITE`` of line X in the same set                 returns Y's data; no macro sees a read and a
                                                                                   write in one cycle
=============================  ==================================================  ==================================================

