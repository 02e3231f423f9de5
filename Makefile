# Okotoks-OFDM receiver: lint, test and elaboration targets

TOP := ok_ofdm_rx
RTL_F := rtl/ok_ofdm_rx.f
SIM_F := rtl/ok_ofdm_rx_sim.f
BUILD ?= build
PYTHON ?= python3
JOBS ?= 4
TESTS ?=

SV_FILES := $(shell find rtl dv -name '*.sv' -not -path '*/build/*' 2>/dev/null)

.PHONY: all lint lint-verilator lint-slang lint-format test elab clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) -F $(RTL_F)
	verilator --lint-only -Wall --top-module $(TOP) -F $(SIM_F)

lint-slang:
	slang --quiet --top $(TOP) -F $(RTL_F)
	slang --quiet --top $(TOP) -F $(SIM_F)

lint-format:
	verible-verilog-format --inplace --verify $(SV_FILES)

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/tests -j $(JOBS) $(TESTS)

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

clean:
	rm -rf $(BUILD)

.PHONY: mutants mutants-all
mutants:
	$(PYTHON) dv/mutants/run.py -j $(JOBS)

mutants-all:
	$(PYTHON) dv/mutants/run.py --all -j $(JOBS)

.PHONY: test-extended
test-extended:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/tests -j $(JOBS) --extended $(TESTS)

.PHONY: formal coverage mutant-proofs
formal:
	$(PYTHON) dv/formal/run.py -j $(JOBS)

coverage:
	$(PYTHON) dv/coverage/run.py -j $(JOBS)

mutant-proofs:
	$(PYTHON) dv/mutants/prove.py M30

# implementation in the IHP SG13G2 reference flow, outside CI
SYN_WORK := $(abspath $(BUILD))/syn
NUM_CORES ?= 2
FLOW := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(SYN_WORK) NUM_CORES=$(NUM_CORES)

.PHONY: synth pnr
synth:
	TMPDIR=/tmp $(FLOW) synth-report
	$(PYTHON) syn/summary.py $(SYN_WORK)

pnr:
	TMPDIR=/tmp $(FLOW) finish
