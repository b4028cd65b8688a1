# Elgon-INA build and test targets
include tools/tools.mk

BUILD ?= build
SIM_MODE ?= sim
export SIM_CMD SIM_TOP SIM_SEED SIM_MODE SIM_RANDOM_INIT

RTL_F := rtl/ina.f
SIM_F := rtl/ina_sim.f
TOP := ina_top

# Host transport, a top of its own
RDMA_RTL_F := rtl/rdma.f
RDMA_SIM_F := rtl/rdma_sim.f
RDMA_TOP := ina_rdma_top
RDMA_KNOWN := dv/rdma/tests/known_failing.list

.PHONY: all lint test test-unit test-top test-rdma elab coverage model formal mutants synth synth-rdma pnr place clean

all: lint test elab

lint:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(RTL_F) -f $(SIM_F)
	slang --top $(TOP) -Wextra -f $(RTL_F) -f $(SIM_F)
	verilator --lint-only -Wall --top-module $(RDMA_TOP) rtl/lint.vlt -f $(RDMA_RTL_F) -f $(RDMA_SIM_F)
	slang --top $(RDMA_TOP) -Wextra -f $(RDMA_RTL_F) -f $(RDMA_SIM_F)

test: test-unit test-top test-rdma

test-unit:
	mkdir -p $(BUILD)/unit
	$(SIM_CMD) -f dv/unit/fp32/tb_fp32.f dv/model/ina_fp32_dpi.c $(SIM_TOP) tb_fp32 $(SIM_SEED) 1 +seed=1 \
	  > $(BUILD)/unit/fp32.log 2>&1 || (tail -20 $(BUILD)/unit/fp32.log; exit 1)
	tail -1 $(BUILD)/unit/fp32.log
	TB_FILES="-f dv/rdma/unit/responder/tb_responder.f" TB_TOP=tb_responder TB_DUT=ina_rdma_responder \
	  KNOWN_LIST=$(RDMA_KNOWN) dv/run_tests.sh dv/rdma/unit/responder/tests.list $(BUILD)/unit/responder
	TB_FILES="-f dv/rdma/unit/requester/tb_requester.f" TB_TOP=tb_requester TB_DUT=ina_rdma_requester \
	  KNOWN_LIST=$(RDMA_KNOWN) dv/run_tests.sh dv/rdma/unit/requester/tests.list $(BUILD)/unit/requester

test-top:
	dv/run_tests.sh dv/tests/top.list $(BUILD)/top
	python3 dv/scripts/exact_check.py $(BUILD)/top/illcond.dump

# The transport's tests: two instances back to back, then one against a
# scripted peer
test-rdma:
	TB_FILES="-f dv/rdma/tb/ina_rdma_tb.f" TB_TOP=tb TB_DUT=ina_rdma_top \
	  KNOWN_LIST=$(RDMA_KNOWN) dv/run_tests.sh dv/rdma/tests/top.list $(BUILD)/rdma
	TB_FILES="-f dv/rdma/tb/ina_rdma_tb_peer.f" TB_TOP=tb_peer TB_DUT=ina_rdma_top \
	  KNOWN_LIST=$(RDMA_KNOWN) dv/run_tests.sh dv/rdma/tests/peer.list $(BUILD)/rdma_peer

elab:
	mkdir -p $(BUILD)/elab
	$(ELAB_CMD) > $(BUILD)/elab/elab.log 2>&1 || (cat $(BUILD)/elab/elab.log; exit 1)
	cat $(BUILD)/elab/elab.log
	$(ELAB_RDMA_CMD) > $(BUILD)/elab/elab_rdma.log 2>&1 || (cat $(BUILD)/elab/elab_rdma.log; exit 1)
	cat $(BUILD)/elab/elab_rdma.log

coverage:
	dv/coverage/run.sh $(BUILD)/coverage dv/tests/top.list

model:
	formal/murphi/run_models.sh $(BUILD)/murphi

formal:
	formal/sby/run_proofs.sh $(BUILD)/formal

# The transport's rows run unit by unit, once a unit's own tests pass
mutants:
	BUILD=$(BUILD) dv/mutants/run.sh
	BUILD=$(BUILD) dv/mutants/run.sh -b rdma -U dv/mutants/rdma_units.txt

synth:
	$(SYNTH_CMD) $(TOP) $(RTL_F) syn/ina_top.sdc $(BUILD)/synth

synth-rdma:
	$(SYNTH_CMD) $(RDMA_TOP) $(RDMA_RTL_F) syn/ina_top.sdc $(BUILD)/synth

# Layout unit by unit, outside CI. Sizes and floorplans are in syn/config.mk.
PNR_UNITS ?= ina_fp32_add ina_fp32_twosum ina_ctrl ina_sched ina_ingress ina_commit \
  ina_datapath ina_egress

pnr:
	$(PNR_CMD) $(BUILD)/pnr $(PNR_UNITS)

# Placement of the whole top with all its macros, timed at both corners with
# placement parasitics, outside CI. UNIT names a unit instead, at full size.
UNIT ?= $(TOP)

place:
	$(PLACE_CMD) $(BUILD)/place $(UNIT)

# Gate-level runs of the netlist of make synth, outside CI
GATE_NETLIST ?= $(BUILD)/synth/$(TOP)/$(TOP).v
GATE_LIST ?= dv/tests/gate.list

.PHONY: gate
gate:
	$(GATE_CMD) $(GATE_NETLIST) $(RTL_F) $(GATE_LIST) $(BUILD)/gate

clean:
	rm -rf $(BUILD)
