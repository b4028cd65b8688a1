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
`dv/tests/top.list` in the simulator, as many at a time as there are cores
(`TEST_JOBS` sets another number), then checks the ill-conditioned test's
results against exact rational sums. `make test SIM_MODE=verilator` runs the
same tests in Verilator. Its build of the testbench took 6 minutes, and that
of `make coverage` 7 minutes, with four compile jobs on a loaded 8-core
machine.
`make formal` runs the SymbiYosys proofs, `make mutants` the mutant table and
`make coverage` runs the whole list in Verilator and measures line, branch and
cover-point coverage. Outside CI, `make model` runs the Murphi protocol
models, `make synth` synthesizes the full design for ASAP7 at 400 MHz,
`make pnr` takes the units through layout, and `make gate` runs the netlist of
`make synth` from X through the reset check and two top-level tests.

## Measured results

Simulation figures come from `make test` in the simulator at 400 MHz (2.5 ns
cycles), each from the named rows of `dv/tests/top.list`. The same rows run in
Verilator in `make coverage`. Limits in parentheses are the requirements'
figures. Latency counts from the `tlast` handshake of the completing
contribution to the first result beat, with the result port always ready.

| Use case | Measured | Rows |
|---|---|---|
| Lockstep allreduce, eight flows with groups of 2 to 64, both lanes at 100%, 20,000 contributions | `tready` never low, every result bit-exact, latency at most 66 cycles | `lockstep` |
| The same with group sizes 2, 3, 4, 8, 16, 32, 48 and 64, three seeds | `tready` never low, every result bit-exact, latency at most 62 cycles | `lockstep_ladder*` |
| The same with every flow at 64 workers, three seeds | `tready` never low, every result bit-exact, latency at most 51 cycles | `lockstep_wide*` |
| The same with every flow at two workers (result port loaded to 8/9), three seeds | `tready` never low, every result bit-exact. Latency at most 117 cycles until the run winds down, then up to 148 cycles in the simulator and 193 in Verilator (128), see the known issues | `lockstep_pairs*` |
| Latency, unloaded | 37 cycles for every result (80) | `latency` |
| Latency, both lanes saturated with use case 1 traffic | at most 54 cycles over 528 results (128) | `latency` |
| Latency, both lanes completing two-worker slots back to back | at most 486 cycles, `tready` never low (128, see the known issues) | `burst` |
| Ill-conditioned gradients, 60 binades, condition numbers up to 1e3 | 99.98% of 33,280 elements correctly rounded, the rest 1 ulp off (99%, 2 ulp) | `illcond` and `dv/scripts/exact_check.py` |
| Loss and duplicates on both lanes, lost multicasts | every contribution applied once, every worker served, no early slot reuse | `loss_random`, `loss_random_two` |

`make synth` synthesizes the full design for ASAP7 at the slow corner and
400 MHz: 645,203 cells, 119,274 registers and 290 `fakeregfile_128x64`
macros, 170,040 um2, with 189 ps of worst setup slack in the netlist timing
(ideal clocks, before placement). The worst path runs between the head fields
of the two ingress lanes.

`make pnr` lays the units out one at a time (see `syn/README.rst`). Every unit
whose layout has finished meets setup and hold at the slow and fast corners at
400 MHz, with every net routed, no DRC violation and its routed netlist proved
equal to its RTL. `make gate` runs the synthesized netlist from X: every
control output is known in each of the 200 cycles after reset, and `smoke` and
`lockstep_two` pass against the reference model (see the verification
document).

`make coverage` runs the whole test list in Verilator and measures 99.8% of
the RTL's line points (446 of 447) and 100% of its branch points (518), with
six exclusions of unreachable defensive defaults, each with its reason in
`dv/coverage/exclusions.txt`, and hits all 218 bins of the test plan's cover
points. The one missed line is an event counter's saturation, which is proved
instead. `.ci/run` passed in a fresh clone with an empty `HOME` in 37 minutes,
over the half hour that CI aims at. The coverage step took 34 of those
minutes, most of it in one compile of the Verilator build.

`make formal` runs nine jobs: six unbounded proofs of the slot and window
logic at two flows and four slots, an unbounded proof of the counters' clear
and saturation rule, the miter proof of mutant m13 from reset, and one job
that covers the reachability of the proofs' states. `make mutants` runs the 30
deliberate test bugs of `dv/mutants/mutants.tsv`: 29 are killed by their
tests, and one (m13) is proved equivalent to the design from reset by that
miter proof. None is waived. `make model` checks the two protocol models (see
the protocol models document).

## Known issues

- Two-worker lockstep latency: with every flow at two workers, the results of
  the last slots queue behind each other at the single result port while the
  run winds down, and `lockstep_pairs_2` and `lockstep_pairs_3` (simulator)
  and `lockstep_pairs` and `lockstep_pairs_3` (Verilator) measure 130 to
  193 cycles for a few results, against the requirements' 128. Lane `tready`
  stays high in every row. The rows are listed in
  `dv/tests/known_failing.list`.
- Burst latency: when both lanes complete two-worker slots back to back,
  results are made at twice the rate of the one 256-bit result port. The
  result queue takes the whole burst, so the lanes never stall, and the last
  results of the `burst` test wait up to 486 cycles (128). No single egress of
  this width can send them faster.
- Layout: `make pnr` has not yet taken the whole block through layout on the
  current RTL. The datapath, laid out whole at two element lanes with its 32
  accumulator macros, and the egress, run again since its result queue
  changed, spend well over an hour each in detailed routing, and neither run
  had finished. Their timing after layout is therefore not known. The six
  other units pass every check (see `syn/README.rst`).
- Test gaps: the lockstep rows draw flow windows of 2 to 16 only, so windows
  of 32 and 64 are not run at line rate, and they pick flows rather than
  workers uniformly. The top-level testbench treats an unknown lane `tready`
  as low and does not check `irq` for unknown values; only the start-from-X
  check of `make gate` does.
- `.ci/run` took 37 minutes in its last run, over the half hour that CI aims
  at, because of the Verilator build of the testbench with coverage.
- A flow number set up again with its old start sequence can take a delayed
  packet of the old job as new. The interface specification forbids that start
  sequence, and the block cannot detect it.
