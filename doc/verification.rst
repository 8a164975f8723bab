===================================
Siwa-SAU Verification Plan
===================================

1 Testbenches
=============

The block is verified at the top level, unit by unit and formally. The
top-level testbenches drive the ports of a build and compare every output in
every cycle against a reference model written from the specification. The
unit testbenches drive one unit with references of their own. The lock-bank
protocol is proved formally and modelled in Murphi. Planted test bugs check
that the tests can fail.

The environments are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Environment
     - Contents
     - Make target
   * - Cluster testbench
     - ``tb_cluster`` with requester, L2, APB, frame and reset agents, the
       reference model, the scoreboard and the covergroups
     - ``make test-top``, ``make test-top-vl``
   * - Fabric testbench
     - ``tb_fabric`` with the fabric master, ready driver, L2 and APB
       agents, the fabric model and the covergroups
     - ``make test-fab``, ``make test-fab-vl``
   * - Unit testbenches
     - ``dv/unit``: memory lane, lock bank, drain, ingress, doorbell,
       fairness, response and fabric interface
     - ``make test-unit``, ``make test-unit-vl``
   * - Formal proofs
     - lock banks and waiter table at the formal configuration
     - ``make formal``
   * - Protocol models
     - lock protocol and lock-bank pipeline
     - ``make model``
   * - Planted test bugs
     - mutants of ``dv/mutants/mutants.tsv``
     - ``make mutants``

The top-level scoreboard compares ready, responses, broadcasts, drain
requests, interrupts, the starvation flag, the time base on ``time_o`` and
APB reads cycle by cycle.
Directed tests add checks of their own, with expected values taken from the
specification or from an independent computation in the test. The lock tests
(``lock_skip``, ``lock_reset_meet``, ``lock_drain``, ``lock_take_order``)
also count each case they set up and fail a run in which a case was never
reached.

2 Runs
======

Each top-level run is one line of a run list with a test name, a seed and
optional plusargs (``dv/tests/tests.list`` and ``dv/tests/fab_tests.list``).
Every run executes in the simulator of record and in Verilator. A run passes
only with exit status zero, a closing line with no failure and no error
message, design assertions included. A run that fails against the design is
moved to the known-failing list of its build with the reason, and it keeps
running there. The unit testbenches run with seed 1 in both simulators.

3 Features
==========

The table below names, for each feature of the specification, the tests
that exercise it, the cover points that show it was reached (section 4.2)
and the assertions that guard it. Top-level tests are named as in the run
lists. Assertions are named by label where the RTL gives one. The other
concurrent assertions of a unit are given by unit and count.

.. list-table::
   :header-rows: 1
   :widths: 16 30 24 30

   * - Feature
     - Tests
     - Cover points
     - Assertions
   * - Ports and handshake (sections 2 and 4)
     - ``smoke_atomic``, ``smoke_take``, ``throughput``, ``random_mixed``;
       ingress unit test
     - ``port_cg``, ``meet_cg``
     - ``sau_port_queue`` (8), ``sau_ingress`` (13), ``sau_rr_arb`` (3),
       ``sau_age_arb`` (9), ``sau_resp`` (6)
   * - Ten atomics in 32 and 64 bits (sections 3 and 6)
     - ``ops_all``, ``same_word``, ``throughput``, ``random_mixed``;
       memory-lane unit test
     - ``atomic_cg.op_size_source``, ``cas_cg``, ``error_cg``
     - ``a_op_valid_known``, ``a_op_fields_known``, ``a_op_memory``,
       ``a_op_requester``, ``a_op_row``, ``a_op_half``,
       ``a_result_valid_known``, ``a_result_fields_known``,
       ``a_one_op_per_requester``, ``a_one_result_per_requester``,
       ``a_rd_addr_range``, ``a_wr_addr_range``
   * - Forwarding (section 6)
     - ``same_word``, ``throughput``; memory-lane unit test
     - ``atomic_cg.source_cp``
     - ``a_select_onehot``, ``a_select_exec_row``, ``a_select_wb_row``,
       ``a_select_written_row``, ``a_ram_not_stale``,
       ``a_read_write_collision``
   * - Take, release and cancel (sections 5.2, 5.3, 5.6)
     - ``smoke_take``, ``handoff``, ``bad_release``, ``lock_corners``,
       ``take_grant_race``, ``random_mixed``; lock-bank unit test
     - ``take_cg``, ``release_cg``, ``cancel_cg``, ``wrap_cg``
     - ``mutex_one_holder_a``, ``mutex_take_a``, ``mutex_release_a``,
       ``order_take_grant_a``, ``order_take_wait_a``, ``tickets_issue_a``,
       ``tickets_take_grant_a``, ``tickets_cancel_a``, ``tickets_books_a``;
       ``sau_lock_bank`` (13), ``sau_waiter`` (8)
   * - Drain handshake (section 5.4)
     - ``handoff``, ``parallel_release``, ``stale_ack``, ``lock_corners``,
       ``random_mixed``;
       drain unit test
     - ``drain_cg``, ``ignored_ack_cg``
     - ``handoff_acts_a``; ``sau_drain`` (19)
   * - Skip chains and events that meet (sections 5.5, 5.7)
     - ``skip_chain``, ``skip_long``, ``ticket_wrap``, ``cancel_race``,
       ``contention``, ``event_burst``; lock-bank unit test
     - ``skip_cg``, ``meet_cg``, ``cancel_cg``
     - ``order_lookup_a``, ``order_cand_a``, ``order_grant_a``,
       ``order_grant_id_a``, ``order_skip_a``, ``order_final_a``,
       ``order_bcast_a``, ``tickets_skip_a``, ``tickets_free_a``,
       ``handoff_steps_a``, ``handoff_bound_a``, ``handoff_bcast_a``,
       ``handoff_busy_a``, ``inv_loop_a``, ``inv_step_a``
   * - Force-advance and inspect (section 10.3)
     - ``force_advance``, ``force_cases``, ``holder_reset``,
       ``stale_release``; lock-bank unit test
     - ``command_cg``, ``skip_cg.cause_cp``
     - ``handoff_force_a``, ``mutex_loop_a``; ``sau_regs`` (10)
   * - Requester reset (section 9.2)
     - ``req_reset``, ``reset_states``, ``holder_reset``, ``skip_chain``;
       lock-bank and memory-lane unit tests
     - ``requester_reset_cg``, ``port_cg.requester_cp``
     - ``order_skip_a``, ``inv_waiters_a``
   * - Skip-loop cycles: broadcast in ``a + 3 + k`` and events of the bank
       accepted from then on, for 0, 1, several and ``num_req − 1`` skips
       through canceled records, CANCELED entries and waiters reset in or
       one cycle before the step (sections 4.3, 5.5, 5.7, 10.3)
     - ``lock_skip``, with takes of free locks of the bank offered in
       ``a + 1`` to ``a + 3 + k`` and a random phase with short waits,
       requester resets and forced advances
     - case counts of ``lock_skip``, ``skip_cg``
     - ``handoff_busy_a``, ``handoff_steps_a``, ``order_skip_a``
   * - Requester reset, or its cancel of a lock of another bank, in
       ``s − 1``, ``s`` or ``s + 1`` of the loop step ``s`` that frees its
       canceled record (sections 5.6, 5.7, 9.2)
     - ``lock_reset_meet``
     - case counts of ``lock_reset_meet``, ``requester_reset_cg``
     - ``inv_waiters_a``
   * - Release-queue room, the entries a rise covers, completions of one
       acknowledgment on every bank and on one bank in age order,
       force-advances that remove a queued release, and the first rise
       after the block reset (sections 5.4, 9.1, 10.3)
     - ``lock_drain``
     - case counts of ``lock_drain``, ``drain_cg``, ``command_cg``
     - ``sau_drain`` (19)
   * - Takes offered together, and a take executed one to three cycles
       before the advance of its lock with its granted flag (sections 5.2,
       5.7)
     - ``lock_take_order``
     - case counts of ``lock_take_order``, ``take_cg``
     - ``order_take_wait_a``, ``order_lookup_a``
   * - Block reset (section 9.1)
     - ``block_reset``, ``stale_ack``, ``regs_reset``
     - ``block_reset_cg``, ``port_cg.block_cp``, ``first_apb_cg``
     - none specific
   * - Doorbells and the time base (section 7)
     - ``doorbell_basic``, ``doorbell_corners``, ``random_mixed``,
       ``regs_basic``; doorbell unit test
     - ``doorbell_cg``, ``timed_cg``, ``error_cg``
     - ``sau_doorbell`` (7), ``sau_doorbell_core`` (6), ``sau_timebase`` (4)
   * - Fairness (section 11)
     - ``fairness_basic``, ``event_burst``, ``smoke_take`` with reset
       limits; fairness unit test
     - ``starve_cg``, ``event_level_cg``, ``event_kind_cg``
     - ``sau_fairness`` (12)
   * - Registers (section 10)
     - ``regs_basic``, ``regs_sweep``, ``regs_reset``
     - ``register_cg``, ``first_apb_cg``, ``command_cg``
     - ``sau_regs`` (10)
   * - Fabric channels (sections 8.1, 8.2)
     - ``fab_smoke``, ``fab_order``, ``fab_full``, ``fab_backpressure``,
       ``fab_tag_reuse``, ``fab_random``, ``fab_bins``, ``fab_alloc_overlap``;
       fabric interface unit test
     - ``fab_table_cg``, ``fab_order_cg``, ``fab_stall_cg``,
       ``fab_source_cg.tag_reuse``
     - ``sau_fabric_if`` (10), ``sau_fabric`` (2)
   * - Allocation of a table entry while another entry's response arrives
       or waits on the channel (sections 8.1 to 8.3)
     - ``fab_alloc_overlap``, with the second request 1 to 16 cycles after
       the first, its source in reset across the handshake or the channel
       stalled for 1 to 6 cycles
     - ``fab_source_cg.discard``, ``fab_stall_cg``
     - ``sau_fabric_if`` (10)
   * - Source reset (section 8.3)
     - ``fab_reset``, ``fab_alloc_overlap``; fabric interface unit test
     - ``fab_source_cg``
     - ``sau_fabric_if`` (10)
   * - Same-word forwarding in detail (sections 4.2 and 6): distances of 1
       to 5 or more lane acceptance cycles, every opcode and pair of sizes
       and halves, compare-and-swap hits and misses, minimum and maximum
       around the sign bits, back-to-back chains, words of one lane that
       differ in one row bit, both lanes of a bank
     - ``mem_forward``, which also checks every old value and the final
       words against its own copy of each word
     - Counts of the test, which fails on an empty bin: distance x opcode,
       distance x earlier and later size, distance x size x hit or miss,
       distances 1 to 3 x comparing opcode x size x sign bits equal or
       not, each row bit interleaved, both lanes of a bank at distance 1
       in one cycle, a chain of 32
     - as for forwarding
   * - Memory operations killed by a requester reset in each stage, and
       block resets within a same-word chain (sections 6, 9.1 and 9.2)
     - ``mem_kill``, which also checks every old value and the final words
       against its own copy of each word
     - Counts of the test, which fails on an empty bin: kill in ``a + 1``
       to ``a + 4`` x previous operation on the word at distance 1, 2, 3
       or none in flight x next one at distance 1, 2, 3; chain operations
       accepted 1 to 5 cycles before ``rst_ni`` falls; same-word
       operations accepted from ``R + 2``
     - as for forwarding

4 Functional coverage
=====================

4.1 Sampling
------------

The covergroups sit in ``dv/tb/sau_coverage.svh`` for the cluster testbench
and ``dv/tb/sau_fab_coverage.svh`` for the fabric testbench. Each is sampled
from the port values of a cycle as the environment sees them, and from
nothing inside the design or the model.

Every target answers 4 cycles after it accepts a request, so the
acceptance cycle of a request is its response cycle minus 4. A request
reaches the head of its port queue in the cycle after its handshake, or in
the cycle after the request ahead of it is accepted. The collector keeps a
view of every lock from these cycles: ``serving`` from the broadcasts
(zero after the block reset), tickets and owners from the take responses,
and pending releases from the release responses and the drain
acknowledgments that cover them.

The operand source of a memory operation follows from the distance, in
acceptance cycles, to the previous answered operation on the same word. The
mapping is shown below.

========  ================  ==========================================================
Distance  Source            Reason
========  ================  ==========================================================
1         execute           the earlier operation executes while the later selects
2         write-back        the earlier result sits in the write-back register
3         written           the earlier word was written in the previous cycle
4 or      RAM               the write has reached the memory, or no earlier operation
more                        on the word was seen since the block reset
========  ================  ==========================================================

The skip count of an advance is the distance between the serving value of
its broadcast and the previous one, minus one. An advance is a force-advance
when a successful force-advance command on the lock completed ``1 + k``
cycles before the broadcast, and a release completion otherwise. Its
acceptance cycle is the broadcast cycle minus ``3 + k``. Events that meet
are counted per lock bank and cycle over the cycles in which each port
head, release completion and supervisor command waits for its bank. A
release head counts from the cycle in which it reaches the head, even while
its release queue has no room. Counts are closed 64 cycles behind the
present, so an event that waited longer is counted for its last 64 cycles
only.

4.2 Cover points
----------------

The cover points are listed below. Crosses are plain crosses of all their
bins.

.. list-table::
   :header-rows: 1
   :widths: 22 54 24

   * - Covergroup
     - Bins
     - Sampled at
   * - ``atomic_cg``
     - 10 opcodes x 2 sizes x 4 operand sources (section 4.1)
     - memory response
   * - ``cas_cg``
     - low half, high half, whole word x stored, kept
     - compare-and-swap response
   * - ``error_cg``
     - bad opcode, memory range, misaligned, lock range, doorbell range, core in
       reset
     - refused response
   * - ``port_cg``
     - wait for ready (0, 1 to 3, 4 or more cycles), handshake in ``R + 1``,
       handshake in the first cycle after a requester reset
     - handshake
   * - ``take_cg``
     - granted, granted by upgrade, waiting, ``ST_WAIT_BUSY``, ``ST_OWN_LOCK``,
       ``ST_CANCEL_PENDING``
     - take response
   * - ``release_cg``
     - accepted, ``ST_NOT_OWNER``, double release (``ST_NOT_HELD`` while the
       requester's own release is pending), other ``ST_NOT_HELD``
     - release response
   * - ``cancel_cg``
     - accepted, ``ST_NO_WAIT``, cancel of the next ticket offered with the
       release completion and accepted first, the same accepted second
     - cancel response
   * - ``wrap_cg``
     - outstanding tickets (1 to 10, 11 to 19, 20) x range across the wrap of 255
       to 0
     - take response
   * - ``skip_cg``
     - skips 0, 1, 2, 3, 4 to 9, 10 to 18, 19; completion or force-advance
     - broadcast
   * - ``meet_cg``
     - events waiting on one bank: 1, 2, 3, 4, 5 or more
     - every bank and cycle
   * - ``drain_cg``
     - acknowledgment delay after the rise (0, 1 to 3, 4 to 15, 16 or more) and
       releases covered (1, 2, 3 or more)
     - acknowledgment taken
   * - ``ignored_ack_cg``
     - acknowledgment while the request is low
     - acknowledgment
   * - ``command_cg``
     - inspect, force-advance of a HELD lock, of a RELEASING lock, refused with
       ``ST_STALE``
     - command ``pready``
   * - ``requester_reset_cg``
     - reset while holding, while waiting, with a memory operation outstanding,
       with a release pending
     - first cycle in reset
   * - ``block_reset_cg``
     - outstanding requests (none, 1 to 7, 8 or more), a lock held, a drain
       request high
     - ``rst_ni`` falling
   * - ``first_apb_cg``
     - setup phase in ``R`` or ``R + 1`` x read, write
     - APB access phase
   * - ``register_cg``
     - 18 registers and unmapped addresses x read, write
     - APB ``pready``
   * - ``event_level_cg``
     - ``EVENT_LEVEL`` read as 0, 1 to 15, 16
     - APB read
   * - ``event_kind_cg``
     - head event of a wait, of a hold
     - APB read of ``EVENT_LOCK``
   * - ``doorbell_cg``
     - 5 doorbell opcodes x done, refused with ``ST_IN_RESET``
     - doorbell response
   * - ``timed_cg``
     - arm in the past, arm at the present time, fired by equality, skipped by
       the frame reload, equal to the reload value
     - arm response and each cycle
   * - ``starve_cg``
     - ``starve_o`` high
     - every cycle
   * - ``fab_table_cg``
     - request held against a full table
     - ready low outside ``R``
   * - ``fab_order_cg``
     - memory word, lock, doorbell core x 1, 2, 3 or more earlier requests of the
       source on it outstanding
     - request handshake
   * - ``fab_stall_cg``
     - stall length (1, 2 to 3, 4 to 15, 16 or more) x response, now-serving
       message
     - transfer taken
   * - ``fab_source_cg``
     - source reset with nothing or something outstanding, request discarded in
       reset, response presented to a source in reset, tag reused while
       outstanding
     - request and response

4.3 Bin check
-------------

``get_coverage()`` returns zero in Verilator, so the bins are read from
Verilator's coverage data file. The Verilator builds add
``--coverage-user``, and the data of every run is merged into one file.
``dv/cover/check_bins.py`` reads the merged file:

.. code-block:: sh

   python3 dv/cover/check_bins.py --data MERGED.dat --exclude dv/cover/bins_excluded.tsv

It prints the hit and total bins per covergroup and fails on an unreadable
file, a file with no covergroup bins, an unhit bin that the exclusion table
does not name, a malformed exclusion and an exclusion that matches no bin.
Each line of ``dv/cover/bins_excluded.tsv`` holds a bin pattern (shell
wildcards on ``covergroup.point.bin``) and the reason, separated by a tab.
The simulator of record prints the coverage of each group at the end of a
run.

5 Not covered
=============

The items below are not shown by a cover point or not exercised at the top
level.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Read of the write-only ``CMD`` register
     - The specification gives no read value, so no test reads it and its
       bin is excluded.
   * - Killed memory operations in the forwarding distance
     - A killed operation gives no response, so the coverage model, which
       classes an operation by the last answered one on its word, has no bin
       for it. ``mem_kill`` counts each kill stage against the distance of the
       operation before it on the word and of the one after it, and fails
       unless all 48 such cases occur.
   * - Events offered while their bank is busy, release heads without queue
       room
     - ``meet_cg`` counts waiting events, not offers, because the offer is
       not visible at the ports.
   * - An acknowledgment while the drain request is low in the cycle that
       would decide its rise (section 5.4)
     - The L2 acknowledges a low request only in the two cycles after a fall
       without acknowledgment, which happens only at the block reset, while
       drain requests stay low for ``drain_quiet_cycles``. The block reports
       any other acknowledgment while low as an error, so no test drives one.
   * - Release completions that retire with no effect
     - They leave no trace at the ports and are not counted in ``meet_cg``.
   * - Partial APB strobes and ``pprot_i``
     - Driven at random by the APB agent and checked by the scoreboard, with
       no cover point.
   * - Interrupt lines and the time base registers
     - Checked cycle by cycle by the scoreboard and by ``doorbell_basic`` and
       ``regs_basic``, with no cover point of their own.
   * - Fabric table occupancy between empty and full
     - Only the full table is a cover point.
   * - The lock-invariant checker in Verilator
     - The Verilator build leaves it out because of its build time, so it
       runs in the simulator of record only.

6 Job dispatcher
================

6.1 Testbench
-------------

The job dispatcher is verified at the top level of ``sau_dispatch`` in its
full configuration, and its queue by a unit testbench at the full and formal
sizes. The top-level testbench ``tb_dispatch`` drives every port from its
agents (sources and channel master, accelerators, APB, response-channel
ready, resets and time base) and compares every output in every cycle
against the cycle-predicting reference model. Directed tests add checks of
their own, with expected values taken from the specification. The
covergroups sit in ``dv/dispatch/sau_dispatch_coverage.svh``.

Each run is one line of ``dv/tests/dispatch_tests.list``. The list runs with
``make test-dispatch`` in the simulator of record and ``make
test-dispatch-vl`` in Verilator, and takes about 3 minutes in each on an
unloaded machine.

6.2 Features
------------

The table below names, for each feature of the dispatcher specification,
the tests that exercise it and the cover points that show it was reached.
Tests are named as in the run list, without the ``dsp_`` prefix. The random
tests (``random``, ``random_busy``, ``random_reset``, ``random_drop``,
``random_steps``, ``random_cancel``, ``random_window``) reach most features
as well and are listed only where a feature depends on them.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Feature
     - Tests
     - Cover points
   * - Request channel and stages (section 5.1)
     - ``smoke``, ``throughput``, ``rsp_held``, ``random_busy``
     - ``dsp_pool_cg.rsp_fifo``, ``dsp_meet_cg.submits_in_a_row``
   * - Submit checks in their order (sections 4.2, 5.3)
     - ``errors``, ``min_lead``, ``window``, ``nr``
     - ``dsp_response_cg``, ``dsp_status_cg``
   * - Job slots and handles (section 5.4)
     - ``slot_reuse``, ``pool_full``
     - ``dsp_pool_cg.job_slots``, ``dsp_pool_cg.all_slots``
   * - Queue order and equal keys (section 5.5)
     - ``equal_keys``, ``far_key_busy``, ``throughput``
     - ``dsp_key_cg.equal_queued``, ``dsp_key_cg.equal_back_to_back``,
       ``dsp_pool_cg.queue``
   * - Due cycles and the frame reload (section 4.1)
     - ``reload``, ``frame_end_key``, ``forward_step``
     - ``dsp_key_cg`` due bins, ``dsp_key_cg.across_frame``
   * - Offers, starts and lateness (sections 6.2, 6.3, 8.1)
     - ``smoke``, ``late_all``, ``late_saturation``
     - ``dsp_end_cg.done``, ``dsp_key_cg.equal_back_to_back``
   * - Done (section 6.4)
     - ``smoke``, ``done_reset``, ``random``
     - ``dsp_end_cg.done``, ``dsp_end_cg.job_error``
   * - Drop (section 6.5)
     - ``drop``, ``cancel_meets``, ``late_saturation``, ``random_drop``
     - ``dsp_end_cg.dropped``
   * - Kill (section 6.6)
     - ``src_reset``, ``cancel_killed``, ``reset_source``
     - ``dsp_end_cg.killed``
   * - Cancel (section 6.7)
     - ``errors``, ``cancel_meets``, ``cancel_killed``, ``random_cancel``
     - ``dsp_end_cg.canceled``, ``dsp_response_cg.not_queued``,
       ``dsp_response_cg.bad_handle``
   * - Events that meet (section 6.8)
     - ``cancel_meets``, ``cancel_killed``, ``done_reset``, ``src_reset``,
       ``forward_step``
     - ``dsp_meet_cg``
   * - Time faults (section 4.3)
     - ``backward_step``, ``forward_step``, ``random_steps``
     - ``dsp_end_cg.time_fault``, ``dsp_meet_cg.fault_start``
   * - Response channel and end messages (section 7)
     - ``rsp_held``, ``src_reset``, ``random_busy``
     - ``dsp_status_cg``, ``dsp_pool_cg.all_slots``
   * - Monitor, events and counters (section 8)
     - ``late_all``, ``late_saturation``, ``regs``
     - ``dsp_pool_cg.event_fifo``, ``dsp_pool_cg.lost``
   * - Block, source and accelerator resets (section 9)
     - ``src_reset``, ``acc_reset``, ``done_reset``, ``reset_block``,
       ``reset_source``, ``reset_acc``, ``random_reset``
     - ``dsp_reset_cg``, ``dsp_meet_cg.source_reset_offer``,
       ``dsp_meet_cg.acc_reset_done``
   * - Registers and interrupt (section 10)
     - ``regs``, ``late_all``
     - None, as the scoreboard checks every read and every cycle

6.3 Sampling
------------

The collector is called in every cycle before the scoreboard steps the
reference model. It reads the ports of the cycle, the testbench's records of
requests and jobs, and the model's observers, which then give the state at
the start of the cycle: the due cycle, kill mark and running state of a job,
the queue levels, the live job slots, the event FIFO level and the register
values. It reads nothing inside the design.

A job's state at the start of a cycle is judged as below, and a job whose
state cannot be told is not sampled.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Condition
   * - running
     - The model's job is running.
   * - offered
     - The job is presented in the cycle. Where the accelerator's offer is
       not visible (an accelerator or block reset starting in the cycle),
       the job was presented in the cycle before and not taken.
   * - message pending
     - A done of the job was seen and its end message has not been taken.
   * - queued
     - The job has not started, is not held by the offer register, is not
       killed, and can have left its queue neither by a time fault nor by a
       cancel since its insertion. A drop-late job that is due must also be
       within its grace, so that it cannot have been dropped.

A cancel is judged in its execute cycle ``t + 4`` and counted when its
response ``ST_NOT_QUEUED`` is taken. The conditions of each meeting are
listed below. Each is sufficient, so a bin is never hit by a cancel that met
something else.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Bin
     - Condition in the execute cycle ``x``
   * - ``cancel_load``
     - The job is not held at the start of ``x`` and is presented in
       ``x + 1``.
   * - ``cancel_drop``
     - The job is not held, not killed and no fault is detected in ``x``,
       ``x`` is the first cycle in which its drop is allowed
       (``x − d = GRACE + 2``, with ``GRACE`` unchanged since ``d``), and the
       job ends ``ST_DROPPED``.
   * - ``cancel_fault``
     - A fault is detected in ``x`` and none since the job's insertion, the
       job is not held and not killed, and it ends ``ST_TIME_FAULT``.
   * - ``cancel_killed``
     - The job is marked killed at the start of ``x``.

A job's due cycle ``d`` is read from the model at its first offer and at
its drop message. The time base of ``d`` then tells how it became due: by
equality with its key, by equality at cycle 0 of a new frame, by a reload
that skipped its key, or by a forward step. A job whose due cycle is
``t + 3`` or earlier became due before its insertion.

6.4 Cover points
----------------

The cover points are listed below. Every group is a plain list of bins,
except the cross of ``dsp_reset_cg``.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Covergroup
     - Bins
     - Sampled at
   * - ``dsp_status_cg``
     - the 12 status codes
     - response or end message taken
   * - ``dsp_response_cg``
     - accepted submit, accepted cancel, unknown opcode, accelerator out of
       range, half-subframe out of range, symbol at or above ``SYM_COUNT``,
       symbol beyond the table, disabled accelerator, lead below the
       minimum, lead beyond the window, no free slot, ``ST_NOT_QUEUED``,
       ``ST_BAD_HANDLE``
     - response taken
   * - ``dsp_end_cg``
     - done with code zero, done with a nonzero code, dropped, accelerator
       reset, time fault, canceled, killed
     - end message taken; accepted cancel; first cycle after a kill mark
   * - ``dsp_meet_cg``
     - cancel with offer load, with drop, with time fault, of a killed job;
       source reset with a presented offer of the source; accelerator reset
       with a done of a running job; time fault with a start handshake; two
       accepted submits to one queue in consecutive cycles
     - cancel response; reset, start and done cycles; submit response
   * - ``dsp_key_cg``
     - key equal to that of a queued job of the accelerator, equal keys
       started back to back, start time in a later frame than
       ``T(t + 2)``, due by equality, due by equality at cycle 0 of a frame,
       due by a reload that skipped the key, due by a forward step, due
       before insertion
     - submit response, start handshake, first offer, drop message
   * - ``dsp_pool_cg``
     - refused with ``ST_FULL``, a queue of ``jobs_per_acc`` jobs, every job
       slot live, ``req_ready_o`` low outside ``R``, event FIFO full,
       ``LOST`` nonzero
     - response taken; every cycle
   * - ``dsp_reset_cg``
     - block, source, accelerator reset x queued, offered, running, message
       pending
     - first cycle of the reset, for every job the reset reaches

6.5 Exclusions
--------------

The coverage exclusions of the dispatcher are listed below. They are kept
with their reasons in ``dv/cover/exclusions.vlt`` and
``dv/cover/bins_excluded.tsv``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Accelerator range check of a per-accelerator register address
     - The accelerator field of the address is two bits and the full build
       has four accelerators, so every such address is in range.
   * - ``dsp_response_cg.range_table``
     - The symbol field of a request is five bits and the full build has 32
       symbol entries, so no symbol lies beyond the table. Only a smaller
       build can refuse it.

6.6 Results
-----------

The figures below were measured by ``make coverage`` over the 9 unit
benches, the 64 cluster runs, the 20 fabric runs and the 42 dispatcher runs.
The dispatcher's column counts ``rtl/sau_dispatch*.sv`` alone, after the
exclusions of section 6.5.

==========  ==========================  ========================
Figure      ``rtl/``                    ``rtl/sau_dispatch*.sv``
==========  ==========================  ========================
Lines       99.96 % (2,559 of 2,560)    100 % (992 of 992)
Branches    99.9 % (1,118 of 1,119)     100 % (413 of 413)
==========  ==========================  ========================

Every bin of the dispatcher's covergroups is hit (72 of 72, with one bin
excluded). The line and branch left in ``rtl/`` is the frame carry of
``sau_timebase``, which is outside the dispatcher.

7 Shared L2
===========

7.1 Testbench
-------------

The shared L2 is verified at the top level of ``sau_l2`` in its full
configuration, and its bank by a unit testbench at the full and formal
sizes. The top-level testbench ``tb_l2`` drives every port from its agents
(cores with their L1 models, accelerators, the AXI memory, drains and APB)
and checks every response, invalidation, drain acknowledgment, memory
transfer and register read against the reference model of the L2
specification. Directed tests add checks of their own, with expected values
taken from the specification.

Each run is one line of ``dv/tests/l2_tests.list``. The list runs with
``make test-l2`` in the simulator of record and ``make test-l2-vl`` in
Verilator.

7.2 Features
------------

The table below names, for each feature of the L2 specification, the tests
that exercise it and the cover points that show it was reached. Tests are
named as in the run list. The random tests (``l2_random``,
``l2_random_collide``, ``l2_random_reset``) reach most features as well and
are listed only where a feature depends on them.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Feature
     - Tests
     - Cover points
   * - Opcodes, sizes and responses (section 3)
     - ``l2_smoke``, ``l2_atomics``, ``l2_line_beats``, ``l2_cover_access``
     - ``l2_access_cg``, ``l2_response_cg``
   * - Sharers and invalidations (section 4)
     - ``l2_evict_sharers``, ``l2_inv_slot``, ``l2_model_pending_write``,
       ``l2_model_back_to_back``, ``l2_cover_four_banks``
     - ``l2_inv_cg``
   * - Order per port and per line (section 5)
     - ``l2_same_word``, ``l2_jl1``, ``l2_random_collide``
     - ``l2_park_cg.wait_entry``, ``l2_park_cg.readmit_chained``
   * - Pipeline, hit and miss timing (sections 6.1 to 6.3, 6.9)
     - ``l2_throughput``, ``l2_miss_timing``, ``l2_miss_arvalid``,
       ``l2_model_read_behind_fill``, ``l2_model_read_behind_write``
     - ``l2_access_cg``
   * - Decision, park buffer and re-admission (sections 6.4, 6.5)
     - ``l2_park_full``, ``l2_trackers_busy``, ``l2_model_late_parker``,
       ``l2_model_park_at_end``, ``l2_random_collide``
     - ``l2_park_cg``, ``l2_resource_cg``
   * - Victims and way reservation (section 6.6)
     - ``l2_ways_reserved``, ``l2_victim_wb_pending``, ``l2_evict_sharers``
     - ``l2_inv_cg.victim``, ``l2_resource_cg.writeback``
   * - Output queues and invalidation slots (section 7)
     - ``l2_inv_slot``, ``l2_line_beats``, ``l2_cover_four_banks``
     - ``l2_queue_cg``
   * - Drain (section 8)
     - ``l2_drain_idle``, ``l2_drain_abandoned_stream``, ``l2_random``,
       ``l2_random_collide``
     - ``l2_drain_cg``
   * - Drain request falling between clock edges (sections 2, 8)
     - ``l2_drain_fall_between_edges``
     - ``l2_drain_cg.after_fall``
   * - Memory port and bus errors (section 9)
     - ``l2_bus_errors``, ``l2_random``
     - ``l2_resource_cg``, ``l2_response_cg.bus_err``
   * - Registers, walker and interrupt (section 10)
     - ``l2_regs``, ``l2_irq``, ``l2_clean_flush``, ``l2_cover_walk``
     - ``l2_walk_cg``
   * - Block and port resets (section 11)
     - ``l2_block_reset``, ``l2_port_reset``, ``l2_reset_parked``,
       ``l2_reset_epochs``, ``l2_random_reset``, ``l2_cover_port_reset``
     - ``l2_port_reset_cg``

7.3 Sampling
------------

Two collectors are bound into the design by ``dv/l2/sau_l2_cover_bind.sv``:
``sau_l2_top_cover`` into ``sau_l2`` and ``sau_l2_bank_cover`` into every
``sau_l2_bank``. They read the ports and the unit connections that the L2
unit structure describes in sections 2 and 3.1, nothing else inside a unit,
and check nothing. Each samples in every cycle out of the block reset, from
the values of the cycle that ends at the clock edge. The covergroups are
declared in ``dv/l2/sau_l2_coverage.svh``.

The observations that the cover points are built from are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Observation
     - Derived from
   * - Hit
     - A hit event in ``events_o`` with a performed request without error in
       the data-read stage (``dreq``). Its opcode and size are that
       request's.
   * - Miss
     - A decision that takes a fill tracker and parks the request on it,
       followed by a miss event in the next cycle. Its opcode and size are
       those of the parked request.
   * - Park and re-admission
     - The park change of each decision: its wait kind, a re-admitted
       request that keeps its entry, and the re-admission of an entry that
       had parked behind another entry.
   * - Invalidating tracker
     - A decision that takes an invalidate tracker for a ``WRITE`` or an
       atomic, and a victim's evict tracker with a nonzero sharer vector.
   * - Full park buffer, busy trackers
     - Every park entry taken, every tracker taken, in the first cycle of
       each such period.
   * - Walker step
     - A tracker taken by a walker step: a clean tracker (dirty line), an
       evict tracker with a write-back (dirty line) or with sharers (shared
       line).
   * - Beats of an output queue
     - Beats of the responses that enter the port's queue (port out of
       reset, response of the current reset epoch) less the beats that the
       port accepts. The queue is full at ``out_queue_beats``.
   * - Stores of a drain
     - Store handshakes less the stores ended (``done`` with ``store``) and
       discarded from the port queue. A drain has stores outstanding when
       the count is nonzero at the end of its rise cycle. It is abandoned
       when its acknowledgment comes in neither of the first two cycles of
       a low request.
   * - Requests of a port in reset
     - In the first cycle of a port reset: queued when handshakes exceed
       admissions (``reserve``), admitted when the bank admitted a request of
       the port in one of the three cycles before, parked when a park entry
       holds one, in the data stages when one is in the data-read or data-out
       stage, and in the output queue when the queue holds beats.

The tracker that a clean step takes shows no sharer vector, so a clean step
over a shared line cannot be told in the bank. ``l2_cover_walk`` samples
that bin from the ports, once a clean-all has passed a line that its sharer
still holds.

7.4 Cover points
----------------

The cover points are listed below. Crosses are plain crosses of all their
bins.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Covergroup
     - Bins
     - Sampled at
   * - ``l2_access_cg``
     - 10 atomics x 2 sizes, ``READ``, ``READ_LINE``, ``WRITE``, each x hit,
       miss
     - hit or miss event
   * - ``l2_park_cg``
     - parked on a tracker, on the free trackers, behind an entry; a
       re-admitted request parked again; re-admission of a chained entry
     - decision
   * - ``l2_inv_cg``
     - ``WRITE`` from a core with ``keep``, without ``keep``, ``WRITE`` from
       an accelerator, atomic, victim with sharers
     - decision
   * - ``l2_resource_cg``
     - full park buffer, every tracker busy, both at once, write-back,
       write-back error, failed fill
     - every cycle
   * - ``l2_walk_cg``
     - clean, flush x dirty line, shared line
     - decision of a walker step
   * - ``l2_queue_cg``
     - all four banks answer one port in one cycle, full output queue
     - every cycle
   * - ``l2_port_reset_cg``
     - request queued, admitted before its decision, parked, in the data
       stages, response in the output queue
     - first cycle of a port reset
   * - ``l2_drain_cg``
     - acknowledged with no stores outstanding, with stores outstanding,
       abandoned, acknowledged after an abandoned drain, acknowledged after
       the request fell
     - acknowledgment, or second cycle of a low request
   * - ``l2_response_cg``
     - 4 response kinds, 5 status codes
     - response beat taken

7.5 Exclusions
--------------

No line, branch or bin of the L2 is excluded. The points that no run
reaches are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Reason
   * - Returns of ``response_kind`` in ``sau_l2_data``
     - The coverage build counts none of them, although every response
       takes its kind from this function and ``l2_response_cg`` sees data,
       acknowledgment and atomic responses.
   * - Single set in ``line_set`` of ``sau_l2_tag``
     - The full configuration has 64 sets per bank, so the branch for a
       bank without a set field is never taken.
   * - Single set in ``pair_of`` of ``sau_l2_ingress``
     - The same configuration constant.

7.6 Results
-----------

The figures below were measured by ``make coverage`` in a CI run on a clean
clone, over the 11 unit benches, the 77 cluster runs, the 22 fabric runs,
the 42 dispatcher runs and the 64 L2 runs. The last two columns count
``rtl/sau_l2*.sv`` alone, first with every run and then with the L2 runs
alone.

==========  ==========================  ========================  ========================
Figure      ``rtl/``                    L2                        L2 runs alone
==========  ==========================  ========================  ========================
Lines       99.8 % (4,327 of 4,334)     99.6 % (1,683 of 1,689)   99.6 % (1,683 of 1,689)
Branches    99.7 % (1,941 of 1,946)     99.5 % (754 of 758)       99.5 % (754 of 758)
==========  ==========================  ========================  ========================

All 116 bins of the L2's covergroups are hit, none excluded. The bins
``l2_queue_cg.four_banks`` and ``l2_walk_cg.clean_x_shared`` are reached
only by ``l2_cover_four_banks`` and ``l2_cover_walk``.
