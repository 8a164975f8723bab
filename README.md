# Siwa-SAU

This repository holds three blocks of a cluster of 16 DSP cores and 4
accelerators: the synchronization unit (release 1.0) and its companions, the
job dispatcher (release 1.0) and the shared L2 (sections below).

Siwa-SAU is a synchronization and far-atomics unit for a cluster of 16 DSP
cores and 4 accelerators. It holds 256 ticket locks with a now-serving
broadcast, 32 KiB of banked memory for 32- and 64-bit far atomics, timed
doorbells, and an APB register port. Every response and broadcast lands on a
cycle that the specification (doc/interface.rst) fixes.

## Block diagram

```
  20 request ports                                         APB
        |                                                   |
  +-----v---------------------------------------------+ +---v-----+
  | sau_ingress: port queues, decode, error path,     | | sau_regs|
  | round robin per lane, age-then-requester per bank |<+ commands|
  +--+--------------+------------------+--------------+ +---------+
     |              |                  |
  +--v---------+ +--v--------------+ +-v-------------+  +-------------+
  | 4 x        | | 4 x             | | sau_doorbell  |<-| sau_timebase|<- frame pulse
  | sau_mem_   | | sau_lock_bank   | | 512 timed     |  +-------------+
  | bank       | |  + sau_waiter   | | doorbells     |--> 16 interrupts
  | (8 lanes,  | |  + sau_drain    |<-> drain req/ack per requester
  |  4-stage   | |    (release     | +-------+-------+
  |  RMW)      | |     queues)     |         |
  +--+---------+ +--+-----------+--+         |
     |              |           |            |
  +--v--------------v-----------v------------v----+
  | sau_resp: responses aligned to a + 4,         |
  | take-response upgrade, 4 broadcast lanes      |
  +--+-------------------------------------+------+
     |                                     |
  20 response ports                 broadcast bus (4 lanes)
```

## Features

| Feature | State |
| --- | --- |
| Cluster build top (`sau_cluster`) with its final ports | built, tested at the top |
| 20 port queues, decode, error path, round-robin and age-then-requester arbitration | built, tested at the top |
| 8 memory lanes with forwarding, ten atomic operations in 32 and 64 bits | built, tested at the top |
| Ticket locks: take, release, drain handshake, skip loop, cancel, requester reset, force-advance | built, tested at the top |
| Time base, 512 timed doorbells, interrupt lines | built, tested at the top |
| APB registers, supervisor commands, C register header (`include/sau_regs.h`) | built, tested at the top |
| Fairness monitor | built, tested at the top |
| Fabric build (`sau_fabric`): 32 sources, 64 outstanding requests, serving messages | built, tested at the top |
| Layout size (`SauLayoutCfg`): every unit at 2 requesters and 8 locks | built, tested at the top, laid out |
| Full-size layout of the cluster build, 32 register-file macros | laid out, routed netlist checked against the RTL |
| Layout of the fabric build's fabric interface alone at full size | laid out, routed netlist checked against the RTL |

The specification is doc/interface.rst, the unit structure
doc/microarchitecture.rst, the test plan doc/verification.rst, the layout
doc/layout.rst and the design review doc/design_review.rst.

This is release 1.0 of the block.

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the cluster and fabric builds, the job dispatcher and the shared L2 |
| `make elab` | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make test` | unit, model and top-level tests (cluster, fabric, layout size, job dispatcher, shared L2) in the simulator of record and in Verilator |
| `make coverage` | line, branch and functional coverage of the Verilator runs of `make test` |
| `make formal` | SymbiYosys proofs of the lock invariants, of the job dispatcher's properties and of the shared L2's bank and drain checks |
| `make mutants` | the planted test bugs of the three tables in dv/mutants/ against their tests |
| `make synth` | full-size synthesis and slow-corner timing of both builds, the job dispatcher and the shared L2 (outside CI) |
| `make pnr` | layout at the layout size, equivalence and gate-level runs (outside CI) |
| `make pnr-full` | layout of the full cluster build and its equivalence check (outside CI, about 15 minutes) |
| `make pnr-fabric` | layout of the fabric build's fabric interface alone at full size, and its equivalence check (outside CI, 45 to 90 minutes) |
| `make pnr-dispatch` | layout of the job dispatcher at full size, equivalence and gate-level runs (outside CI, about 10 minutes) |
| `make crossings` | checks on the netlists of `make synth` of the signals between the blocks (outside CI) |
| `make pnr-l2` | layout of the shared L2 at full size with its 28 macros and its equivalence check (outside CI, prepared, not yet run) |
| `make model` | Murphi protocol models of the lock protocol and of the shared L2 (outside CI, needs the `rumur` package) |
| `make ci` | lint, elab, test, coverage, formal and mutants, as CI runs them, in three chains at once |

The test command is `bash .ci/run`. The tools, their versions and which runs
each step are listed in tools/README.rst.

## Measured results

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Uncontended atomic, handshake to response | 5 cycles | 5 cycles | `make test` (`smoke_atomic`) |
| Uncontended take, handshake to response | 5 cycles | 5 cycles | `make test` (`smoke_take`) |
| Drain acknowledgment to now-serving broadcast, no contention | 4 cycles | 4 cycles | `make test` (`handoff`, `parallel_release`) |
| Atomics per cycle, 20 saturated requesters, 5 on one word | at least 3.6 | 5.57 and 5.56 (two seeds) | `make test` (`throughput`) |
| Doorbell interrupt after the compare cycle | 2 cycles | 2 cycles | `make test` (`doorbell_basic`, doorbell unit test) |
| Starvation flag after the limit is exceeded | next cycle | next cycle | `make test` (`fairness_basic`, fairness unit test) |
| Lock invariants at 4 requesters, 4 locks, 4-bit tickets | proved | proved unbounded (k-induction, k = 3) | `make formal` |
| Planted test bugs caught | 30, at most 2 waived | 29 caught, 1 proved equivalent (M20) | `make mutants` |
| Line coverage of rtl/ that the measured runs reach: both SAU builds, the job dispatcher, the shared L2, and the unit testbenches (the L2 bank's and the RAM wrappers' among them) | 90 % | 99.8 % (4,327 of 4,334) | `make coverage` |
| Branch coverage of rtl/, the same runs | 90 % | 99.7 % (1,941 of 1,946) | `make coverage` |
| Functional cover points of the test plan, all three blocks | all hit or excluded with a reason | 495 of 495 bins hit, 2 excluded | `make coverage` |
| Worst setup slack, cluster build, slow corner, netlist before repair | no negative slack at 2.222 ns | +199.1 ps (+99.1 ps against the period less 100 ps of uncertainty, in the memory lanes' forwarding loop; lock banks +128.5 ps, ingress +179.5 ps, every other unit +258.0 ps or more) | `make synth` |
| Worst setup slack, fabric build, same conditions | no negative slack at 2.222 ns | +114.5 ps (+14.5 ps against the period less 100 ps, in the memory lanes' forwarding loop, whose margin moves from build to build (known issues); waiter +103.8 ps, lock banks +107.2 ps, fabric interface +149.0 ps, ingress +195.2 ps, every other unit +266.5 ps or more) | `make synth` |
| Cells, full cluster build | none given | 540,070 (88,706 µm²) | `make synth` |
| Cells, full fabric build | none given | 955,073 (145,314 µm²) | `make synth` |
| Cells at the layout size | none given | 35,353, with 2 register-file macros | `make pnr` |
| Signal nets routed, router DRC violations | all, none | 39,443 of 39,443, none | `make pnr` |
| Worst setup slack after routing, WC and BC | no negative slack at 2.222 ns | +289.9 ps and +556.0 ps | `make pnr` |
| Worst hold slack after routing, WC and BC | no negative slack | +59.0 ps and +18.1 ps, 585 hold buffers; inputs +59.0 ps and +116.2 ps, outputs +197.8 ps and +64.1 ps | `make pnr` |
| Block reset recovery and removal at the layout size, WC and BC | no negative slack | recovery +877.2 ps and +1,131.7 ps, removal +130.3 ps and +154.9 ps | `make pnr` |
| Max slew, capacitance and fanout violations at sign-off, layout size | none | 0, 0 and 0 | `make pnr` |
| Routed netlist against the RTL | equivalent for every value of an unknown of the RTL | equivalent, macros compared at their pins | `make pnr` |
| Synthesized netlist from X after reset | every control output known | known; `smoke_atomic` passes on the netlist | `make pnr` |
| Cells, full cluster build, laid out | none given | 528,571 synthesized, with 32 register-file macros; 708,479 placed with buffers (103,428 µm²) | `make pnr-full` |
| Signal nets routed, router DRC violations, full size | all, none | 722,508 of 722,508, none | `make pnr-full` |
| Worst setup slack after routing, full size, WC and BC | no negative slack at 2.222 ns | +48.8 ps and +414.1 ps | `make pnr-full` |
| Worst hold slack after routing, full size, WC and BC | no negative slack | +57.9 ps and +12.6 ps, 93,303 hold buffers; inputs +57.9 ps and +152.7 ps, outputs +257.3 ps and +12.6 ps | `make pnr-full` |
| Max slew, capacitance and fanout violations at sign-off, full size | none | 12, 0 and 0, up to 332.3 ps against the 320 ps limit (known issues) | `make pnr-full` |
| Block reset recovery and removal, full size, WC and BC | no negative slack | recovery +611.5 ps and +881.8 ps, removal +140.5 ps and +204.5 ps | `make pnr-full` |
| Routed netlist against the RTL, full size | equivalent for every value of an unknown of the RTL | equivalent, macros compared at their pins, in 2 min 39 s and 9.4 GiB | `make pnr-full` |
| Layout run time and peak memory, full size | within an hour and the machine's memory | 9 min 0 s and 8.7 GiB, 6 threads on shared cores | `make pnr-full` |
| Fabric interface alone at full size, each corner's ports timed from its own routed tree | every net routed, no negative slack, equivalent to its RTL | 308,878 cells; 498,428 of 498,428 nets routed, no DRC violation, equivalent; setup +56.3 ps at WC and +645.8 ps at BC; hold +75.1 ps and +34.3 ps, inputs' hold +115.3 ps and +106.1 ps, outputs' hold +271.3 ps and +180.2 ps; `rst_ni` recovery +449.4 ps and +1,007.5 ps, removal +294.3 ps and +195.5 ps; 0 slew, capacitance and fanout violations | `make pnr-fabric` |
| Signals from the other blocks: `drain_ack_i` reaches no output through logic, `time_o` comes from registers without an asynchronous clear | as section 2.1 of the specification states | both builds, every bit | `make crossings` |
| CI run on 8 cores, all three blocks | about half an hour | 801 s (13.4 min) on a clean clone, every step passing: lint 52 s, elab 5 s, test 735 s, coverage 10 s, formal 216 s, mutants 774 s, in three chains at once, with no other work on the machine | `bash .ci/run` |

Synthesis is run with 100 ps of setup uncertainty on the ideal clock, which
stands in for the clock tree and keeps a margin. Slack against the bare
period is the reported slack plus 100 ps. The layouts count the port
budgets from a virtual copy of the clock that arrives with the clock tree's
insertion delay, as the neighbours' registers see it, and synthesis counts
them from the clock at the registers by its own estimate of the tree
(doc/layout.rst, section 2). The cell count of `make synth` by
unit in the cluster build: doorbells 150,925, fairness monitor 136,083,
ingress 103,864, lock banks 61,203, memory lanes 27,793, drain 26,700,
response 21,976, waiter 6,754, registers 3,680, time base 688, top-level
glue 404. The fabric interface alone is 318,037 cells.

## Job dispatcher

The job dispatcher (`sau_dispatch`) starts jobs on the 4 accelerators at
times given in cycles or in NR symbols. Cores submit jobs over one request
channel. Each job waits in a time-ordered queue of its accelerator and is
offered to it exactly 2 cycles after it becomes due. It counts the
synchronization unit's time base (`time_i`, driven by the unit's `time_o`).
Its specification is doc/dispatch_interface.rst, and its unit structure
doc/dispatch_units.rst.

```
  request channel (32 sources)                 time_i          APB
        |                                         |             |
  +-----v-----------------------------------+     |      +------v--------+
  | sau_dispatch_ingress: checks, symbol    |<----+      | sau_dispatch_ |
  | conversion, lead check, job slot pool   |<-----------| regs          |
  +--+-----------------+-------------+------+     |      +------^--------+
     | probe, execute  | job words   | responses  |             |
  +--v-----------------v--+          |       +----v-----------+ |
  | 4 x sau_dispatch_     |  ends    |       | sau_dispatch_  |-+--> irq_o
  | launch, each with its |----------+------>| monitor: step  |
  | sau_dispatch_queue    |  events  |       | fault, events, |
  +--+--------------------+----------+------>| counters       |
     | start offers, dones           |       +-------+--------+
     |                          +----v-------------+ | fault
  4 accelerators                | sau_dispatch_resp|<+
                                | FIFO, end msgs   |
                                +----+-------------+
                                     |
                               response channel
```

| Feature | State |
| --- | --- |
| Top `sau_dispatch` with its final ports, one configuration struct (`sau_dispatch_cfg_t`) | built, tested at the top |
| Submit checks in order, absolute and symbol start forms, lead and window check, 64-bit start time | built, tested at the top |
| Job slot pool with 8-bit generations, cancel by handle | built, tested at the top |
| Four 32-deep queues: two-stage insertion, sticky due marks, offer at due + 2, back-to-back starts, drop with grace, kill sweep | built, tested at the top and in the queue's own testbench |
| Running jobs, dones, accelerator reset, end messages with lateness | built, tested at the top |
| Response FIFO with credit-based ready, round robin between responses and end messages, source-reset discard | built, tested at the top |
| Time-step fault, event FIFO, lost-event count, per-accelerator counters, interrupt | built, tested at the top |
| APB registers, symbol table, C register header (`include/sau_dispatch_regs.h`) | built, tested at the top |
| Synthesis at 450 MHz and full-size layout | built, timed and laid out |
| Formal proofs at the formal size, each property also as concurrent SVA in the top-level runs | built, run by `make formal`, all six proved unbounded |
| Coverage points of the test plan | built, all hit but one excluded with its reason |

This is release 1.0 of the job dispatcher.

The first five figures below were measured by the top-level tests of
`make test`, each from the test's own keys and times and checked against
the specification, and the reference model checks every output in every
cycle besides. The dispatcher is laid out at full size by `make pnr-dispatch`,
with 3 threads given to the flow (4 min 25 s and 2.8 GiB at its peak for
the layout, 7 min 19 s for the whole target). At 174,410 cells it is far above the
plan's estimate of 60,000 to 100,000. By unit: the four launch units with
their queues and job words 125,535, response unit 20,251, ingress 17,254,
monitor 7,096, registers 3,581, top-level glue 693.

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Offer after the due cycle, 4 accelerators | exactly 2 cycles | 2 cycles | `make test` (`dsp_smoke`) |
| Starts of jobs with equal keys | one per cycle per accelerator | one per cycle | `make test` (`dsp_equal_keys`) |
| Requests sustained on the channel while slots are free | one per cycle | 256 transfers in 256 cycles | `make test` (`dsp_throughput`) |
| Response latency from the channel transfer | 5 cycles, fixed | 5 cycles (minimum and maximum) | `make test` (`dsp_throughput`) |
| End message after its done, idle channel | pending within 2 cycles | pending at done + 2, on the channel at done + 3 | `make test` (`dsp_smoke`) |
| Nothing offered to an accelerator in reset or in a fault cycle, one launch unit with its queue | proved | proved unbounded (k-induction, depth 2) | `make formal` |
| Every accepted job ends exactly once, a cancel never ends a departing job, offers due and in key-then-acceptance order, a due head with a ready accelerator starts within 2 cycles | proved, a bounded proof stating its depth | proved unbounded (k-induction, one step, with the queue, offer, running-set and slot-pool invariants proved alongside), one launch unit with its queue at the formal size | `make formal` |
| Line and branch coverage of rtl/sau_dispatch*.sv | 90 % | 100 % (992 of 992 lines, 413 of 413 branches) | `make coverage` |
| The dispatcher's cover points | all hit or excluded with a reason | 72 of 72 bins hit, 1 excluded | `make coverage` |
| Planted test bugs caught, the dispatcher's own table | 30, at most 2 waived | 28 caught, 2 proved equivalent (D08, D29) | `make mutants` |
| Worst setup slack, slow corner, netlist before repair | no negative slack at 2.222 ns | +135.0 ps (+35.0 ps against the period less 100 ps) | `make synth` |
| Cells, full size | none given | 174,410 (23,570 µm²), 28,682 of them registers | `make synth` |
| Signal nets routed, router DRC violations, full size | all, none | 201,168 of 201,168, none (166,327 cells synthesized, 200,417 placed) | `make pnr-dispatch` |
| Worst setup slack after routing, WC and BC | no negative slack at 2.222 ns | +140.5 ps and +448.5 ps | `make pnr-dispatch` |
| Worst hold slack after routing, WC and BC | no negative slack | +91.6 ps and +34.8 ps, 22,006 hold buffers with a 60 ps margin; inputs +91.6 ps and +156.2 ps, outputs +244.9 ps and +34.8 ps; 0 slew, capacitance and fanout violations | `make pnr-dispatch` |
| Block reset recovery and removal after routing, WC | no negative slack | +404.9 ps and +162.9 ps (BC +576.3 ps and +190.8 ps) | `make pnr-dispatch` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr-dispatch` |
| Synthesized netlist from X after reset | every control output known | known; `dsp_smoke` passes on the netlist | `make pnr-dispatch` |
| `time_i`, which the synchronization unit's time base drives, reaches no output through logic | as section 2 of the specification states | 64 bits, 94 registers, no output | `make crossings` |

## Shared L2

The shared L2 (`sau_l2`) is the cluster's last-level cache and its point of
coherence: 128 KiB in 4 banks of 64 sets by 8 ways of 64-byte lines. It keeps
the cores' write-through L1 data caches coherent with a directory of
sharers, executes the ten far atomics in 32 and 64 bits on any line through
the same atomic ALU as the synchronization unit's memory lanes, answers the
synchronization unit's drain handshake, and fetches and writes back lines
over one AXI4 master port. Its specification is doc/l2_interface.rst and
its unit structure doc/l2_units.rst.

The L2 has no release yet. It misses 450 MHz on its final sources and has
not been laid out, as the known issues list.

```
  20 request ports                drain req/ack (20)           APB
        |                                |                      |
  +-----v-----------------------+  +-----v-------+        +-----v------+
  | sau_l2_ingress: port queues,|  | sau_l2_drain|        | sau_l2_regs|-> irq_o
  | checks, round robin per     |  | two epochs  |        +-----+------+
  | bank, reservation, resets   |  +-----^-------+              |
  +--+--------------------------+        | ends          +------v------+
     | one request per bank and cycle    |               | sau_l2_maint|
  +--v-------------------------------------------+       | walker      |
  | 4 x sau_l2_bank                               |<------+-------------+
  |   sau_l2_tag:   arbitration, tag read,        |
  |                 compare, decision             |
  |   sau_l2_track: 8 trackers, park buffer,      |<----> sau_l2_axi <--> AXI4
  |                 fill gathering                |       (fills, write-back
  |   sau_l2_data:  data read, out, write         |        buffers, errors)
  +--+--------------------+----------------------+
     | responses          | invalidations
  +--v--------------------v----------------------+
  | sau_l2_resp: one ordered output queue per    |
  | port, bank merge, invalidation slots         |
  +--+-------------------------------------------+
     |
  20 response ports
```

| Feature | State |
| --- | --- |
| Top `sau_l2` with its final ports, one configuration struct (`sau_l2_cfg_t`) with full, formal and layout constants | built, tested at the top |
| 20 port queues, decode and checks, per-bank round robin, response reservation, port resets with reset epochs that are never reused while a request of theirs is in flight | built, tested at the top |
| Bank pipeline of seven stages: tag and sharer lookup, decision with forwarding, pseudo-LRU victims, data macros with line forwarding and the one-port read hold | built, tested at the top and in the bank's testbench |
| Directory of sharers, invalidations with the write's `keep` rule, multi-copy atomic writes and atomics | built, tested at the top against L1 models |
| 8 trackers per bank (fill, invalidate, evict, clean), way reservation, park buffer with chains and re-admission | built, tested at the top and in the bank's testbench |
| Ten atomics in 32 and 64 bits through the atomic ALU shared with the synchronization unit's memory lanes | built, tested at the top |
| Output queues with invalidation slots and bank merge, drain handshake on a registered request with two epochs and a bounded wait after an abandoned drain | built, tested at the top |
| AXI4 master: fills with one ID per tracker, write-back buffers, bus errors | built, tested at the top |
| Clean-all and flush-all walker, APB registers, counters, error log, interrupt, C register header (`include/sau_l2_regs.h`) | built, tested at the top |
| Murphi models of the messages and of the bank pipeline | run by `make model` |
| Functional cover points of the test plan, line and branch coverage | built, run by `make coverage` |
| SymbiYosys checks of one bank and of the drain unit at the formal size, each also concurrent SVA in the top-level runs | built, run by `make formal` (bank checks bounded) |
| 450 MHz at the slow corner | missed on the final sources (known issues) |
| Layout (`make pnr-l2`) | target, constraints and macro placement prepared, not run (known issues) |

The L2's figures below were measured by its top-level tests of `make test`
unless the row names another target. The reference model checks every
response, every L1 read hit and the memory port in every run.

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Hit latency, handshake to first beat, every opcode and error code, no sharer to invalidate | one fixed figure, at most 10 cycles | 7 cycles | `make test` (`l2_smoke`) |
| Line response | 4 beats on consecutive cycles | 4 beats on consecutive cycles | `make test` (`l2_line_beats`) |
| Same-word atomics on a line without sharers, one bank | one per cycle | 96 in 96 cycles | `make test` (`l2_same_word`) |
| Requests per cycle, 20 saturated ports, resident lines, 3 reads to 1 write or atomic | at least 2.5 | 3.64 | `make test` (`l2_throughput`) |
| Drain acknowledgment with nothing outstanding | within 2 cycles of the rise | 2 cycles, every port, alone and all together | `make test` (`l2_drain_idle`) |
| Uncontended miss, last R beat to first response beat | a fixed figure | 9 cycles, every bank and kind | `make test` (`l2_miss_timing`) |
| Uncontended miss, request handshake to `ARVALID` | the decision's fixed depth (4 cycles) plus at most 3 | 6 cycles in every bank, for every opcode | `make test` (`l2_miss_arvalid`) |
| Drain after an abandoned drain, port storing every cycle | acknowledged within the bound of the specification, section 8 | acknowledged within the bound in every case (abandoned once, twice, after its flip), for example 53, 43, 45 and 40 cycles after the rise against bounds of 53, 43, 46 and 40 | `make test` (`l2_drain_abandoned_stream`, 4 seeds) |
| Drain request falling between clock edges in its rise or flip cycle, with a store of the port in either cycle | the next drains acknowledged after every store of the port and within the bound of section 8 | so in every case (36, 36, 12 and 72 cases on four seeds), 2 to 35 cycles after the rise | `make test` (`l2_drain_fall_between_edges`, 4 runs) |
| Five to twelve port resets in a row around a request held on a slow read, gaps of 1 to 5 cycles | the old response dropped, the reused tag answered | dropped and answered, at the hit latency of 7 cycles | `make test` (`l2_reset_epochs`, 7 runs) |
| Port reset | a request taken in the first cycle after it ends | taken | `make test` (`l2_port_reset`) |
| Top-level runs, among them every design-review case and the six protocol-model counterexamples | all pass | 64 of 64 in the simulator of record and 64 of 64 in Verilator | `make test` (`test-l2`, `test-l2-vl`) |
| Bank testbench, full and formal size | all pass | passes, 1,212,824 checks | `make test` (`l2_bank` unit) |
| Message model and pipeline model, five runs, the pipeline model following the bank's current stages | no error | no error in any run, 660,592 to 2,545,649 states, 58 to 142 s each | `make model` |
| One bank at the formal size: a line held by one tracker at most and never performed while its invalidations are outstanding, every admitted request answered exactly once, one port's requests to one line performed in order, a parked request re-admitted within 28 counted cycles while the trackers drain | proved, a bounded proof stating its depth and reaching a fill and an eviction | bounded proofs at 22, 26, 24 and 42 cycles; covers reach a fill at cycle 13 and an eviction at cycle 21 (known issues) | `make formal` |
| Drain acknowledged only with its epoch empty and only while the registered request was high, drain unit at the formal size | proved | proved unbounded | `make formal` |
| `drain_req_i` captured in one register per bit and reaching no output, `drain_ack_o` driven from registers without an asynchronous clear | as section 2 of the specification states | 20 of 20 bits each | `make crossings` |
| Line and branch coverage of rtl/sau_l2*.sv, the L2's top-level runs with the bank testbench | 90 % each | 99.6 % of lines (1,683 of 1,689) and 99.5 % of branches (754 of 758), the same from the top-level runs alone (known issues) | `make coverage` |
| The L2's cover points of the test plan | all hit or excluded with a reason | 116 of 116 bins hit, none excluded | `make coverage` |
| Worst setup slack, slow corner, netlist before repair | no negative slack at 2.222 ns | −19.6 ps on the final sources (known issues): trackers −19.6 ps at 2 endpoints, memory port +29.4 ps, responses +41.1 ps, ingress +59.8 ps, tag pipelines +92.8 ps, data paths +181.7 ps; the synthesizer's layout estimate meets the clock with 11 ps to spare | `make synth` |
| Cells, full size | none given | 598,445 (138,978 µm²), 97,177 of them registers: responses 264,205, trackers 116,774, ingress 82,098, tag pipelines 66,568, data paths 40,202, memory port 20,700, registers 2,737, drain 1,959, walker 689, top-level glue 2,513 | `make synth` |
| Planted test bugs caught, the L2's own table (dv/mutants/l2_mutants.tsv) | 30, at most 2 waived | 27 killed, 3 proved equivalent (L03 and L20 by identical full-size netlists, L22 by proof), none waived; every row runs in `make mutants`. L02, L04, L14, L23 and L32 left the table when their lines went, and L31 to L35 were drawn in their place | `make mutants` |

## Known issues

| Item | Reason |
| --- | --- |
| The shared L2 misses 450 MHz at the slow corner on its final sources: −19.6 ps on the netlist before repair (+80.4 ps against the bare period), at 2 endpoints in the trackers, on the path from the trackers' valid bits through the free tracker pick into the tracker fields | two attempts at the bank's timing were made. The bank's logic has not changed since, but the worst slack of the whole L2 has moved between −128.0 ps and +23.8 ps over builds that differ only elsewhere (now the drain unit), because synthesis spends on area the slack that its layout estimate calls spare (the estimate meets the clock with 11 ps) and leaves the pick nets, which load every field of two trackers, unbuffered before repair |
| The L2's response unit is 264,205 cells, mostly the 16-way write select of each of its 160 beat slots | up to four bank responses and an invalidation enter a port's queue in one cycle; area is no target, and the layout has not pointed at the merge |
| The shared L2 is not laid out: `make pnr-l2` (full size, 28 macros) is prepared, and its synthesis step and floorplan ran on an earlier state of the RTL (585,885 cells, 28 macros placed, 2.9 GiB), but no full run was made, so the L2 has no release | the full run was to wait until synthesis meets 450 MHz, and the full-size SAU runs took the machine's time |
| The L2 scoreboard checks each byte against time windows and per-port order, so some orders of overlapping concurrent writes that no later read or atomic contradicts are not checked; the L2 counters are checked at rest and not after port resets | the performing order inside a bank is not observed at the ports |
| The bank testbench does not predict victim choice or `new_accept_o` exactly | it checks the park-credit limit and that a line is not refilled before its set has seen more lines than ways |
| No L2 Murphi run has two cores, the accelerator and three addresses at once, and neither model covers error responses, bus errors, port resets, the drain or the walker; the pipeline model treats `WRITE` as an atomic and has one set | larger runs did not finish in five minutes; the L2 specification section 13 lists what each run leaves out; the pipeline model forwards every decision's values at once instead of through the decision register, which gives each decision the same view |
| The L2 bank checks of `make formal` are bounded (22, 26, 24 and 42 cycles), their registers without a reset start at zero, and the re-admission bound counts only cycles without a new request or walker step | property-directed reachability on the line and answer checks was stopped undecided after 8 and 11 minutes, and k-induction of the tracker check failed its step at 6 without invariants on the tag and tracker internals; the bounds were set to stay under the run time-out. The drain check is proved unbounded |
| Coverage of the L2 misses the returns of the data path's response-kind function and two branches that only one set per bank can take | Verilator counts no point on those returns, and the full configuration has 64 sets per bank; the bank testbench reaches the formal size |
| The elaboration check prints one warning, on the line of the L2 ingress where a port's reset epoch advances, because an unknown port reset input could reach it | it is a warning and the check passes; the epoch register has a reset, and the port resets are inputs that must be known at every clock edge |
| Every dispatcher proof takes one launch unit with its queue at the formal size (4 jobs, 2 sources), with the ingress, response unit, monitor and registers replaced by free inputs, and checks accelerator 0 of it | the whole top was not taken into a proof; the properties run as concurrent SVA in every top-level test at full size |
| The full-size cluster layout misses the slew limit at 12 pins, by up to 12.3 ps (332.3 ps against 320 ps), eight of them outputs of hold buffers (93,303 hold buffers); with the repair at global route, an earlier run met slew but failed hold at BC by 28.3 ps at 16 outputs | an output's hold at BC is captured at the WC insertion, 170 ps to 210 ps after the BC tree reaches the launching registers, so every output needs hold buffers, and the 60 ps margin that covers them holds for every endpoint; the repair at global route is skipped, so no repair resizes the hold buffers after routing, and with it the global route's estimate of the BC tree, 50 ps to 75 ps late, made the repair trade output hold for setup (doc/layout.rst, section 5.1) |
| In synthesis the port delays stay on the real clock, not on the virtual clock that the layout uses | synthesis counts port delays from the clock at the registers by its own estimate of the clock tree, and a given latency switches that estimate off; with the virtual clock and no latency the job dispatcher's outputs lost the estimated insertion (−224.2 ps) (doc/layout.rst, section 2) |
| The fabric interface's layout took 1 h 10 min 29 s against the hour that the layout datasheet sets | the 8 cores were shared with a CI run and, for the first 20 minutes, with a second layout, and the run was not repeated alone |
| The fabric build is laid out only in its fabric interface; its core at 32 ports is not laid out | the build is too large for one layout run (layout datasheet, section 1) |
| The layouts other than the fabric interface's time both corners with one pair of latencies, taken from the tree after clock tree synthesis of an earlier run, and the routed tree can reach the registers sooner than the early latency: an earlier layout at the layout size, under the same constraints, reached its first register at BC after 95.2 ps against the early latency of 105 ps, and timing from its own routed tree gave its inputs' hold at BC 9.8 ps below the reported figure | the layout is timed from its own routed tree only where its settings ask for it, and only the fabric interface does; the layout size, the full size, the dispatcher and the L2 are not timed from their routed trees |
| The memory lanes' forwarding loop has the least margin of both builds in `make synth` (+14.5 ps in the fabric build, +99.1 ps in the cluster build), and that margin moves from build to build: over the builds of these sources and of the versions that led to them it ranged from −114.2 ps to +127.4 ps, with the lane's RTL unchanged | the loop from the old word through the 64-bit atomic ALU back into the old word has one cycle, because same-word operations issue back to back (specification section 6), so a 64-bit add and a 64-bit compare stay in it. Synthesis trades all the time that its layout estimate calls spare for area and builds such a loop just fast enough by that estimate, and the netlist's timing puts the loop's chains of complex cells some 6 % later (in one build the estimate left 2 ps on the loop and the netlist gave −114.2 ps). A form with one-hot result picks per half and an early 2:1 forward select was two cells shorter but came out no better (−114.2 ps and −55.0 ps, against −10.1 ps for the Kogge-Stone form on the same other sources), and was not kept. The drain, lock bank, waiter, response, ingress and fairness paths that missed or came within 50 ps were mended in their RTL, and each of those units keeps +100 ps or more in both builds (the least, the fabric build's waiter, +103.8 ps) |
| No simulation splits the capture of a signal that another block's reset moves between clock edges | zero-delay simulation cannot; the rule that each such input reaches one register, or comes from a register without an asynchronous clear, is checked on the netlists by `make crossings`, and `l2_drain_fall_between_edges` checks the L2's accounting for a fall seen at either edge |
| Gate-level runs have no timing, and `make pnr` runs one cluster test on the netlist | the lock-invariant checker binds into the lock banks, which the flat netlist no longer has |
| The carry of the 23-bit cycle count into the frame number is never simulated | it needs 8,388,608 cycles without a frame pulse, far longer than any run; it is the one line and branch of the synchronization unit that `make coverage` reports as missed. The other misses, 6 lines and 4 branches, are the L2's (see the L2 coverage line below) |
| Coverage exclusions name line numbers, and one of them (the ingress's `event_of` returns) stands for a miscount of the coverage build | the lock bank's release and cancel arms, which every such event reaches, are covered |
| `pready_o` is high outside the access phase while no command write is pending | APB4 and the specification allow it, so no assertion restricts `pready_o` to the access phase |
| The now-serving message check of the fabric top misses a duplicate message after a grant whose take response was already upgraded | that grant sends no message, so the check has no message to pair it with |
| No top-level test reads `CLASS_EVENTS` or `REFLAGGED` exactly two and three cycles after a flag | the fairness unit test and the model self-test check those cycles |
| A force-advance executed after `serving` has moved 256 steps since its inspect can revoke a later hold | the expected serving value wraps; the specification bounds the supervisor's window (design review P-3) |
| The unit testbenches of the ingress, drain, response, doorbell, fairness and fabric interface units carry references written by the unit's own designer | only the top-level model and tests are independent of the RTL |
| The lock-invariant checker runs in the top-level tests of the simulator of record and of the layout size only | bound into four full-size lock banks it made Verilator's C++ build run for more than half an hour at the default optimization level; a build at the lower level that the test builds now use was stopped unfinished after four minutes |
| The Murphi models were run alongside the lock-bank RTL, not before it | both were written at the same time; the models' findings were settled in the specification and the RTL follows it |
