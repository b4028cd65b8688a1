# Elgon-INA

Elgon-INA is an in-network reduction engine for an AI-training Ethernet
switch. It sums fp32 gradient contributions for allreduce groups of up to 64
workers across 64 concurrent flows, and sends one rounded result per sequence
number to the traffic manager, which replicates it. Contributions arrive on two
256-bit AXI4-Stream lanes from the crossbar, and flows are set up and torn down
through an APB4 port. Results are bit-exact, reproducible and within 2 ulp of
the exact sum. The switch places eight identical instances behind its
crossbar, and this repository is one instance.

```
 lane 0 ─► ingress 0 ─┐ commit requests  ┌────────────────────────┐  passes  ┌──────────────────┐
 (AXIS)   4 packets   ├─────────────────►│ commit: flow table,    │─────────►│ reduction        │
 lane 1 ─► ingress 1 ─┘◄── verdicts ─────│ slot table, classify,  │          │ datapath, 16     │
 (AXIS)   4 packets                      │ teardown               │          │ lanes of TwoSum  │
     │         ▲ lane heads              └──────────┬─────────────┘          │ phase update and │
     │         └──────────── pass scheduler ◄───────┘ aborts                 │ fold             │
     │ 512-bit payload reads      │ result descriptors                       │    ▲  ▼          │
     └────────────────────────────┼─────────────────────────────────────────►│ accumulator      │
                                  ▼                   re-sends               │ store, 4 phases  │
 APB4 ─► control: registers,   egress: result store, result and  ◄──────────┴──────────────────┘
         counters, interrupt   re-send queues ─► AXIS results (tdest = group tag or rank)
```

## Features

- Two contribution lanes at 102.4 Gb/s each (256 bits at 400 MHz), with four
  whole-packet buffers per lane. A bad or malformed frame is dropped at `tlast`
  and leaves no trace.
- 64 flows, each with a slot base, a power-of-two window from 2 to 64, a group
  mask of up to 64 ranks, a multicast group tag and a start sequence.
- 128 reassembly slots with 64-bit contributor bitmaps. Every commit is
  classified by 24-bit serial-number arithmetic as new, duplicate,
  retransmit after completion, stale or too new.
- Passes of one or two contributions every four cycles, merged from both lanes
  when they belong to the same slot, rotated over four phase accumulators
  (256 KiB of 1R1W macros).
- Compensated summation in 16 fp32 lanes of pipelined TwoSum nodes, with round
  to nearest even, subnormals, infinities and the canonical quiet NaN with an
  invalid flag.
- Eight-beat result packets with their metadata on `tuser` and `tdest`, unicast
  re-sends from the result store for retransmits after completion.
- APB4 registers for flow setup and teardown (teardown drains partial slots as
  aborted results), drop counters by reason, event counters and an interrupt.
  The register header is `sw/include/ina_regs.h`.

## Summation order

The result of a slot depends only on the order in which its contributions were
committed (`tlast` order, lane 0 first in a tie). The contribution committed
*k*-th updates phase `k mod 4` with `(s, e) = TwoSum(S, x)`, `S = s`,
`C = C + e`, starting from `(-0, -0)`. The completing contribution folds the
four phases in this fixed tree:

```
(u, f) = TwoSum(S0, S1)        (v, g) = TwoSum(S2, S3)
(w, h) = TwoSum(u, v)          c = (C0 + C1) + (C2 + C3)
t = ((f + g) + h) + c          r = RN(w + t)
```

Every operation is a binary32 addition rounded to nearest even, and TwoSum's
error is `-0` when the sum is exact or not finite. The reference model in
`dv/tb/` replays exactly this order with the host's single-precision
arithmetic.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one folder per unit, file lists `ina.f` (design) and `ina_sim.f` (macro model and bound checkers) |
| `dv/` | testbench, reference model, tests (`dv/tests/top.list`), unit testbench of the fp32 cores, the exact-sum checker |
| `doc/` | interface specification with the register map, microarchitecture, design review, protocol models, verification plan |
| `formal/` | protocol models and proofs |
| `syn/` | timing constraints and the layout configuration |
| `sw/include/` | register header |
| `tools/` | commands of the team's simulator, synthesis, router and equivalence checker, see `tools/README.rst` |

## Building and testing

The test command, which `.ci/run` calls, is

```
make lint elab test formal mutants coverage
```

`make lint` runs Verilator `-Wall` and slang on the design with its bound
checkers. `make elab` reads the whole design in synthesis and refuses latches,
combinational loops, undriven and multiply driven nets. `make test` runs the
unit testbench of the fp32 cores and every top-level test of
`dv/tests/top.list` in the simulator, then checks the ill-conditioned test's
results against exact rational sums. `make test SIM_MODE=verilator` runs the
same tests in Verilator. `make formal` runs the SymbiYosys proofs,
`make mutants` the mutant table and `make coverage` measures line, branch and
cover-point coverage in Verilator. Outside CI, `make model` runs the Murphi
protocol models, `make synth` synthesizes the full design for ASAP7 at
400 MHz, and `make pnr` takes the units through layout.

## Measured results

Simulation figures come from `make test` in the simulator at 400 MHz (2.5 ns
cycles), each from the named test of `dv/tests/top.list`. Limits in
parentheses are the requirements' figures.

| Use case | Measured | Test |
|---|---|---|
| Lockstep allreduce, eight flows with groups of 2 to 64, both lanes at 100%, 20,000 contributions | `tready` never low in 89,993 cycles, every result bit-exact | `lockstep` |
| The same with every flow at two workers (egress loaded to 8/9) | `tready` never low in the simulator (see the known issues for Verilator), latency at most 117 cycles | `lockstep_pairs` |
| Latency, unloaded, `tlast` to the first result beat | 37 cycles for every result (80) | `latency` |
| Latency, both lanes saturated | at most 54 cycles over 528 results (128) | `latency` |
| Latency, both lanes completing two-worker slots back to back | at most 125 cycles, with lane backpressure (reported only) | `burst` |
| Ill-conditioned gradients, 60 binades, condition numbers up to 1e3 | 99.98% of 33,280 elements correctly rounded, the rest 1 ulp off (99%, 2 ulp) | `illcond` and `dv/scripts/exact_check.py` |
| Loss and duplicates on both lanes, lost multicasts | every contribution applied once, every worker served, no early slot reuse | `loss_random`, `loss_random_two` |

`make synth` synthesizes the full design for ASAP7 at the slow corner and
400 MHz: 644,749 cells, 119,386 registers and 288 `fakeregfile_128x64`
macros, 169,385 um2, with 180 ps of worst setup slack in the netlist timing
(ideal clocks, before placement). The worst path runs from `paddr` to the APB
read data register, and the worst register-to-register path (258 ps) is the
exact add of a TwoSum node.

`make coverage` measures 99.8% of the RTL's lines and 100% of its branches
over the whole test list in Verilator, with six exclusions of unreachable
defensive defaults, each with its reason in `dv/coverage/exclusions.txt`, and
hits all 215 bins of the test plan's cover points (see the verification
document).

`make formal` proves the slot and window logic at two flows and four slots
(seven jobs, unbounded). `make mutants` kills 29 of the 30 deliberate test
bugs of `dv/mutants/mutants.tsv` and waives one, with its reason in
`dv/mutants/followup.tsv`. `make model` checks the two protocol models
(see the protocol models document).

## Known issues

- `lockstep_pairs` (every flow with two workers, which loads the egress to 8/9)
  fails in Verilator: with that simulator's random stream, lane `tready` falls
  in 5 and 10 of 18,003 cycles. It passes in the simulator that `make test`
  uses. The requirement's zero-deassertion figure is for the mixed groups of
  `lockstep`, which passes in both, but the design review expected none here
  either. It is listed in `dv/tests/known_failing.list`.
- Layout: `make pnr` lays the units out one at a time from one config and
  one SDC (see `syn/README.rst`). The commit unit is built with 16 flows and
  32 slots, and the datapath only as its `ina_phase_update` and `ina_fold`
  sub-units, because it has no size parameter. Eight of the nine units pass
  every check (every net routed, no DRC violation, setup and hold met at both
  corners, routed netlist proved equal to the RTL). The scheduler misses setup
  at the slow corner by 31 ps on a path from its head inputs to its result
  descriptor output, which its unit-level port budgets leave 500 ps for. The
  accumulator store is not laid out, the gate-level test and the start-from-X
  reset check of the netlist were not run, and the whole target takes about
  90 minutes.
- Timing has been measured after synthesis only, with ideal clocks and before
  placement, so the 180 ps of slack is not yet a sign-off figure.
- Lane `tready` is a flop gated by the synchronized reset, so that the lane is
  ready in the first cycle out of reset. After clock-tree synthesis the reset
  tree's delay lands on the `tready` output path.
- The counters' saturation at 2^32 - 1 is not reached in simulation, because
  there is no way to preset a counter.
- Mutant m13 is waived: it changes the reset value of a register that is read
  only under a valid bit that resets low. No proof from reset was written.
- The teardown walker's one-cycle wait for a verdict in C4 is reached by no
  test in the repository. A scratch test of the commit unit alone showed that
  it is needed.
- The fp32 adder and TwoSum repeat their helper functions, and the
  shift-then-fill queue is written three times (egress send queue, egress
  output queue, ingress head queue).
- Verilator takes 7 to 12 minutes to build the testbench, so `make test` runs
  in the simulator and Verilator runs the list in `make coverage`.
- A flow number set up again with its old start sequence can take a delayed
  packet of the old job as new. The interface specification forbids that start
  sequence, and the block cannot detect it.
