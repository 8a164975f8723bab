===========================================
Siwa-SAU Job Dispatcher Unit Structure
===========================================

1 Units
=======

The job dispatcher is built from the units below. Each is one module, and
the top ``sau_dispatch`` holds one ingress, one launch unit per accelerator
(each with its queue), one response unit, one monitor and one register
block. Cycles and rules are those of the job dispatcher interface
specification, whose section numbers are cited here.

=========================  ==============================================================
Module                     Contents
=========================  ==============================================================
``sau_dispatch_pkg``       configuration, codes, transfer and internal types, key compare
``sau_dispatch_ingress``   request stages ``t + 1`` to ``t + 4``, checks, symbol
                           conversion, job slot pool (allocation, generations, source and
                           tag of each slot), response write, source-reset discard
``sau_dispatch_queue``     one accelerator's time-ordered queue: insertion, cancel,
                           due marks and wait counts, offer loads, departures, kill
                           sweep, fault flush
``sau_dispatch_launch``    one accelerator: its queue, job words (``sau_ram_1r1w``),
                           offer register, running jobs, done, accelerator reset, ends
``sau_dispatch_resp``      response FIFO, pending bits and message register, channel
                           round robin, source-reset discard
``sau_dispatch_monitor``   time step compare and fault, event FIFO, lost count,
                           counters, interrupt and fault status
``sau_dispatch_regs``      APB4 slave and register map, interrupt output
``sau_dispatch``           time and reset registers, unit wiring, top-level assertions
=========================  ==============================================================

2 Top-level signals
===================

The top registers ``time_i`` into ``time_q``, so ``time_q`` holds ``T(c −
1)`` in cycle ``c``, and ``time_key`` is its low 31 bits. It registers the
source and accelerator resets into ``src_reset`` and ``acc_reset``, which are
high in every cycle in which the source or accelerator is in reset (section
9.2 and 9.3 of the specification), and in cycle ``R``. These and the
monitor's ``fault`` (high in the cycle ``f`` in which a fault is detected)
are the shared inputs of the units.

The ingress drives its probe and execute transfers with the accelerator
index, and the top passes them to launch unit ``a`` with ``valid`` gated
by ``acc == a``.

3 Interfaces
============

Every signal below is listed from the unit that drives it. "Registered"
means that an event of cycle ``e`` is driven in ``e + 1``. Vectors of
slots are packed with slot 0 in the lowest position; per-accelerator and
per-slot tables are unpacked arrays ``[num_acc]`` and ``[jobs_per_acc]``.

3.1 Ingress
-----------

=============================  =================================  =========================================================
Signal                         Type                               Meaning
=============================  =================================  =========================================================
``req_ready_o``                1                                  channel ready (section 5.1)
``probe_o``                    ``sau_dispatch_probe_t``           request in ``t + 3``: submit key or cancel slot, for
                                                                  every submit that reaches its lead check and every cancel
                                                                  that reaches its handle check
``exec_o``                     ``sau_dispatch_exec_t``            request in ``t + 4``: accepted submit to insert, or cancel
                                                                  that passed its handle check
``word_wr_o``                  ``sau_dispatch_word_wr_t``         job word write at the end of ``t + 3``
``rsp_wr_o``                   ``sau_dispatch_rsp_wr_t``          response written to the FIFO at the end of ``t + 4``
``slot_gen_o``                 ``[num_acc][jobs] GenW``           generation of each live slot's job
``slot_src_o``                 ``[num_acc][jobs] SrcW``           source of each live slot's job
``slot_tag_o``                 ``[num_acc][jobs] TagW``           tag of each live slot's job
``live_count_o``               ``[num_acc] SlotW + 1``            live slots, for ``QUEUE_LEVEL``
``submitted_o``                ``[num_acc]``                      registered: accepted submit executed
=============================  =================================  =========================================================

The ingress also takes ``time_now_key_i``, the low 31 bits of ``time_i``
(``T(c)`` in cycle ``c``), and forms the lead of a submit in ``t + 2`` so
that the lead compare of ``t + 3`` starts from a register. It takes
``exec_removed_i[num_acc]`` (a cancel removed its job in
this cycle, from the launch units), ``free_i[num_acc]`` (slots freed at the
end of this cycle by the launch units and the response unit, OR-ed by the
top), ``rsp_fifo_level_i`` and the register outputs. A generation is that of
the live job: the pool keeps the next generation apart from the one it
exports.

3.2 Launch and queue
--------------------

``sau_dispatch_launch`` (parameter ``AccIndex``) holds one
``sau_dispatch_queue``. Its ports are listed below.

=============================  =================================  =========================================================
Signal                         Type                               Meaning
=============================  =================================  =========================================================
``acc_start_valid_o``          1                                  offer valid (section 6.2)
``acc_start_o``                ``start_t``                        offered handle and job word
``exec_removed_o``             1                                  the cancel of ``exec_i`` removed its job in this cycle
``free_o``                     ``[jobs]``                         slots freed at the end of this cycle by kills
``end_done_o``                 ``sau_dispatch_end_one_t``         registered: done end (status and code)
``end_drop_o``                 ``sau_dispatch_end_one_t``         registered: drop end
``end_reset_o``                ``[jobs]``                         registered: slots ended by accelerator reset
``end_fault_o``                ``[jobs]``                         registered: slots ended by a time fault
``slot_late_o``                ``[jobs] LateW``                   lateness of each slot's start, stable while the slot
                                                                  is live after its start
``mon_o``                      ``sau_dispatch_mon_t``             registered: started, late, drop, reset and stray
                                                                  events (``submitted`` zero)
``level_o``                    ``SlotW + 1``                      jobs in the queue
=============================  =================================  =========================================================

It takes ``time_key_i``, ``fault_i``, ``src_reset_i``, ``acc_reset_i``,
``grace_i``, ``late_limit_i``, ``probe_i``, ``exec_i``, ``word_wr_i``,
``slot_gen_i[jobs]``, ``slot_src_i[jobs]``, ``acc_start_ready_i``,
``acc_done_valid_i`` and ``acc_done_i``.

The queue's own ports are fixed below, because the queue has a testbench of
its own. In cycle ``c``:

=============================  =================================  =========================================================
Signal                         Type                               Meaning
=============================  =================================  =========================================================
``time_key_i``                 ``KeyW``                           ``T₃₁(c − 1)``
``fault_i``                    1                                  time fault detected in ``c``
``src_reset_i``                ``[num_src]``                      sources in reset in ``c``
``acc_reset_i``                1                                  accelerator in reset in ``c``
``grace_i``                    ``LimitW``                         ``GRACE`` of the accelerator
``probe_i``                    ``sau_dispatch_probe_t``           request in ``t + 3`` for this queue
``exec_i``                     ``sau_dispatch_exec_t``            request in ``t + 4`` for this queue
``start_i``                    1                                  start handshake of the offered head in ``c``
``exec_removed_o``             1                                  the cancel of ``exec_i`` removes its job at the end of
                                                                  ``c``
``load_o``                     1                                  the offer register loads at the end of ``c``
``load_slot_o``                ``SlotW``                          slot of the job loaded
``offered_o``                  1                                  the head holds the offer at the start of ``c``
``head_slot_o``                ``SlotW``                          slot of the head
``head_wait_o``                ``WaitW``                          ``c − d`` of the head, saturated, zero when not due
``next_slot_o``                ``[2] SlotW``                      slots at positions 0 and 1 at the start of ``c + 1``,
                                                                  for the job-word reads
``drop_o``                     1                                  the head leaves as a drop at the end of ``c``
``drop_slot_o``                ``SlotW``                          its slot
``drop_late_o``                ``LateW``                          its drop lateness ``c − d − 1``, saturated
``drop_source_o``              ``SrcW``                           its source
``fault_end_o``                ``[jobs]``                         slots ended by the fault of ``c`` (not killed)
``free_o``                     ``[jobs]``                         slots of killed jobs leaving at the end of ``c``
``level_o``                    ``SlotW + 1``                      jobs in the queue at the start of ``c``
=============================  =================================  =========================================================

The queue owns the offered flag of its head: it sets it with ``load_o``
and clears it when the head starts or the accelerator is in reset. The
launch unit's offer register holds the handle and job word, and
``acc_start_valid_o`` is the offered flag gated by ``acc_reset``.

3.3 Response unit
-----------------

The response unit takes ``rsp_wr_i``, the four end inputs of every launch
unit, ``slot_late_i``, ``slot_gen_i``, ``slot_src_i``, ``slot_tag_i`` and
``src_reset_i``. It drives the response channel, ``fifo_level_o`` (FIFO
entries at the start of the cycle) and ``free_o[num_acc][jobs]`` (slots
freed at the end of this cycle by a message taken or discarded). An end of
cycle ``e`` arrives in ``e + 1`` and sets its pending bit at the end of
``e + 1``.

3.4 Monitor
-----------

The monitor takes ``time_i``, ``time_q_i``, ``mon_i[num_acc]`` (each launch unit's
``mon_o`` with the ingress's ``submitted`` OR-ed in by the top),
``event_pop_i``, ``lost_clear_i``, ``irq_clear_i`` and ``fault_clear_i``
from the registers. It drives ``fault_o`` in cycle ``f`` from a register:
the step compare takes ``time_i`` against ``time_q_i`` a cycle ahead. It
also drives
``event_head_o`` (``sau_dispatch_event_t``), ``event_level_o``,
``counter_o[num_acc][5]`` (in the order of section 8.3), ``lost_o``,
``irq_status_o`` and ``fault_status_o``.

3.5 Registers
-------------

The register block drives ``acc_enable_o``, ``hsf_cycles_o``,
``hsf_count_o``, ``sym_count_o``, ``sym_start_o[sym_entries]``,
``grace_o[num_acc]``, ``late_limit_o[num_acc]``, ``event_pop_o``,
``lost_clear_o``, ``irq_clear_o``, ``fault_clear_o`` and ``irq_o``. It
takes the monitor's outputs, ``level_i[num_acc]`` and ``live_i[num_acc]``.
