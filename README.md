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

## Release 1.0

This is release 1.0 of the block. It contains:

- the RTL of every unit of the block (ingress lanes, flow table, slot
  table and pass scheduler, accumulator store, reduction datapath, result
  egress and control), wired together in `ina_top` at the size of the switch;
- the interface specification with the register map, the register header, the
  design description, the design review, the protocol models and the
  verification plan;
- the testbench with its reference model, 70 top-level tests and the unit
  testbench of the fp32 cores, the SymbiYosys proofs, the mutant table and
  the two Murphi models;
- the timing constraints and the layout configuration, with the results of
  synthesis, layout and the gate-level checks below.

No known issue of this release corrupts data or hangs the block. The layout
of the datapath is not finished, and some latencies exceed the specification's
bound where slots complete faster than the single result port can send their
results (see the known issues).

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
same tests in Verilator. The build of the testbench with coverage took
5 minutes in the last run of `.ci/run`, on 8 cores shared with a layout run. `make formal` runs the SymbiYosys proofs, `make mutants` the mutant table and
`make coverage` runs the whole list in Verilator and measures line, branch and
cover-point coverage. Outside CI, `make model` runs the Murphi protocol
models, `make synth` synthesizes the full design for ASAP7 at 400 MHz,
`make pnr` takes the units through layout, and `make gate` runs the netlist of
`make synth` from X through the reset check and two top-level tests.

## Measured results

Every figure below was measured on the RTL of this release, the simulation
and protocol-model figures in a working copy and the others in fresh clones
with an empty `HOME`. `make pnr` ran on a clone whose RTL differs from the
release only in comments, whitespace and one fp32 function that both fp32
cores now share, which synthesizes to byte-identical netlists. Simulation
figures come from `make test` in the simulator at 400 MHz (2.5 ns cycles),
from the named rows of `dv/tests/top.list`, and the same rows run again in
Verilator in `make coverage`. Latency counts from the `tlast` handshake of
the completing contribution to the first result beat, with the result port
always ready.

| Requirement | Limit | Measured | Target |
|---|---|---|---|
| Lockstep allreduce at line rate, both lanes at 100%, 20,000 contributions | no lane `tready` deassertion, every result bit-exact | no deassertion and every result bit-exact in all 20 lockstep rows | `make test` |
| Latency, unloaded | 80 cycles | 37 or 38 cycles for each of 40 results (`latency`) | `make test` |
| Latency, both lanes saturated | 128 cycles | at most 54 cycles over 528 results of use case 1 traffic (`latency`), and at most 128 in the lockstep rows other than those in the known issues | `make test` |
| Ill-conditioned gradients, 60 binades, condition numbers up to 1e3 | 99% correctly rounded, all within 2 ulp | 99.98% of 33,280 elements, the rest 1 ulp off (`illcond`) | `make test` |
| Loss and retransmission on both lanes | every contribution applied once, every worker served, no early slot reuse | met in the six `loss*` rows and the nine `mix*` rows | `make test` |
| Clock | 400 MHz in ASAP7 | met in synthesis of the full design with 189 ps to spare before placement, and after layout at both corners in every unit that finished (see `syn/README.rst`) | `make synth`, `make pnr` |
| Line and branch coverage | 90% each, every cover point | 99.8% of lines (444 of 445), 100% of branches (518), all 218 cover-point bins | `make coverage` |
| Proofs of the slot and window logic | two flows and four slots | nine jobs pass, every proof unbounded | `make formal` |
| Mutants | 30, at most two waived | 29 killed, one proved equivalent, none waived | `make mutants` |
| Protocol models | three workers, lossy links, five minutes a model | both models pass, the longest run 142 s | `make model` |
| Gate level | one top-level test on the synthesized netlist, every control output known after reset from X | every control output known in each of the 200 cycles after reset from X (`reset_x`), and `smoke` and `lockstep_two` bit-exact against the model | `make gate` |
| CI time | half an hour | 22 minutes in a fresh clone with an empty `HOME`, while a layout run held six of the eight cores | `.ci/run` |

The lockstep rows by traffic:

| Traffic | Latency | Rows |
|---|---|---|
| Eight flows with groups of 2 to 64 | at most 67 cycles | `lockstep` |
| Group sizes 2, 3, 4, 8, 16, 32, 48 and 64, three seeds | at most 62 cycles | `lockstep_ladder*` |
| Every flow at 64 workers, three seeds | at most 52 cycles | `lockstep_wide*` |
| Windows of 64 and 32 among windows of 2 to 16, by flow and by worker, three seeds each | at most 91 cycles, and 132 for one result of `lockstep_ladder_large` in the simulator as the run winds down | `lockstep_large*`, `lockstep_workers*`, `lockstep_ladder_large*` |
| Every flow at two workers, the result port loaded to 8/9, three seeds | at most 113 cycles while the workers run in lockstep, up to 182 as the run winds down | `lockstep_pairs*` |
| Both lanes completing two-worker slots back to back | at most 487 cycles | `burst` |

`make synth` synthesizes the full design for ASAP7 at the slow corner:
645,203 cells, 119,274 registers and 290 `fakeregfile_128x64` macros,
170,040 um2, with 189 ps of worst setup slack in the netlist timing (ideal
clocks, before placement). The worst path runs from the head fields of the
two ingress lanes through the pass choice.

`make pnr` lays the units out one at a time, two of them at reduced sizes (see
`syn/README.rst`). Seven units pass every check at 400 MHz: setup and hold at the
slow and fast corners, every net routed, no DRC violation, and the routed
netlist proved equal to the RTL, the egress once its steps after routing had
been run again with the supply-pin fix. The datapath did not finish detailed
routing (see the known issues).

`make coverage` counts only passing tests and the RTL without its checkers,
with six exclusions, each with its reason in `dv/coverage/exclusions.txt`.
The one missed line is an event counter's saturation, which `make formal`
proves. `make formal` runs six unbounded proofs of the slot and window logic,
an unbounded proof of the counters' clear and saturation rule, the miter
proof of mutant m13 and a cover job. `make mutants` runs the 30 deliberate
test bugs of `dv/mutants/mutants.tsv`, and `make model` checks the two
protocol models.

## Known issues

- Two-worker lockstep latency: with every flow at two workers, the port is
  loaded to 8/9, and as the run winds down the lagging workers complete their
  last slots back to back. `lockstep_pairs` and `lockstep_pairs_3` measure
  157 and 182 cycles in Verilator for a few of those results (128). In the
  simulator the three rows stay within the limit, at 102, 128 and 124 cycles.
  Lane `tready` stays high. The rows are listed in
  `dv/tests/known_failing.list`.
- Large-window lockstep latency: with a window of 64, a worker that trails by
  36 sequences completes them back to back on both lanes as the run winds
  down, and `lockstep_ladder_large` measures 132 cycles for one result (128)
  in the simulator. In Verilator the row stays within the limit, at 59
  cycles. Lane `tready` stays high. The row is listed in
  `dv/tests/known_failing.list`.
- Burst latency: when both lanes complete slots back to back, results are
  made at up to twice the rate of the one 256-bit result port. The result
  queue takes the whole burst, so the lanes never stall, and the last results
  of `burst` wait up to 487 cycles (128). No single result port of this width
  can send them faster.
- Layout of the datapath: it met setup and hold after global routing (24 ps
  of worst setup slack at the slow corner), but its detailed routing was
  stopped in both runs, with 29,274 violations at best, so its timing after
  layout is not known and the block's layout is not signed off. The egress
  needed three runs. Its last routed cleanly in 32 rounds, and its steps after
  routing had to be run again once the router's DEF was found to leave the
  cells' supply pins on no net, which `make pnr` now mends. A whole run of
  `make pnr` on the egress with that mend has not been made. `syn/README.rst`
  gives every run.
- Paths between units: each unit is laid out alone, with 40% of the period
  for the logic outside each port. The full-size slot read of the commit unit
  and the datapath's read address to all of its macros are timed only in
  `make synth`, with ideal clocks and no wires, because their layouts are at
  reduced sizes.
- Style left in the RTL: the re-send queue works out its next occupancy
  beside its shift queue instead of taking it from there, because a new
  output of the shared shift queue would have to be connected in every other
  unit that uses it. It does not change behaviour.
- The mutant rows m17 to m30 were drawn with a seed that was not recorded, so
  their draw cannot be repeated. The rows themselves are in the table.
- A flow number set up again with its old start sequence can take a delayed
  packet of the old job as new. The interface specification forbids that start
  sequence, and the block cannot detect it.
