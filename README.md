# Siwa-SAU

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
| Fabric build (`sau_fabric`) | see known issues |

The specification is doc/interface.rst, the unit structure doc/microarchitecture.rst
and the design review doc/design_review.rst.

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the cluster build |
| `make elab` | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests in the simulator of record and in Verilator |
| `make mutants` | the planted test bugs of dv/mutants/mutants.tsv against their tests |
| `make synth` | full-size synthesis and slow-corner timing (outside CI) |
| `make model` | Murphi protocol models (outside CI, needs the `rumur` package) |
| `make ci` | lint, elab, test and mutants, as CI runs them |

The test command is `bash .ci/run`. The tools, their versions and which runs
each step are listed in tools/README.rst.

## Measured results

| Figure | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Uncontended atomic, handshake to response | 5 cycles | 5 cycles | `make test` (`smoke_atomic`) |
| Uncontended take, handshake to response | 5 cycles | 5 cycles | `make test` (`smoke_take`) |
| Drain acknowledgment to now-serving broadcast, no contention | 4 cycles | 4 cycles | `make test` (`handoff`, `parallel_release`) |
| Atomics per cycle, 20 saturated requesters, 5 on one word | at least 3.6 | 5.57 and 5.64 (two seeds) | `make test` (`throughput`) |
| Doorbell interrupt after the compare cycle | 2 cycles | 2 cycles | `make test` (`doorbell_basic`, doorbell unit test) |
| Starvation flag after the limit is exceeded | next cycle | next cycle | `make test` (`fairness_basic`, fairness unit test) |
| Lock invariants at 4 requesters, 4 locks, 4-bit tickets | proved | proved unbounded (k-induction, k = 3) | `make formal` |
| Planted test bugs caught | 30, at most 2 waived | 29 caught, 1 proved equivalent | `make mutants` |
| Worst setup slack at 2.222 ns, slow corner, netlist before repair | no negative slack | −322 ps (fairness class-event counters); ingress arbitration loop −11 ps | `make synth` |
| Worst setup slack, synthesis's estimate of the layout | no negative slack | +28 ps | `make synth` |
| Cells, full cluster build | none given | 549,165 (88,136 µm²) | `make synth` |

The cell count of `make synth` by unit: doorbells 150,536, fairness monitor and
top-level glue 134,811, ingress 105,228, lock banks 61,802, drain 35,383, memory
lanes 27,866, response 22,485, waiter 6,856, registers 3,727, time base 471.

## Known issues

| Item | Reason |
| --- | --- |
| Setup slack of −322 ps before repair in the fairness monitor's class-event counters, and −11 ps on the ingress arbitration loop into the drain | two RTL attempts each; the loop went from −356 ps to −11 ps, and the rest needs a one-hot requester in the completion pop; the counters add several flags of one cycle; synthesis's layout estimate meets the clock (+28 ps), but the netlist figure counts until layout has run |
| `make pnr`, equivalence of the routed netlist and the gate-level test from X are not built | release sign-off; the block is far above 40,000 cells and needs the reduced-size layout set-up |
| The fabric build is not synthesized | `make synth` covers the cluster build only |
| Doorbell unit at 150,536 cells against the 115,000 of the design review | enable multiplexers on the compare registers and inverted flop outputs; a clock-gate wrapper would remove most of the multiplexers |
| Line and branch coverage (90 %) is not measured | the Verilator coverage build and its exclusions are not written yet |
| A force-advance executed after `serving` has moved 256 steps since its inspect can revoke a later hold | the expected serving value wraps; the specification bounds the supervisor's window (design review P-3) |
| The unit testbenches of the ingress, drain, response, doorbell, fairness and fabric interface units carry references written by the unit's own designer | only the top-level model and tests are independent of the RTL |
| The lock-invariant checker (the formal properties as concurrent assertions) runs in the top-level tests of the simulator of record only | bound into four full-size lock banks it makes Verilator's C++ build run for more than half an hour, so the Verilator build leaves it out |
| The fabric reference model repeats the cluster model's core for 32 requesters | one class parameterized by the requester count should serve both builds |
| The Murphi models were run alongside the lock-bank RTL, not before it | both were written at the same time; the models' findings were settled in the specification and the RTL follows it |
