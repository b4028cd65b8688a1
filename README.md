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
| `doc/` | interface specification, microarchitecture, design review |
| `formal/` | protocol models and proofs |
| `syn/` | timing constraints and the layout configuration |
| `sw/include/` | register header |
| `tools/` | commands of the team's simulator, synthesis, router and equivalence checker, see `tools/README.rst` |

## Building and testing

The test command, which `.ci/run` calls, is

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the design with its bound
checkers. `make elab` reads the whole design in synthesis and refuses latches,
combinational loops, undriven and multiply driven nets. `make test` runs the
unit testbench of the fp32 cores and every top-level test of
`dv/tests/top.list` in the simulator, then checks the ill-conditioned test's
results against exact rational sums. `make test SIM_MODE=verilator` runs the
same tests in Verilator. `make model` runs the Murphi protocol models (outside
CI), and `make synth` synthesizes the full design for ASAP7 at 400 MHz.

## Measured results

Each figure names the make target and test that measured it, in the simulator
at 400 MHz (2.5 ns cycles).

| Requirement | Figure | Measured | Target |
|---|---|---|---|
| Lockstep allreduce at line rate: eight flows, groups of 2 to 64, both lanes at 100% | ingress `tready` low over 20,000 contributions | 0 cycles, every result bit-exact | `make test`, `lockstep` |
| Latency, unloaded, `tlast` to first result beat | maximum over 40 results | 37 cycles (80) | `make test`, `latency` |
| Latency, both lanes saturated | maximum over 272 results | 48 cycles (128) | `make test`, `latency` |
| Latency, two-worker slots completing back to back on both lanes | maximum over 256 results | 125 cycles (reported, no limit) | `make test`, `burst` |
| Ill-conditioned gradients, 60 binades, condition numbers up to 1e3 | correctly rounded / within 2 ulp | 99.96% / 100% (largest error 1 ulp) of 32,000 elements | `make test`, `illcond` |
| Loss and retransmission on both lanes | contributions applied once, every worker served | all, in every seed run | `make test`, `loss_random` |

## Known issues
