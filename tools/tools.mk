# Commands of the team's simulator, synthesis, router and equivalence checker.
# The project Makefile includes this file and never names these tools itself.

# Simulator: compiles and runs in one call, exits non-zero on $error or a
# failed assertion.
SIM_CMD ?= poppy sim --threads 1
SIM_TOP ?= --top
SIM_SEED ?= --seed
# Start the design under test from a random state drawn from the seed
SIM_RANDOM_INIT ?= --two-state=random:@SEED@ --two-state-module @MODULE@

# Elaboration check of the whole design: no latch, loop, undriven or multiply
# driven net. The macro model is read as a trusted black box.
ELAB_CMD = gatesyn lint --top ina_top --rules chip --no-latches \
  --blackbox fakeregfile_128x64 --ours rtl/macros/fakeregfile_128x64.sv \
  -f rtl/ina.f

# The same check of the host transport
ELAB_RDMA_CMD = gatesyn lint --top ina_rdma_top --rules chip --no-latches \
  --blackbox fakeregfile_128x64 --ours rtl/macros/fakeregfile_128x64.sv \
  -f rtl/rdma.f

# Synthesis of one top at the slow corner, with its report check. Arguments:
# top, file list, constraints and the build folder.
SYNTH_CMD ?= tools/synth.sh

# Synthesis, layout under the stock flow and equivalence check of each unit.
# Arguments: the build folder and the units.
PNR_CMD ?= tools/pnr.sh

# Synthesis, placement and clock tree of one top, with no routing, and its
# timing at both corners. Arguments: the build folder and the top.
# PLACE_TIMEOUT limits the run in seconds (10,800).
PLACE_CMD ?= tools/place.sh

.PHONY: check-tools
check-tools:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Gate-level runs of a synthesized netlist from X: the start-from-X reset check
# and the tests of a list. Arguments: netlist, RTL file list, test list and the
# build folder. GATE_X_CYCLES sets the length of the reset check (200 cycles)
# and GATE_TIMEOUT the wall-clock limit of each run (3,600 s).
GATE_CMD ?= tools/gate.sh
