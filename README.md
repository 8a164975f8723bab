# Siwa-SAU

This repository holds two blocks of a cluster of 16 DSP cores and 4
accelerators: the synchronization unit (release 1.0) and its companion, the
job dispatcher (section below).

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

The specification is doc/interface.rst, the unit structure
doc/microarchitecture.rst, the test plan doc/verification.rst, the layout
doc/layout.rst and the design review doc/design_review.rst.

This is release 1.0 of the block.

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the cluster and fabric builds and the job dispatcher |
| `make elab` | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make test` | unit, model and top-level tests (cluster, fabric, layout size, job dispatcher) in the simulator of record and in Verilator |
| `make coverage` | line, branch and functional coverage of the Verilator runs of `make test` |
| `make formal` | SymbiYosys proofs of the lock invariants and of the job dispatcher's properties |
| `make mutants` | the planted test bugs of dv/mutants/mutants.tsv against their tests |
| `make synth` | full-size synthesis and slow-corner timing of both builds (outside CI) |
| `make pnr` | layout at the layout size, equivalence and gate-level runs (outside CI) |
| `make pnr-full` | layout of the full cluster build and its equivalence check (outside CI, about two hours) |
| `make model` | Murphi protocol models (outside CI, needs the `rumur` package) |
| `make ci` | lint, elab, test, coverage, formal and mutants, as CI runs them |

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
| Line coverage of rtl/, both blocks | 90 % | 99.96 % (2,559 of 2,560) | `make coverage` |
| Branch coverage of rtl/, both blocks | 90 % | 99.9 % (1,118 of 1,119) | `make coverage` |
| Functional cover points of the test plan, both blocks | all hit or excluded with a reason | 379 of 379 bins hit, 2 excluded | `make coverage` |
| Worst setup slack, cluster build, slow corner, netlist before repair | no negative slack at 2.222 ns | +134.6 ps (+34.6 ps against the period less 100 ps of uncertainty; memory lane loop +81.4 ps, drain +40.8 ps) | `make synth` |
| Worst setup slack, fabric build, same conditions | no negative slack at 2.222 ns | +103.9 ps (+3.9 ps against the period less 100 ps) | `make synth` |
| Cells, full cluster build | none given | 539,286 (86,392 µm²) | `make synth` |
| Cells, full fabric build | none given | 961,305 (144,205 µm²) | `make synth` |
| Cells at the layout size | none given | 34,969, with 2 register-file macros | `make pnr` |
| Signal nets routed, router DRC violations | all, none | 40,204 of 40,204, none | `make pnr` |
| Worst setup slack after routing, WC and BC | no negative slack at 2.222 ns | +323.8 ps and +650.2 ps | `make pnr` |
| Worst hold slack after routing, WC and BC | no negative slack | +60.4 ps and +16.8 ps | `make pnr` |
| Routed netlist against the RTL | equivalent for every value of an unknown of the RTL | equivalent, macros compared at their pins | `make pnr` |
| Synthesized netlist from X after reset | every control output known | known; `smoke_atomic` passes on the netlist | `make pnr` |
| Cells, full cluster build, laid out | none given | 527,042, with 32 register-file macros | `make pnr-full` |
| Signal nets routed, router DRC violations, full size | all, none | 675,133 of 675,133, none | `make pnr-full` |
| Worst setup slack after routing, full size, WC and BC | no negative slack at 2.222 ns | +75.7 ps and +484.2 ps | `make pnr-full` |
| Worst hold slack after routing, full size, WC and BC | no negative slack | +56.2 ps and −1.25 ps at one endpoint (known issues) | `make pnr-full` |
| Block reset recovery and removal, full size, WC and BC | no negative slack | recovery +346.5 ps and +1,024.7 ps, removal +124.0 ps and +62.8 ps | `make pnr-full` |
| Routed netlist against the RTL, full size | equivalent for every value of an unknown of the RTL | equivalent, macros compared at their pins, in one check of 43 min and 7.6 GiB | `make pnr-full` |
| Layout run time and peak memory, full size | within an hour and the machine's memory | 56 min and 9.1 GiB on 8 shared cores | `make pnr-full` |
| CI run on 8 cores, both blocks | about half an hour | 1,794 s (29.9 min), every step passing | `bash .ci/run` |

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

## Known issues

| Item | Reason |
| --- | --- |
| Every dispatcher proof takes one launch unit with its queue at the formal size (4 jobs, 2 sources), with the ingress, response unit, monitor and registers replaced by free inputs, and checks accelerator 0 of it | the whole top was not taken into a proof; the properties run as concurrent SVA in every top-level test at full size |
| Worst hold slack of the full-size layout at BC is −1.25 ps, at the write-address pin of one register-file macro | the macro library has one corner, so its 50 ps hold time stands at BC too, and detailed routing took 11 ps from the 10 ps margin that repair left on the path from the lane's write-back row register. A second run with a 20 ps hold margin doubled the overflow of global routing with its extra hold buffers and was stopped there after 77 minutes (peak 7.0 GiB), so the 10 ps run stands as the best figure |
| The full-size figures were measured before force-advance drops in the drain went through a register | the run with that change was the one stopped in global routing; the layout size and the tests were run on it |
| The full-size layout has 644 pins over the platform's slew limit | routing detoured long nets; no target covers slew |
| The fabric build is not laid out | the full cluster build (527,042 cells) took 56 minutes of layout on 8 shared cores with a peak of 9.1 GiB; the fabric build has 961,305 cells, 1.8 times as many, so its layout would not fit in an hour |
| Gate-level runs have no timing, and `make pnr` runs one cluster test on the netlist | the lock-invariant checker binds into the lock banks, which the flat netlist no longer has |
| The carry of the 23-bit cycle count into the frame number is never simulated | it needs 8,388,608 cycles without a frame pulse, far longer than any run; it is the one line and branch of rtl/ that `make coverage` reports as missed |
| Coverage exclusions name line numbers, and one of them (the ingress's `event_of` returns) stands for a miscount of the coverage build | the lock bank's release and cancel arms, which every such event reaches, are covered |
| `pready_o` is high outside the access phase while no command write is pending | APB4 and the specification allow it, so no assertion restricts `pready_o` to the access phase |
| The now-serving message check of the fabric top misses a duplicate message after a grant whose take response was already upgraded | that grant sends no message, so the check has no message to pair it with |
| No top-level test reads `CLASS_EVENTS` or `REFLAGGED` exactly two and three cycles after a flag | the fairness unit test and the model self-test check those cycles |
| A force-advance executed after `serving` has moved 256 steps since its inspect can revoke a later hold | the expected serving value wraps; the specification bounds the supervisor's window (design review P-3) |
| The unit testbenches of the ingress, drain, response, doorbell, fairness and fabric interface units carry references written by the unit's own designer | only the top-level model and tests are independent of the RTL |
| The lock-invariant checker runs in the top-level tests of the simulator of record and of the layout size only | bound into four full-size lock banks it made Verilator's C++ build run for more than half an hour at the default optimization level; a build at the lower level that the test builds now use was stopped unfinished after four minutes |
| The Murphi models were run alongside the lock-bank RTL, not before it | both were written at the same time; the models' findings were settled in the specification and the RTL follows it |
