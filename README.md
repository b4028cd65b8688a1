# Elgon-INA

Elgon-INA is an in-network reduction engine for an AI-training Ethernet
switch. It sums fp32 gradient contributions for allreduce groups of up to 64
workers across 64 concurrent flows, and sends one rounded result per sequence
number to the traffic manager, which replicates it. Contributions arrive on two
256-bit AXI4-Stream lanes from the crossbar, and flows are set up and torn down
through an APB4 port. Results are bit-exact and reproducible, and within 2 ulp
of the exact sum while no partial sum overflows and the sum's condition number
stays within the bound that the interface specification gives under
Summation. The switch places eight identical instances behind its
crossbar, and this repository is one instance. The repository also holds the
host transport, an RDMA transport with selective retransmission for the
workers' NICs, which is described below and has not been released yet.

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

Release 1.0 of the engine contains:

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

No known issue of this release corrupts data or hangs the block. Some
latencies exceed the specification's bound where slots complete faster than
the single result port can send their results (see the known issues).

Since the release, the egress answers the scheduler's busy queries from a
register, so the pass choice runs from registers in the ingress and the
egress through the scheduler to the pops, the RTL carries the style fixes of
its review (enables, port names, named widths and the walker's state type in
the package), the datapath's layout passes every check, and the layouts and
the whole-block placement time the recovery and removal of every reset pin.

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

## Host transport

The repository also holds the host transport, `ina_rdma_top`, a top of its
own that does not need the reduction engine. It carries reliable-connection
RDMA WRITE and WRITE with immediate between 64 queue pairs of two hosts, with
a selective acknowledgement in every ACK, so that the sender sends again only
the packets that were lost. It sits in a worker's NIC between the host
interface and the Ethernet, IP and UDP framing, which are built and parsed
outside it.

```
 host WRs ─► requester state ──► tx scheduler ──► fetch: AXI4 read ──► tx egress ─► net TX
 (stream)    pipeline: send       (round robin,    master, 16 KiB      (headers,    (AXIS)
 CQEs ◄──┐   queues, PSN window,  lost first)      tx buffer           ACK/data
         │   SACK, timers ◄── ACK queue ◄──┐                           alternation)
         │                                 │                               ▲ ACK state
 control ┘   net RX ─► rx: 4 whole-packet ─┴─► responder state ──► placement: AXI4 write
 APB4, CQ    (AXIS)    buffers, checks          pipeline: classify,  master, 4 KiB split,
                                                placed bits, rcv_nxt 64 bursts in flight
```

- 256-bit AXI4-Stream ports at 102.4 Gb/s each way, AXI4 read and write
  masters to host memory, an APB4 control port, a work-request input and one
  completion output.
- 64 QPs, each with a window of 2 to 64 packets, 24-bit PSNs and MSNs,
  messages of 32 bytes to 2 GiB in 1 KiB packets that each carry their own
  remote address and offset.
- Two state pipelines (requester and responder), each taking one operation a
  cycle with a forward from its write stage, model-checked in Murphi before
  their RTL.
- Selective retransmission with a reorder threshold, held ACKs while the
  receiving host's completion queue is full, probes of a held window,
  retransmission timers with a retry limit, NAKs for region and header errors.
- Shared completion credit, so a completion is never lost and never waits
  inside the block. The register header is `sw/include/ina_rdma_regs.h`.

The transport's interface specification, design description and protocol
models are in `doc/rdma_*.rst`, and its design review is the second part of
`doc/design_review.rst`.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one folder per unit of the engine and `rtl/rdma/` for the transport, file lists `ina.f` and `rdma.f` (designs) and `ina_sim.f` and `rdma_sim.f` (macro model and bound checkers) |
| `dv/` | the engine's testbench, reference model, tests (`dv/tests/top.list`), unit testbench of the fp32 cores and exact-sum checker, and under `dv/rdma/` the transport's testbench, reference model, tests (`dv/rdma/tests/top.list` and `peer.list`) and the unit testbenches of its two state pipelines |
| `doc/` | interface specifications with the register maps, design descriptions, design review, protocol models, verification plans (the transport's files begin with `rdma_`) |
| `formal/` | protocol models and proofs |
| `syn/` | timing constraints and the layout configuration |
| `sw/include/` | register headers `ina_regs.h` and `ina_rdma_regs.h` |
| `tools/` | commands of the team's simulator, synthesis, router and equivalence checker, see `tools/README.rst` |

## Building and testing

The test command, which `.ci/run` calls, is

```
make lint elab test formal mutants coverage
```

`make lint` runs Verilator `-Wall` and slang on both designs with their bound
checkers. `make elab` reads both designs in synthesis and refuses latches,
combinational loops, undriven and multiply driven nets. `make test` runs the
unit testbenches (the fp32 cores and the transport's two state pipelines),
every top-level test of `dv/tests/top.list` in the simulator, as many at a
time as there are cores (`TEST_JOBS` sets another number), then checks the
ill-conditioned test's results against exact rational sums, and last the
transport's lists (`make test-rdma`). `make test SIM_MODE=verilator` runs the
same tests in Verilator. The build of the testbench with coverage took
6 minutes in the last run of `.ci/run`, on 8 cores shared with a layout run. `make formal` runs the engine's SymbiYosys proofs, `make mutants` the engine's mutant table and the rows of the transport's table whose units are listed in `dv/mutants/rdma_units.txt`, and
`make coverage` runs the whole list in Verilator and measures line, branch and
cover-point coverage. Outside CI, `make model` runs the Murphi protocol
models of both blocks, `make synth` and `make synth-rdma` synthesize the
engine and the transport for ASAP7 at 400 MHz, `make pnr` takes the units
through layout, `make place` places the whole engine and times it, and
`make gate` runs the netlist of `make synth` from X through the reset check
and two top-level tests.

## Measured results

The engine's simulation, protocol-model, synthesis, gate-level and placement
figures below were measured on the current RTL, the simulation and model
figures in a working copy, and the synthesis, gate-level and placement
figures in a fresh clone with an empty `HOME`.
The coverage, proof, mutant and CI figures are from one run of `.ci/run` on
the current RTL in a fresh clone with an empty `HOME`. Each layout row of `syn/README.rst` says
which RTL it was run on. Simulation figures come from
`make test` in the simulator at 400 MHz (2.5 ns cycles), from the named rows
of `dv/tests/top.list`, and the same rows run again in Verilator in
`make coverage`. Latency counts from the `tlast` handshake of
the completing contribution to the first result beat, with the result port
always ready.

| Requirement | Limit | Measured | Target |
|---|---|---|---|
| Lockstep allreduce at line rate, both lanes at 100%, 20,000 contributions | no lane `tready` deassertion, every result bit-exact | no deassertion and every result bit-exact in all 20 lockstep rows | `make test` |
| Latency, unloaded | 80 cycles | 37 or 38 cycles for each of 40 results (`latency`) | `make test` |
| Latency, both lanes saturated | 128 cycles | at most 54 cycles over 528 results of use case 1 traffic (`latency`), and at most 128 in the lockstep rows other than those in the known issues | `make test` |
| Ill-conditioned gradients, 60 binades, condition numbers up to 1e3 | 99% correctly rounded, all within 2 ulp | 99.98% of 33,280 elements, the rest 1 ulp off (`illcond`) | `make test` |
| Loss and retransmission on both lanes | every contribution applied once, every worker served, no early slot reuse | met in the six `loss*` rows and the nine `mix*` rows | `make test` |
| Clock | 400 MHz in ASAP7 | met in synthesis of the full design with 195 ps to spare before placement, after placement and clock tree synthesis of the whole design with 149 ps at the slow corner and every reset pin timed, and after layout at both corners in every unit, the egress from an earlier RTL (see `syn/README.rst` and the known issues) | `make synth`, `make place`, `make pnr` |
| Line and branch coverage | 90% each, every cover point | 99.8% of lines (451 of 452), 100% of branches (524), all 218 cover-point bins | `make coverage` |
| Proofs of the slot and window logic | two flows and four slots | the engine's nine jobs pass, every proof unbounded | `make formal` |
| Mutants | 30, at most two waived | 29 killed, one proved equivalent, none waived | `make mutants` |
| Protocol models | three workers, lossy links, five minutes a model | both models pass, the longest run 142 s | `make model` |
| Gate level | one top-level test on the synthesized netlist, every control output known after reset from X | every control output known in each of the 200 cycles after reset from X (`reset_x`), and `smoke` and `lockstep_two` bit-exact against the model | `make gate` |
| CI time | half an hour | 31 minutes for both blocks in a fresh clone with an empty `HOME`, with a layout run holding three of the eight cores for the last 13 minutes | `.ci/run` |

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
645,186 cells, 119,370 registers and 290 `fakeregfile_128x64` macros,
170,035 um2, with 195 ps of worst setup slack in the netlist timing (ideal
clocks, before placement). The worst path runs from the APB port into an
event counter, and the worst path between registers, with 227 ps, lies in
the commit unit. The pass choice, which was the worst path at the release,
now starts at registers in the ingress and the egress.

`make pnr` lays the units out one at a time, two of them at reduced sizes (see
`syn/README.rst`). On the current RTL and constraints, seven units pass every
check at 400 MHz: setup and hold at the slow and fast corners, recovery and
removal timed on every reset pin at both corners, every net routed, no DRC
violation, and the routed netlist proved equal to the RTL. The egress passed
the same checks on an earlier RTL, before reset pins were timed, and its
layout on the current RTL has not finished routing (see the known issues).

`make place` places the whole design at full size with all 290 macros, builds
its clock tree, repairs timing after it, and times it with propagated clocks
and wires estimated from the placement, with no routing. In one run it met
setup with 149 ps to spare at the slow corner and 885 ps at the fast one, and
hold with 40 ps and 0.1 ps. All 26,915 reset pins are timed, with at least
602 ps of recovery and 273 ps of removal slack (see `syn/README.rst`). The
worst setup path runs from a lane input through the hold repair's buffers,
and the worst between registers is the commit unit's slot read into the
sequence difference.

`make coverage` counts only passing tests and the RTL without its checkers,
with six exclusions, each with its reason in `dv/coverage/exclusions.txt`.
The one missed line is an event counter's saturation, which `make formal`
proves. `make formal` runs six unbounded proofs of the slot and window logic,
an unbounded proof of the counters' clear and saturation rule, the miter
proof of mutant m13 and a cover job, and for the transport one unbounded
proof that the receive unit claims a buffer entry only while one is free.
`make mutants` runs the 30 deliberate
test bugs of `dv/mutants/mutants.tsv` and the 30 of the transport's
`dv/mutants/rdma_mutants.tsv`, and `make model` checks the protocol models
of both blocks.

### Host transport

The transport's figures come from the tests of `dv/rdma/tests/top.list` in
the simulator (`make test`, two instances back to back or one instance
against a packet generator), with every test of both transport lists passing
in the simulator and in Verilator, and from synthesis of the whole
transport (`make synth-rdma`).

| Target | Limit | Measured | Target |
|---|---|---|---|
| Tx throughput, 64 KiB messages on 1 and on 8 QPs, reads answered after 200 cycles | 95% of cycles busy | 100.0% on both (`tx_rate`) | `make test` |
| Rx at line rate, 1,024-byte packets, writes answered after 200 cycles, 20,000 packets | no `tready` deassertion | none (`rx_rate_large`) | `make test` |
| Rx, 32-byte packets at one every four cycles, 20,000 packets | no `tready` deassertion | none (`rx_rate_small`) | `make test` |
| Small messages, 32 bytes on 64 QPs | one packet every 4 cycles | one every 3.69 cycles (`small_messages`) | `make test` |
| Post to first header beat, beyond the memory's time | 24 cycles | 16 (`latency`) | `make test` |
| Last write response to receive completion | 24 cycles | 6 on an idle block (`latency`) | `make test` |
| ACK `tlast` to send completion | 24 cycles | 4 (`latency`) | `make test` |
| Selective retransmission at 1% loss each way | at most 1.2 times the lost data packets, 85% of loss-free throughput | 13 sent again for 13 lost, 98.2% (`loss`) | `make test` |
| Reordering below the threshold | no retransmission | none for 93 and 85 reordered packets (`reorder`) | `make test` |
| Tail loss, last packet and last ACK | one expiry | one each (`tail_loss`) | `make test` |
| Clock | 400 MHz in ASAP7 | met in synthesis of the whole transport, +11.9 ps by the netlist timing and +77 ps by the layout estimate (385,788 cells, 89,474 registers, 57 macros) | `make synth-rdma` |
| Mutants | 30, at most two waived | 29 killed, one waived with its reason | `make mutants` |
| Protocol models | five minutes a model | five runs pass, the longest 121 s | `make model` |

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
- Egress layout: the egress passes every check only on the release's RTL,
  before it began to register its busy answers and before reset pins were
  timed, and with its steps after detailed routing run again for the
  supply-pin fix. On the current RTL two layouts were stopped in detailed
  routing, the second, on the current constraints, with 24,457 violations
  after its first round. After global routing it had all 2,605 reset pins
  timed, with recovery and removal met at both corners, but its worst setup
  slack at the slow corner was -319 ps, on inputs to the result store's write
  data that the hold repair had lengthened with delay buffers.
  `syn/README.rst` gives the figures.
- Mutant time limit: the transport's mutants m08 and m13 stall the `traffic`
  test, which then ends at the testbench's cycle watchdog. Run two at a time
  beside a layout run, that took 46 and 41 s, close to the 60 s wall-clock
  limit of each mutant run. In one run of `.ci/run` on a machine that a
  layout run shared, both ran out of time, which counts as no kill, and
  `make mutants` failed.
- CI time: the last run of `.ci/run` took 31 minutes, over the half-hour
  aim, with a layout run on three of the eight cores for its last 13 minutes.
- Paths between units: each unit is laid out alone, with 40% of the period
  for the logic outside each port. The full-size slot read of the commit unit
  and the datapath's read address to all of its macros are timed only in the
  whole design, because their layouts are at reduced sizes: by `make synth`
  with ideal clocks and no wires, and by `make place` with its clock tree and
  wires estimated from the placement, but no routing.
- Style left in the RTL: the re-send queue works out its next occupancy
  beside its shift queue instead of taking it from there, because a new
  output of the shared shift queue would have to be connected in every other
  unit that uses it. It does not change behaviour.
- The mutant rows m17 to m30 were drawn with a seed that was not recorded, so
  their draw cannot be repeated. The rows themselves are in the table.
- Transport, not yet built for its release: the SymbiYosys proofs of its
  window and bitmap rules, its line and branch coverage in `make coverage`,
  its layout and its gate-level run. `make formal`, `make coverage`,
  `make pnr` and `make gate` cover the engine only.
- Transport timing: synthesis meets 400 MHz with 11.9 ps to spare in the
  requester's send choice, and the transport has not been laid out, so its
  timing after placement is not known.
- Transport receive-completion latency under load: the 24-cycle figure from
  the last write response is met on an idle block (6 cycles), but with data
  arriving every cycle and write responses of 100 to 3,000 cycles
  (`place_slow_writes`) receive completions leave up to 86 cycles after it,
  because each pipeline operation makes at most one completion and data
  arrivals share the operation slots. No test fails on it.
- The references of the transport's two unit testbenches were written by the
  authors of the RTL they check, so they are not independent of it. The
  top-level benches are.
- The transport's pipeline model runs only three outside inputs for both
  pipelines together, and three PSNs per QP, so the window never fills there.
  The message model leaves out NAKs, region errors, MSNs and QP setup and
  reset (see the protocol models document).
- A flow number set up again with its old start sequence can take a delayed
  packet of the old job as new. The interface specification forbids that start
  sequence, and the block cannot detect it.
