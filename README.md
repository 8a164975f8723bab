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
| Layout of the fabric build's fabric interface alone at full size | placed and its clock tree built; routing not finished, setup missed (known issues) |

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
| `make formal` | SymbiYosys proofs of the lock invariants and of the job dispatcher's properties |
| `make mutants` | the planted test bugs of the three tables in dv/mutants/ against their tests |
| `make synth` | full-size synthesis and slow-corner timing of both builds, the job dispatcher and the shared L2 (outside CI) |
| `make pnr` | layout at the layout size, equivalence and gate-level runs (outside CI) |
| `make pnr-full` | layout of the full cluster build and its equivalence check (outside CI, about one hour and twenty minutes) |
| `make pnr-fabric` | layout of the fabric build's fabric interface alone at full size, and its equivalence check (outside CI) |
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
| Line coverage of rtl/ that the measured runs reach: both SAU builds, the job dispatcher, and the RAM wrappers and L2 bank through their unit testbenches | 90 % | 99.8 % (3,410 of 3,418) | `make coverage` |
| Branch coverage of rtl/, the same runs | 90 % | 99.7 % (1,435 of 1,440) | `make coverage` |
| Functional cover points of the test plan, the synchronization unit and the job dispatcher | all hit or excluded with a reason | 379 of 379 bins hit, 2 excluded | `make coverage` |
| Worst setup slack, cluster build, slow corner, netlist before repair | no negative slack at 2.222 ns | +134.6 ps (+34.6 ps against the period less 100 ps of uncertainty; memory lane loop +81.4 ps, drain +40.8 ps) | `make synth` |
| Worst setup slack, fabric build, same conditions | no negative slack at 2.222 ns | +103.9 ps (+3.9 ps against the period less 100 ps) | `make synth` |
| Cells, full cluster build | none given | 539,286 (86,392 µm²) | `make synth` |
| Cells, full fabric build | none given | 961,305 (144,205 µm²) | `make synth` |
| Cells at the layout size | none given | 34,969, with 2 register-file macros | `make pnr` |
| Signal nets routed, router DRC violations | all, none | 40,204 of 40,204, none | `make pnr` |
| Worst setup slack after routing, WC and BC | no negative slack at 2.222 ns | +323.8 ps and +650.2 ps | `make pnr` |
| Worst hold slack after routing, WC and BC | no negative slack | +60.4 ps and +16.8 ps | `make pnr` |
| Max slew, capacitance and fanout violations at sign-off, layout size | none | 0, 0 and 0 | `make pnr` |
| Routed netlist against the RTL | equivalent for every value of an unknown of the RTL | equivalent, macros compared at their pins | `make pnr` |
| Synthesized netlist from X after reset | every control output known | known; `smoke_atomic` passes on the netlist | `make pnr` |
| Cells, full cluster build, laid out | none given | 528,182 synthesized, with 32 register-file macros; 694,320 placed with buffers (100,152 µm²) | `make pnr-full` |
| Signal nets routed, router DRC violations, full size | all, none | 708,370 of 708,370, none | `make pnr-full` |
| Worst setup slack after routing, full size, WC and BC | no negative slack at 2.222 ns | +77.7 ps and +549.9 ps | `make pnr-full` |
| Worst hold slack after routing, full size, WC and BC | no negative slack | +26.3 ps and −0.19 ps at one endpoint (known issues); register-file macro pins +78.6 ps and +14.0 ps | `make pnr-full` |
| Max slew, capacitance and fanout violations at sign-off, full size | none | 28, 0 and 0; worst slew 330.8 ps against the 320 ps limit (known issues) | `make pnr-full` |
| Block reset recovery and removal, full size, WC and BC | no negative slack | recovery +185.2 ps and +900.1 ps, removal +268.7 ps and +121.9 ps | `make pnr-full` |
| Routed netlist against the RTL, full size | equivalent for every value of an unknown of the RTL | equivalent, macros compared at their pins, in one check of 19 min 37 s and 8.5 GiB | `make pnr-full` |
| Layout run time and peak memory, full size | within an hour and the machine's memory | 58 min 44 s and 8.7 GiB, 6 threads on shared cores | `make pnr-full` |
| Fabric interface alone at full size | every net routed, no negative slack, equivalent to its RTL | 309,350 cells; setup repair after the clock tree ended at −219.6 ps over 2,300 endpoints; routing not finished, no equivalence check (known issues) | `make pnr-fabric` |
| CI run on 8 cores, all three blocks | about half an hour | 1,698 s (28.3 min) on a clean clone, every step passing: lint 107 s, elab 13 s, test 1,556 s, coverage 8 s, formal 425 s, mutants 1,684 s, in three chains at once | `bash .ci/run` |

Synthesis is run with 100 ps of setup uncertainty on the ideal clock, which
stands in for the clock tree and keeps a margin. Slack against the bare
period is the reported slack plus 100 ps. The cell count of `make synth` by
unit in the cluster build: doorbells 151,491, fairness monitor 133,594,
ingress 106,736, lock banks 59,860, memory lanes 28,200, drain 25,677,
response 22,255, waiter 6,581, registers 3,709, time base 698, top-level
glue 485. The fabric interface alone is 317,509 cells.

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
with 4 cores given to the flow (1,120 s and 2.8 GB at its peak for the
flow, 1,661 s for the whole target). At 174,410 cells it is far above the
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
| Signal nets routed, router DRC violations, full size | all, none | 184,596 of 184,596, none | `make pnr-dispatch` |
| Worst setup slack after routing, WC and BC | no negative slack at 2.222 ns | +184.5 ps and +546.6 ps | `make pnr-dispatch` |
| Worst hold slack after routing, WC and BC | no negative slack | +68.7 ps and +29.8 ps | `make pnr-dispatch` |
| Block reset recovery and removal after the clock tree, WC | no negative slack | +251.7 ps and +134.5 ps (BC +574.3 ps and +90.0 ps) | `make pnr-dispatch` |
| Routed netlist against the RTL | equivalent | equivalent | `make pnr-dispatch` |
| Synthesized netlist from X after reset | every control output known | known; `dsp_smoke` passes on the netlist | `make pnr-dispatch` |

## Shared L2

The shared L2 (`sau_l2`) is the cluster's last-level cache and its point of
coherence: 128 KiB in 4 banks of 64 sets by 8 ways of 64-byte lines. It keeps
the cores' write-through L1 data caches coherent with a directory of
sharers, executes the ten far atomics in 32 and 64 bits on any line through
the same atomic ALU as the synchronization unit's memory lanes, answers the
synchronization unit's drain handshake, and fetches and writes back lines
over one AXI4 master port. Its specification is doc/l2_interface.rst and
its unit structure doc/l2_units.rst.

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
| 20 port queues, decode and checks, per-bank round robin, response reservation, port resets with reset epochs | built, tested at the top |
| Bank pipeline of seven stages: tag and sharer lookup, decision with forwarding, pseudo-LRU victims, data macros with line forwarding and the one-port read hold | built, tested at the top and in the bank's testbench |
| Directory of sharers, invalidations with the write's `keep` rule, multi-copy atomic writes and atomics | built, tested at the top against L1 models |
| 8 trackers per bank (fill, invalidate, evict, clean), way reservation, park buffer with chains and re-admission | built, tested at the top and in the bank's testbench |
| Ten atomics in 32 and 64 bits through the atomic ALU shared with the synchronization unit's memory lanes | built, tested at the top |
| Output queues with invalidation slots and bank merge, drain handshake with two epochs | built, tested at the top |
| AXI4 master: fills with one ID per tracker, write-back buffers, bus errors | built, tested at the top |
| Clean-all and flush-all walker, APB registers, counters, error log, interrupt, C register header (`include/sau_l2_regs.h`) | built, tested at the top |
| Murphi models of the messages and of the bank pipeline | run by `make model` |
| Coverage closure, formal proofs and layout | not yet built (next step of the block) |

The L2's figures below were measured by its top-level tests of `make test`
unless the row names another target. The reference model checks every
response, every L1 read hit and the memory port in every run.

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Hit latency, handshake to first beat, every opcode and error code, no sharer to invalidate | one fixed figure, at most 10 cycles | 7 cycles | `make test` (`l2_smoke`) |
| Line response | 4 beats on consecutive cycles | 4 beats on consecutive cycles | `make test` (`l2_line_beats`) |
| Same-word atomics on a line without sharers, one bank | one per cycle | 96 in 96 cycles | `make test` (`l2_same_word`) |
| Requests per cycle, 20 saturated ports, resident lines, 3 reads to 1 write or atomic | at least 2.5 | 3.64 | `make test` (`l2_throughput`) |
| Drain acknowledgment with nothing outstanding | within 2 cycles of the rise | 1 cycle, every port | `make test` (`l2_drain_idle`) |
| Uncontended miss, last R beat to first response beat | a fixed figure | 9 cycles, every bank and kind | `make test` (`l2_miss_timing`) |
| Uncontended miss, decision to `ARVALID` | within 3 cycles | not measured at the top (known issues); the bank testbench sees the read request leave the bank in the cycle after the decision | `make test` (`l2_bank` unit) |
| Port reset | a request taken in the first cycle after it ends | taken | `make test` (`l2_port_reset`) |
| Top-level runs, among them every design-review case and the six protocol-model counterexamples | all pass | 41 of 41 in the simulator of record and 41 of 41 in Verilator | `make test` (`test-l2`, `test-l2-vl`) |
| Bank testbench, full and formal size | all pass | passes, 1,216,632 checks | `make test` (`l2_bank` unit) |
| Message model and pipeline model, five runs | no error | no error in any run, 598,149 to 2,545,649 states, 35 to 88 s each | `make model` |
| Worst setup slack, slow corner, netlist before repair | no negative slack at 2.222 ns | −298.4 ps (−198.4 ps against the bare period; known issues): trackers −298.4 ps, tag pipeline −237.5 ps, ingress −210.6 ps, responses −29.5 ps; the synthesizer's layout estimate meets the clock with 8 ps to spare | `make synth` |
| Cells, full size | none given | 565,016 (135,293 µm²), 96,149 of them registers: responses 242,730, trackers 116,085, ingress 71,513, tag pipelines 66,608, data paths 39,347, memory port 20,669, registers 2,721, drain 2,018, walker 692, top-level glue 2,633 | `make synth` |
| Planted test bugs caught, the L2's own table (dv/mutants/l2_mutants.tsv) | 30, at most 2 waived | of the 30 rows, 26 killed and L22 proved equivalent; L03, L04 and L20 survive, so the ingress and response rows stay out of `make mutants` (known issues); L31 was drawn in place of L02 when L02's line went, and is killed | `make mutants` |

## Known issues

| Item | Reason |
| --- | --- |
| The shared L2 misses 450 MHz at the slow corner: −298.4 ps on the netlist before repair (−198.4 ps against the bare period), on the decision's paths into the trackers' entry readiness and the valid and dirty bits, and on the hazard compare into the ingress's next queue head | two attempts were made: the first took the park buffer off the admission path and the decision's fan-outs off the tracker loads (−538.9 ps remained), the second loaded the trackers' fields ahead of the outcome and counted admissions a cycle later; closing it needs a registered hazard compare between the tag pipeline and the ingress and an earlier entry-readiness decision |
| The L2's response unit is 242,730 cells, mostly the 16-way write select of each of its 160 beat slots | up to four bank responses and an invalidation enter a port's queue in one cycle |
| Three of the L2's planted test bugs survive: L03 (`sets_per_bank > 1` turned to `>= 1`, different only at one set per bank), L04 (the ingress head reloaded while empty, which reaches no output because an empty head has no bank flags) and L20 (a port-count check of the response unit at elaboration), so the ingress and response rows are not run in CI | the equivalence script, which compares signal by signal, timed out on the full-size ingress and response units; L04 is the candidate for a waiver, and the architect decides; L20 and L22 were drawn because the draw script skips only configuration checks named `g_bad` |
| The shared L2 has no coverage closure, formal proofs or layout yet, and its functional cover points are not written | they follow the block's build; `make coverage` measures the synchronization unit and the job dispatcher only |
| No test measures the L2's `ARVALID` cycle after a miss decision (target: within 3 cycles) | the decision cycle is not seen at the top; the bank testbench checks the bank's read request at decision + 1, and the memory port registers it for one cycle by design |
| After an abandoned drain, the L2's next drain of that port also waits for the stores handed over after its rise, so a port that never pauses its stores is never acknowledged | the two drain epochs are reused; the specification states it (section 8) |
| An L2 port reset four times while one of its requests is still in flight, without `req_ready_o` rising in between, re-enters that request's 2-bit reset epoch, and its response is delivered | the guard holds `req_ready_o` low after a reset only until the epoch its next reset would enter is free |
| In a cycle in which both the winner and the runner-up of an L2 bank's round robin enter port reset, that bank admits no new request | port resets are applied after the round-robin search, to meet timing |
| The L2 scoreboard checks each byte against time windows and per-port order, so some orders of overlapping concurrent writes that no later read or atomic contradicts are not checked; the L2 counters are checked at rest and not after port resets | the performing order inside a bank is not observed at the ports |
| The bank testbench does not predict victim choice or `new_accept_o` exactly | it checks the park-credit limit and that a line is not refilled before its set has seen more lines than ways |
| No L2 Murphi run has two cores, the accelerator and three addresses at once, and neither model covers error responses, bus errors, port resets, the drain or the walker; the pipeline model treats `WRITE` as an atomic and has one set | larger runs did not finish in five minutes; the L2 specification section 13 lists what each run leaves out |
| Every dispatcher proof takes one launch unit with its queue at the formal size (4 jobs, 2 sources), with the ingress, response unit, monitor and registers replaced by free inputs, and checks accelerator 0 of it | the whole top was not taken into a proof; the properties run as concurrent SVA in every top-level test at full size |
| Worst hold slack of the full-size layout at BC is −0.19 ps at one endpoint, a register path from the register block to the fairness monitor (`class_map_q`) | the clock reaches the capturing register 42 ps late and detailed routing took the whole 20 ps hold margin; two attempts were made (the first, with the same settings but pins allowed at the macro edge, was stopped in global routing with an overflow of 16,594 tracks), and the register-file macro pins now keep +14.0 ps at BC |
| The full-size layout has 28 pins over the platform's slew limit, the worst 330.8 ps against 320 ps | two attempts were made; slew and capacitance repair run with 20 % margins |
| Port minimum delays are counted from the clock at the port, while the clock reaches the registers about 480 ps later, so inputs miss hold by up to 325 ps before repair and the full-size cluster gets about 84,000 hold buffers | the constraints were left unchanged; easing them is for the architect |
| The fabric interface laid out alone at full size misses setup by 219.6 ps after clock tree synthesis over 2,300 endpoints, its routing was not finished and its routed netlist was not checked for equivalence; the rest of the fabric build (the core at 32 ports) is not laid out | `port_req_o` is a combinational read of a 64-entry table, and the 30 % output budget is counted from the clock at the port, so the clock latency of about 417 ps is lost too; one attempt was made |
| Gate-level runs have no timing, and `make pnr` runs one cluster test on the netlist | the lock-invariant checker binds into the lock banks, which the flat netlist no longer has |
| The carry of the 23-bit cycle count into the frame number is never simulated | it needs 8,388,608 cycles without a frame pulse, far longer than any run; it is the one line and branch of the synchronization unit that `make coverage` reports as missed. The other misses, 7 lines and 4 branches, are in the L2 bank's data path (its response-kind function) and tag pipeline (two function returns), which only the bank's testbench reaches in the coverage runs |
| Coverage exclusions name line numbers, and one of them (the ingress's `event_of` returns) stands for a miscount of the coverage build | the lock bank's release and cancel arms, which every such event reaches, are covered |
| `pready_o` is high outside the access phase while no command write is pending | APB4 and the specification allow it, so no assertion restricts `pready_o` to the access phase |
| The now-serving message check of the fabric top misses a duplicate message after a grant whose take response was already upgraded | that grant sends no message, so the check has no message to pair it with |
| No top-level test reads `CLASS_EVENTS` or `REFLAGGED` exactly two and three cycles after a flag | the fairness unit test and the model self-test check those cycles |
| A force-advance executed after `serving` has moved 256 steps since its inspect can revoke a later hold | the expected serving value wraps; the specification bounds the supervisor's window (design review P-3) |
| The unit testbenches of the ingress, drain, response, doorbell, fairness and fabric interface units carry references written by the unit's own designer | only the top-level model and tests are independent of the RTL |
| The lock-invariant checker runs in the top-level tests of the simulator of record and of the layout size only | bound into four full-size lock banks it made Verilator's C++ build run for more than half an hour at the default optimization level; a build at the lower level that the test builds now use was stopped unfinished after four minutes |
| The Murphi models were run alongside the lock-bank RTL, not before it | both were written at the same time; the models' findings were settled in the specification and the RTL follows it |
