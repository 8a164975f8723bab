===========================================
Siwa-SAU Job Dispatcher Interface Specification
===========================================

1 Description
=============

The job dispatcher (``sau_dispatch``) starts jobs on the cluster's
accelerators at times given in cycles or in symbols of the NR frame. Cores
submit jobs over one request channel of the cluster interconnect. Each job
waits in a time-ordered queue of its accelerator and is offered to the
accelerator exactly two cycles after it becomes due. Every response, offer,
end message, event and counter change appears on a cycle that this document
fixes, so a testbench can check cycles as well as values.

The dispatcher has no time base of its own. It takes the time base of the
synchronization unit on ``time_i``, so doorbells and job starts count the
same time, and a reset of the dispatcher alone leaves that time unchanged.

The block is synchronous to one clock (``clk_i``). It has one configuration
struct (``sau_dispatch_cfg_t`` in ``sau_dispatch_pkg``). Throughout this
document ``t`` is the cycle of a request's channel transfer, ``a`` an
accelerator and ``s`` a source.

1.1 Cycle convention
--------------------

Cycles are numbered by the rising edge that ends them. A handshake in cycle
``c`` means that valid and ready are both high in ``c`` and the transfer is
taken at the edge that ends it. An output said to be high in cycle ``c`` is
driven from a register loaded at the edge that ends cycle ``c − 1``. A state
change said to happen at the end of ``c`` is seen by every rule of cycle
``c + 1``.

1.2 Configuration
-----------------

The configuration constants are listed below. Formal runs use the reduced
values of the formal column.

=========================  =========  =========  =================================================
Field                      Full       Formal     Meaning
=========================  =========  =========  =================================================
``num_src``                32         2          sources on the request channel
``num_acc``                4          2          accelerators
``jobs_per_acc``           32         4          queue depth and job slots per accelerator
``sym_entries``            32         4          entries of the symbol table
``rsp_fifo_depth``         8          2          response FIFO entries
``event_fifo_depth``       16         2          event FIFO entries
``min_lead``               16         16         minimum lead of a start time, in cycles
=========================  =========  =========  =================================================

The field widths of the transfer types are those of the full size. A
smaller build refuses the values that lie beyond its configuration.

2 Ports
=======

The ports of ``sau_dispatch`` are listed below. Vectors indexed by source
or accelerator are packed arrays with index 0 in the lowest position.

=========================  =====  ===================================  ==========================================
Port                       Dir    Type                                 Description
=========================  =====  ===================================  ==========================================
``clk_i``                  in     1                                    Cluster clock
``rst_ni``                 in     1                                    Block reset, active low (section 9.1)
``src_rst_ni``             in     ``[num_src]``                        Source resets, active low (section 9.2)
``acc_rst_ni``             in     ``[num_acc]``                        Accelerator resets, active low (section 9.3)
``time_i``                 in     64                                   Time base of the current cycle
``req_valid_i``            in     1                                    Request channel valid
``req_ready_o``            out    1                                    Request channel ready
``req_i``                  in     ``sau_dispatch_req_t``               Request
``rsp_valid_o``            out    1                                    Response channel valid
``rsp_ready_i``            in     1                                    Response channel ready
``rsp_o``                  out    ``sau_dispatch_rsp_t``               Response or end message
``acc_start_valid_o``      out    ``[num_acc]``                        Start offer valid
``acc_start_ready_i``      in     ``[num_acc]``                        Start offer ready
``acc_start_o``            out    ``sau_dispatch_start_t [num_acc]``   Offered job
``acc_done_valid_i``       in     ``[num_acc]``                        Job done, one cycle
``acc_done_i``             in     ``sau_dispatch_done_t [num_acc]``    Done job and its code
``irq_o``                  out    1                                    Interrupt (section 10.3)
``psel_i``                 in     1                                    APB select
``penable_i``              in     1                                    APB enable
``pwrite_i``               in     1                                    APB write
``paddr_i``                in     12                                   APB address (byte)
``pwdata_i``               in     32                                   APB write data
``pstrb_i``                in     4                                    APB write strobes
``pprot_i``                in     3                                    APB protection (ignored)
``prdata_o``               out    32                                   APB read data
``pready_o``               out    1                                    APB ready
``pslverr_o``              out    1                                    APB error
=========================  =====  ===================================  ==========================================

``time_i`` carries a 41-bit frame number (bits 63 to 23) over a 23-bit cycle
count (bits 22 to 0), as the synchronization unit's time base does. The
block registers it, so the time of cycle ``c`` is seen by the rules of cycle
``c + 1``. The done port has no ready and takes one done per accelerator and
cycle.

Inputs are sampled at the rising edge of ``clk_i`` and must change only at
clock edges, except ``rst_ni``, which is asserted asynchronously (section
9.1). ``time_i`` feeds several registers, the time step compare and the
lead check among them, so it must not change between edges. The
synchronization unit's time base meets this also across that unit's block
reset (Siwa-SAU Interface Specification, section 2.1). No output depends
combinationally on ``time_i``.

3 Transfers
===========

3.1 Request
-----------

A request (``sau_dispatch_req_t``, 117 bits) holds the fields below, from
the most significant.

=============  =====  ==================================================================
Field          Bits   Description
=============  =====  ==================================================================
``source``     5      source ID
``tag``        6      tag, returned in the response and in the job's end message
``op``         3      opcode (section 3.3)
``acc``        3      accelerator of a submit
``form``       1      start form of a submit: 0 absolute, 1 symbol
``drop_late``  1      drop the job if it would start late (section 6.5)
``start``      34     start time of a submit, in the layout of its form
``word``       64     job word of a submit, passed to the accelerator unchanged;
                      the handle of a cancel in bits 14 to 0
=============  =====  ==================================================================

The start field has two layouts, listed below. Bits 25 to 23 of the absolute
form are ignored.

==============  =========  ================================================
Form            Bits       Fields
==============  =========  ================================================
absolute        33:26      ``frame``, low 8 bits of the frame number
                22:0       ``cycle``, cycle in the frame
symbol          33:26      ``frame``, low 8 bits of the frame number
                25:21      ``hsf``, half-subframe ``h``
                20:16      ``sym``, symbol ``s``
                15:0       ``offset``, offset ``o`` in cycles
==============  =========  ================================================

A cancel uses ``source``, ``tag``, ``op`` and the handle in ``word[14:0]``,
and ignores the other fields.

3.2 Handle
----------

A handle (``sau_dispatch_handle_t``, 15 bits) names one job. It holds the
accelerator in bits 14 to 13, the job slot in bits 12 to 8 and the slot's
8-bit generation in bits 7 to 0.

3.3 Opcodes
-----------

The opcodes are listed below. Every other value is refused with
``ST_BAD_OP``.

==================  =====  ===============================================
Opcode              Value  Operation
==================  =====  ===============================================
``JOB_SUBMIT``      0      queue a job for a start time (section 5)
``JOB_CANCEL``      1      remove a queued job (section 6.7)
==================  =====  ===============================================

3.4 Response and end message
----------------------------

The response channel carries ``sau_dispatch_rsp_t`` (95 bits), which holds
the fields below, from the most significant.

=============  =====  ==================================================================
Field          Bits   Description
=============  =====  ==================================================================
``kind``       1      0 response (``RSP_REQ``), 1 end message (``RSP_END``)
``source``     5      source of the request or of the job's submit
``tag``        6      tag of the request or of the job's submit
``status``     4      status code (section 3.5)
``handle``     15     handle of the job
``data``       64     data, by kind and status as below
=============  =====  ==================================================================

The handle and data of each kind of transfer are listed below.

=============================  ========================  ====================================================
Transfer                       ``handle``                ``data``
=============================  ========================  ====================================================
accepted submit                the new job's handle      64-bit start time of the job (section 4.2)
refused submit, unknown op     0                         0
cancel                         the request's handle      0
end message                    the job's handle          [15:0] lateness (section 8.1), [23:16] done code,
                                                         other bits 0
=============================  ========================  ====================================================

The lateness is zero for a job that never started. The done code is that of
the accelerator's done for ``ST_OK`` and ``ST_JOB_ERROR``, and zero for
every other end.

3.5 Status codes
----------------

The status codes are listed below.

=====================  =====  ==================================================================
Status                 Value  Meaning
=====================  =====  ==================================================================
``ST_OK``              0      request done; job ended by a done with code zero
``ST_BAD_OP``          1      unknown opcode
``ST_RANGE``           2      accelerator, half-subframe or symbol out of range
``ST_DISABLED``        3      accelerator disabled in ``ACC_ENABLE``
``ST_LATE``            4      start time less than the minimum lead ahead, or outside the window
``ST_FULL``            5      no free job slot on the accelerator
``ST_NOT_QUEUED``      6      cancel of a live job that is no longer queued
``ST_BAD_HANDLE``      7      cancel of a handle that names no live job of the source
``ST_DROPPED``         8      job dropped at the head because it would start late
``ST_ACCEL_RESET``     9      running job ended by its accelerator's reset
``ST_TIME_FAULT``      10     queued job ended by a time fault
``ST_JOB_ERROR``       11     job ended by a done with a nonzero code
=====================  =====  ==================================================================

3.6 Accelerator transfers
-------------------------

An offer (``sau_dispatch_start_t``, 79 bits) holds the job's handle over its
64-bit job word. A done (``sau_dispatch_done_t``, 23 bits) holds a handle
over an 8-bit done code.

4 Time
======

4.1 Keys and due cycles
-----------------------

A job's start time is kept as a 31-bit key: the low 8 bits of the frame
number over the 23-bit cycle count. ``T(c)`` is the value of ``time_i`` in
cycle ``c`` and ``T₃₁(c)`` its low 31 bits. Keys are compared modulo 2^31
over a window of 2^30 keys (128 frames). Key ``k`` is at or before key ``j``
when ``(j − k) mod 2^31 < 2^30``.

A job is due in cycle ``c`` when its key is at or before ``T₃₁(c)``. Its due
cycle ``d`` is the first cycle after ``t + 2`` in which it is due (the lead
check of section 4.2 makes sure that it is not due in ``t + 2``).
Normally that is the cycle in which the time base equals the key. A frame
reload skips the keys beyond the old frame's last cycle, and a job with such
a key is due in the first cycle of the new frame. A job once due stays due,
so a job that waits behind a busy accelerator or a long accelerator reset
never turns back into a future job.

4.2 Start time of a submit
--------------------------

A submit in absolute form gives the key ``{frame, cycle}`` directly. A
submit in symbol form is converted with the symbol registers (section 10)
as they stand at the start of cycle ``t + 1``:

``cycle = h · HSF_CYCLES + SYM_START[s] + o``

and its key is ``{frame, cycle}``. Software fills the symbol table from its
numerology and rounds the symbol boundaries to cycles as it chooses. A table
change affects only requests taken after it.

The lead of a submit is ``L = (key − T₃₁(t + 2)) mod 2^31``. The submit is
accepted only when ``min_lead ≤ L < 2^30``. Near a frame end the lead is
counted in key space, because the frame length is the radio's. The response
of an accepted submit returns the 64-bit start time ``T(t + 2) + L``, the
unique time within the window whose low 31 bits are the key.

4.3 Time faults
---------------

The time base only moves forward. In cycle ``c`` the block compares
``T(c − 1)`` with ``T(c − 2)`` as 64-bit unsigned numbers. A time fault is
detected in ``c`` when ``T(c − 1) < T(c − 2)`` (a backward step, as when the
synchronization unit is reset) or ``T(c − 1) − T(c − 2) ≥ 2^30`` (a forward
step of 128 frames or more). Smaller forward steps are legal and make the
skipped keys due, which lets a testbench cross long idle spans. The first
pair compared after the block reset is ``T(R)`` and ``T(R + 1)``, in cycle
``R + 2`` (section 9.1).

In the cycle ``f`` in which a fault is detected:

* No offer is loaded and no job is dropped, in any accelerator.
* Every job in a queue at the end of ``f`` that does not hold its
  accelerator's offer at the start of ``f`` is removed at the end of ``f``.
  This includes a job inserted at the end of ``f``. A removed job that is
  killed at the end of ``f``, by a mark of ``f`` included, is removed with no
  message. Every other removed job ends with ``ST_TIME_FAULT`` (end cycle
  ``f``).
* A cancel executing in ``f`` is answered ``ST_NOT_QUEUED``.
* A start handshake in ``f`` still starts its job.

The fault is logged (section 8.2) and held in ``FAULT_STATUS``. Jobs
accepted after the fault are checked against the new time and queued
normally.

5 Requests
==========

5.1 Request channel
-------------------

``req_ready_o`` is high in cycle ``c`` when the block is out of reset, ``c``
is not ``R`` (section 9.1), and the response FIFO entries at the start of
``c`` plus the requests taken in cycles ``c − 4`` to ``c − 1`` number fewer
than ``rsp_fifo_depth``. A request taken while ``req_ready_o`` is high is
counted whether or not it will be answered. Requests are handled in the order
of their transfers, one per cycle, through the stages below.

===========  ======================================================================
Cycle        Step
===========  ======================================================================
``t``        channel transfer
``t + 1``    opcode, accelerator range and enable checks; symbol product and
             table read
``t + 2``    symbol sum and its range check
``t + 3``    lead check against ``T(t + 2)``; job slot allocation; handle check of a
             cancel
``t + 4``    execute: insertion into the queue, or cancel; response written to the
             response FIFO
``t + 5``    response pending on the channel (section 7.1)
===========  ======================================================================

Every request that is answered is answered in cycle ``t + 5`` at the
earliest, and its response is written to the FIFO at the end of ``t + 4``.
The channel sustains one request per cycle while the response channel takes
one transfer per cycle.

5.2 Source reset during a request
---------------------------------

A request whose source is in reset (section 9.2) in any cycle from ``t`` to
``t + 3`` has no effect and gets no response. A submit whose source is in
reset in ``t + 4`` is queued and killed at the end of ``t + 4`` (section 6.6).
A cancel whose source is in reset in ``t + 4`` executes. In both cases the
response is not written.

5.3 Submit checks
-----------------

A submit is checked in the fixed order below, and the first check that fails
gives the status. A refused request changes no state.

=====  ==================================================================  =================
Order  Check                                                               Status
=====  ==================================================================  =================
1      ``op`` is a known opcode                                            ``ST_BAD_OP``
2      ``acc < num_acc``                                                   ``ST_RANGE``
3      ``ACC_ENABLE[acc]`` is set at the start of ``t + 1``                ``ST_DISABLED``
4      symbol form only: ``h < HSF_COUNT``, ``s < SYM_COUNT`` and          ``ST_RANGE``
       ``s < sym_entries``
5      ``min_lead ≤ L < 2^30`` (section 4.2)                               ``ST_LATE``
6      the accelerator has a free job slot at the start of ``t + 3``       ``ST_FULL``
=====  ==================================================================  =================

``HSF_COUNT`` and ``SYM_COUNT`` are read at the start of ``t + 1``. The
converted cycle is at most 30 · (2^18 − 1) + (2^18 − 1) + (2^16 − 1) =
8,191,968 for any register values, so it always fits the 23-bit cycle
count. The
accelerator's enable bit only gates new submits; queued jobs of a disabled
accelerator still start.

5.4 Job slots and handles
-------------------------

Each accelerator has ``jobs_per_acc`` job slots, and each slot carries an
8-bit generation. An accepted submit allocates a slot at the end of
``t + 3``: the first free slot at or after the accelerator's allocation
pointer, cyclically. The pointer then moves to the slot after the allocated
one. After the block reset every pointer is at slot 0 and every generation is
0. An allocation returns the slot's generation and then increments it modulo
256, so a handle recurs only after 256 allocations of its slot, and, where
every slot takes its turn, after 8,192 allocations on its accelerator.

A slot is live from its allocation until it is freed. It is freed at the
end of the cycle in which its job's end message is taken from the channel
or discarded, or at the end of the cycle of a silent end (a cancel or a
kill). A slot freed at the end of cycle ``c`` can be allocated in ``c + 1``.

5.5 Queue order
---------------

Each accelerator has one queue of up to ``jobs_per_acc`` jobs. An accepted
submit is inserted at the end of ``t + 4``. It is placed behind every job of
the queue that is due by ``T(t + 2)`` or was due before, behind every job
whose key is at or before its own, behind the job that loads its
accelerator's offer in ``t + 4``, and ahead of every other job. Jobs of
equal keys therefore keep the order of acceptance, and a far key never
overtakes a due job. A second submit to the same queue in the next cycle is
placed against the first.

6 Jobs
======

6.1 Job states
--------------

A job is queued from its insertion until its offer is loaded or it leaves
the queue. An offered job is still the head of its queue. A job is running
from the cycle after its start handshake until its end. Every accepted job
ends exactly once, as listed below.

==================  ==================================  ==================  ==============
End                 Cause                               Status              Message
==================  ==================================  ==================  ==============
done                accelerator's done                  ``ST_OK`` or        yes
                                                        ``ST_JOB_ERROR``
dropped             drop at the head (section 6.5)      ``ST_DROPPED``      yes
accelerator reset   reset while running (section 9.3)   ``ST_ACCEL_RESET``  yes
time fault          fault while queued (section 4.3)    ``ST_TIME_FAULT``   yes
canceled            cancel (section 6.7)                none                no
killed              source reset (section 6.6)          none                no
==================  ==================================  ==================  ==============

6.2 Offers
----------

Each accelerator has one offer register, which drives ``acc_start_valid_o``
and ``acc_start_o`` with the job's handle and job word. At the end of cycle
``c`` the offer register of accelerator ``a`` loads a job when all of the
following hold:

* the register is empty at the start of ``c``, or its job is taken in ``c``;
* no time fault is detected in ``c``, and ``a`` is not in reset in ``c``;
* the candidate is due by ``T(c − 1)``, that is, its due cycle ``d`` is
  ``c − 1`` or earlier;
* the candidate is not killed at the start of ``c``, and its source is not in
  reset in ``c``;
* if the candidate has ``drop_late`` set, ``c − d ≤ GRACE[a] + 1``.

The candidate is the head of the queue, or the job behind it when the head
leaves the queue in ``c`` (by a start handshake, a drop or a kill). The job
loaded is offered from ``c + 1``. ``acc_start_valid_o[a]`` is high in every
cycle in which the register holds a job and ``a`` is not in reset.

A job therefore rises on ``acc_start_valid_o`` exactly two cycles after its
due cycle when its accelerator is free: the due check of cycle ``d + 1``
uses ``T(d)``, and the offer is loaded at the end of ``d + 1``. After a
start handshake in cycle ``x``, the next job, if it is due, is offered from
``x + 1``, so jobs with equal keys start back to back in acceptance order.
A job inserted at the end of ``t + 4`` is first a candidate in ``t + 5``, so a
job whose due cycle is ``t + 3`` or earlier (only a frame reload or a
forward step between ``t + 2`` and ``t + 4`` can cause it) is offered from
``t + 6`` at the earliest and starts late.

An offer once presented stays unchanged until it is taken. It is withdrawn
only when its accelerator is in reset: the register is emptied at the end of
every cycle in which ``a`` is in reset, and its job stays at the head as a
queued job.

6.3 Start
---------

A start handshake in cycle ``x`` removes the job from its queue at the end of
``x``, and the job is running from ``x + 1``. Its lateness is
``x − (d + 2)``, saturated at 65,535. Several jobs can run on one
accelerator at once.

6.4 Done
--------

A done on accelerator ``a`` in cycle ``c`` is ignored when ``a`` is in reset
in ``c``. Otherwise, when its handle names a job of ``a`` that is running in
``c``, the job ends in ``c`` with ``ST_OK`` for code zero and
``ST_JOB_ERROR`` for any other code. A done whose handle names no job of
``a`` running in ``c`` is ignored and logged as a stray done (section 8.2).
A second done for the same job in a later cycle is stray.

6.5 Drop
--------

A job with ``drop_late`` set that would be offered later than
``2 + GRACE[a]`` cycles after its due cycle is dropped at the head instead.
In cycle ``c`` the head leaves the queue as a drop when it does not hold the
offer at the start of ``c``, is not killed at the start of ``c``, has
``drop_late`` set, is due, and ``c − d ≥ GRACE[a] + 2``, and no time fault
is detected in ``c``. It ends with ``ST_DROPPED`` (end cycle ``c``), and its
drop lateness is ``c − d − 1``, saturated at 65,535. A job keeps waiting and
may drop while its accelerator is in reset.

6.6 Kill
--------

At the end of every cycle ``c`` in which source ``s`` is in reset, every
queued job of ``s`` that does not hold its accelerator's offer at the start
of ``c + 1`` is marked killed, including a job inserted at the end of ``c``
and an offer withdrawn in ``c``. A killed job is never offered and ends
silently when it leaves its queue.

The head of a queue leaves it as a kill in any cycle in which it is killed
at the start of the cycle. Besides that, each queue removes in every cycle
the frontmost killed job behind its head, except in a cycle in which a
cancel that passed its handle check executes on that accelerator, whatever
its outcome.
Killed jobs count in the queue level until they leave. Jobs of the source
that hold an offer or are running go on to their end.

In one cycle a queue therefore takes at most one insertion, one removal (a
cancel or a killed job behind the head) and one departure at the head (a
start, a drop or a kill).

6.7 Cancel
----------

A cancel names a handle. In cycle ``t + 3`` the handle is checked against
the slots live at the start of ``t + 3``. It is refused with
``ST_BAD_HANDLE`` when its accelerator is not below ``num_acc``, its slot is
not below ``jobs_per_acc`` or not live, its generation differs from the
slot's, or the job's submit came from another source.

In cycle ``t + 4`` the cancel executes. It answers ``ST_OK``, removes the
job at the end of ``t + 4`` and frees its slot when the job is queued at the
start of ``t + 4``, is not killed, and does not load its accelerator's offer,
drop, or meet a time fault in ``t + 4``. A canceled job sends no end
message. In every other case the cancel answers ``ST_NOT_QUEUED`` and
changes nothing, and only the job's own end ends it.

6.8 Events that meet
--------------------

The outcome of events that meet on one job, queue, slot or FIFO in the same
cycle is listed below.

==========================================================  ==================================================================
Events in one cycle                                         Outcome
==========================================================  ==================================================================
cancel and offer load of the job                            offer loads; cancel ``ST_NOT_QUEUED``
cancel and drop of the job                                  drop ends the job; cancel ``ST_NOT_QUEUED``
cancel and time fault                                       fault ends the job; cancel ``ST_NOT_QUEUED``
cancel of a killed job                                      ``ST_NOT_QUEUED``; the kill ends it
source reset and offer load of a job of the source          no load; the job is killed
source reset and presented offer                            the offer stays; the job starts normally
source reset and drop of a job of the source                the drop happens; its message follows section 7.3
accelerator reset and done                                  done ignored; the job ends ``ST_ACCEL_RESET``
accelerator reset and offer                                 offer withdrawn; the job stays queued
time fault and start handshake                              the job starts; no offer loads behind it
time fault and drop condition                               the fault ends the job
two submits to one queue in consecutive cycles              the second is placed against the first
head departure and removal behind it                        both happen
message and response pending together                       round robin (section 7.1)
two or more events for the event FIFO                       one is written, the others are lost (section 8.2)
==========================================================  ==================================================================

7 Response channel
==================

7.1 Arbitration
---------------

The channel carries responses from the response FIFO and end messages from
the message register. The response FIFO holds ``rsp_fifo_depth`` entries in
order of writing, and its head is presented when responses have the
channel. The message register holds one end message.

The kind that has the channel in cycle ``c + 1`` is chosen at the end of
``c``. When a transfer is presented in ``c`` and not taken, it is
unchanged. Otherwise, when the FIFO and the message register both hold an
entry at the start of ``c + 1``, the kind other than that of the last
transfer taken gets the channel. When only one holds an entry, that kind
gets it, and when neither does, the choice is unchanged. After the block
reset responses have the channel and the last transfer taken counts as an
end message.

``rsp_valid_o`` is high in cycle ``c`` when responses have the channel and
the FIFO head is not discarded, or when messages have the channel and the
message register is full. A transfer once presented stays unchanged until
``rsp_ready_i`` is high. A FIFO head is removed at the end of the cycle in
which it is taken, and a discarded head when responses have the channel,
in that cycle, without being presented.

7.2 End messages
----------------

Every end except a cancel and a kill sends one end message to the job's
source. An end in cycle ``e`` makes its message pending from ``e + 2``. Each
job slot has one pending bit, so end messages never overflow.

At the end of every cycle ``c`` in which the message register is empty at
the start of ``c``, or its message is taken or discarded in ``c``, the
register loads one message pending at the start of ``c`` (and not
discarded in ``c``). It takes the first pending slot in round-robin order of
the slot number ``a · jobs_per_acc + slot``, starting from the slot after
the one it loaded last. After the block reset it starts from slot 0. The
slot stays live until the message is taken.

7.3 Source reset on the channel
-------------------------------

At the end of every cycle ``c`` in which source ``s`` is in reset:

* every response of ``s`` in the FIFO that is not presented in ``c`` is
  marked discarded;
* every message of ``s`` pending or in the message register, and not
  presented in ``c``, is discarded and its slot freed. The message of an
  end in cycle ``c − 1``, not yet pending, is discarded too.

A transfer presented in ``c`` stays until it is taken.

8 Monitor
=========

8.1 Lateness
------------

The lateness of a start is the number of cycles from its due cycle + 2 to
its start handshake, ``x − (d + 2)`` (section 6.3). A start is late when
its lateness exceeds ``LATE_LIMIT[a]`` at the start of ``x``.

8.2 Events
----------

The monitor logs the events below. Each arises in one cycle ``e``.

==============  ===========================================  =========================================
Event (kind)    Cycle ``e``                                  ``EVENT_DATA``
==============  ===========================================  =========================================
late start (1)  start handshake of a late start              lateness
drop (2)        drop                                         drop lateness (section 6.5)
reset (3)       accelerator reset cycle that ends one or     number of jobs it ended
                more running jobs
stray done (4)  done that names no running job               done code
time fault (5)  fault detection ``f``                        ``T(f − 1)[31:0]``
==============  ===========================================  =========================================

Up to 17 events can arise in one cycle. At the end of ``e + 1`` the event
FIFO (``event_fifo_depth`` entries) takes the first of the events of ``e``
in the order below, when it is not full at the start of ``e + 1`` or its
head is popped in ``e + 1``:

#. the time fault;
#. the events of accelerator 0, then 1, 2 and 3, each in the order reset,
   stray done, drop, late start.

Every other event of ``e`` is lost, and the lost-event counter ``LOST``
adds their number at the end of ``e + 1``. Writing an event sets the
``IRQ_STATUS`` bit of its kind at the end of ``e + 1``.

8.3 Counters
------------

Each accelerator has five 32-bit counters, which wrap. An event of cycle
``e`` is counted at the end of ``e + 1`` and read from ``e + 2``.

==============  ============================================================
Counter         Counts
==============  ============================================================
``SUBMITTED``   accepted submits, in their execute cycle ``t + 4``
``STARTED``     start handshakes
``LATE``        late starts
``DROPPED``     drops
``RESET``       running jobs ended by the accelerator's reset
==============  ============================================================

9 Resets
========

9.1 Block reset
---------------

``rst_ni`` is asserted asynchronously and released synchronously to
``clk_i``. It clears all state: queues, offers, job slots and generations,
allocation pointers, running jobs, pending messages, the response FIFO, the
arbitration state, the monitor, the counters and the registers. Let cycle
``R`` be the first cycle with ``rst_ni`` high. In ``R`` every source and
every accelerator counts as in reset and ``req_ready_o`` is low, so a
request presented in ``R`` is taken in ``R + 1`` at the earliest. No output
is valid while ``rst_ni`` is low.

9.2 Source reset
----------------

The block registers ``src_rst_ni``. Source ``s`` is in reset in cycle ``c``
when ``src_rst_ni[s]`` was low in ``c − 1``, or ``c`` is ``R``. A request
of a source in reset in its transfer cycle is taken and discarded, so a
source held in reset never blocks the channel. Sections 5.2, 6.6 and 7.3
give the rest. A request taken in the first cycle after a source reset ends
is handled normally.

9.3 Accelerator reset
---------------------

The block registers ``acc_rst_ni``. Accelerator ``a`` is in reset in cycle
``c`` when ``acc_rst_ni[a]`` was low in ``c − 1``, or ``c`` is ``R``. In every
cycle ``c`` in which ``a`` is in reset:

* ``acc_start_valid_o[a]`` is low, and the offer register is emptied at the
  end of ``c``; the job it held stays at the head as a queued job;
* every job running on ``a`` ends with ``ST_ACCEL_RESET`` (end cycle ``c``);
* a done on ``a`` is ignored.

Queued jobs stay queued. A due job can be offered again from the second
cycle after the reset ends: the offer is loaded at the end of the first
cycle in which ``a`` is out of reset.

10 Registers
============

10.1 Access
-----------

The registers are reached through an APB4 slave with 12-bit byte addresses
and 32-bit data. Every access completes with no wait state: ``pready_o`` is
high in every cycle from ``R`` on, a read returns the register as it stands
at the start of the access cycle, and a write takes effect at the end of
that cycle. An unmapped address and a write to a read-only register answer
with ``pslverr_o`` high and change nothing, and an unmapped read returns
zero. An address that is not a multiple of 4 is unmapped. Byte strobes other
than all ones are treated as all ones. When a write to a W1C register clears
a bit in the same cycle in which the monitor sets it, the bit stays set. Bits beyond a field are written as ignored and
read as zero.

10.2 Register map
-----------------

The registers are listed below. Reset values are zero unless given.
Registers of an accelerator at or above ``num_acc`` and symbol entries at or
above ``sym_entries`` are unmapped.

===============  =================  ======  ===========================================================
Offset           Name               Access  Fields
===============  =================  ======  ===========================================================
0x000            ``ID``             RO      block identifier, reset value 0x5344_0100
0x004            ``CONFIG``         RO      [7:0] ``num_src``, [11:8] ``num_acc``,
                                            [23:16] ``jobs_per_acc``, [31:24] ``sym_entries``
0x008            ``ACC_ENABLE``     RW      [``num_acc`` − 1:0] submit enable per accelerator
0x00c            ``HSF_CYCLES``     RW      [17:0] cycles per half-subframe, reset value 225,000
0x010            ``HSF_COUNT``      RW      [4:0] half-subframes per frame, reset value 20
0x014            ``SYM_COUNT``      RW      [5:0] symbols per half-subframe, reset value 14
0x020            ``IRQ_ENABLE``     RW      [4:0] interrupt enable per event kind 1 to 5
0x024            ``IRQ_STATUS``     W1C     [4:0] event of kind 1 to 5 logged
0x028            ``FAULT_STATUS``   W1C     [0] time fault, [1] backward step, [2] forward step
0x030            ``EVENT_LEVEL``    RO      [4:0] events in the event FIFO
0x034            ``EVENT_INFO``     RO      head event: [2:0] kind, [3] backward step,
                                            [5:4] accelerator, [12:8] source, [30:16] handle
0x038            ``EVENT_DATA``     RO      head event's data; a read pops the head
0x03c            ``LOST``           WC      events lost; a write clears it
0x040 + 4·a      ``GRACE0-3``       RW      [15:0] drop grace of accelerator ``a``, in cycles
0x050 + 4·a      ``LATE_LIMIT0-3``  RW      [15:0] late limit of accelerator ``a``, in cycles
0x060 + 4·a      ``QUEUE_LEVEL0-3`` RO      [5:0] jobs in the queue, [13:8] live job slots
0x100 + 0x20·a   ``SUBMITTED0-3``   RO      accepted submits
0x104 + 0x20·a   ``STARTED0-3``     RO      start handshakes
0x108 + 0x20·a   ``LATE0-3``        RO      late starts
0x10c + 0x20·a   ``DROPPED0-3``     RO      drops
0x110 + 0x20·a   ``RESET0-3``       RO      running jobs ended by accelerator reset
0x200 + 4·s      ``SYM_START0-31``  RW      [17:0] start cycle of symbol ``s`` in the half-subframe
===============  =================  ======  ===========================================================

``EVENT_INFO`` and ``EVENT_DATA`` read zero when the event FIFO is empty,
and a read of ``EVENT_DATA`` then pops nothing. The source and handle fields
of ``EVENT_INFO`` hold the job's for a late start and a drop, the done's
handle for a stray done, and zero otherwise. Bit 3 is set for a time fault
caused by a backward step. ``FAULT_STATUS`` is set at the end of ``f + 1``
whether or not the event was logged. A write to ``LOST`` in the cycle in which
events are lost leaves the number lost in that cycle.

The queue level counts every job in the queue, offered and killed jobs
included.

10.3 Interrupt
--------------

``irq_o`` is high in every cycle in which a bit of ``IRQ_STATUS`` is set
whose bit in ``IRQ_ENABLE`` is set, or ``LOST`` is nonzero, at the start of
the cycle. An event of cycle ``e`` therefore raises ``irq_o`` from
``e + 2``.
