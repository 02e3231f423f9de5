# Okotoks-OFDM receiver: lint, test and elaboration targets

TOP := ok_ofdm_rx
RTL_F := rtl/ok_ofdm_rx.f
SIM_F := rtl/ok_ofdm_rx_sim.f
BUILD ?= build
PYTHON ?= python3
JOBS ?= 4
TESTS ?=
COVERAGE ?=

SV_FILES := $(shell find rtl dv -name '*.sv' -not -path '*/build/*' 2>/dev/null)

# every compile in Verilator's generated makefiles goes through OBJCACHE, and each build
# compiles the same runtime library, so a compiler cache saves about half of a small bench's build
OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
export OBJCACHE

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
	$(PYTHON) dv/run_tests.py --build $(BUILD)/tests -j $(JOBS) $(if $(COVERAGE),--coverage) $(TESTS)

elab:
	mkdir -p $(BUILD)/elab
	ELAB_DIR=$(BUILD)/elab TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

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

# reports on the data of make test COVERAGE=1, or runs the suite with coverage when there is none
coverage:
	$(PYTHON) dv/coverage/run.py --build $(BUILD)/tests -j $(JOBS) $(TESTS)

mutant-proofs:
	$(PYTHON) dv/mutants/prove.py M29 M30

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

# one unit as top, from the same config and constraints, in its own work folder
UNIT ?= ok_packer
UNITS := ok_packer ok_demap ok_regs ok_frontend ok_detect ok_cfo_coarse ok_pilot ok_eq \
	ok_framer ok_chest ok_fft ok_timing
UNIT_WORK = $(abspath $(BUILD))/syn_units/$(UNIT)
UNIT_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(UNIT_WORK) NUM_CORES=$(NUM_CORES) DESIGN_NAME=$(UNIT) \
	UNIT_FLOORPLAN=$(UNIT_WORK)/floorplan.mk
UNIT_RESULTS = $(UNIT_WORK)/results/ihp-sg13g2/$(UNIT)/base

.PHONY: synth-unit place-unit synth-units place-units gates-unit gates-units
# generic gates in Yosys alone, a quick area figure without the flow's buffers
gates-unit:
	mkdir -p $(UNIT_WORK)
	TMPDIR=/tmp UNIT=$(UNIT) GATES_REPORT=$(UNIT_WORK)/gates.txt \
		yosys -q -l $(UNIT_WORK)/gates.log -c syn/gates.tcl
	$(PYTHON) syn/gates.py $(UNIT_WORK)/gates.txt $(UNIT)

gates-units:
	for unit in $(UNITS); do $(MAKE) gates-unit UNIT=$$unit || exit 1; done

synth-unit:
	mkdir -p $(UNIT_WORK)
	TMPDIR=/tmp $(UNIT_FLOW) synth
	TMPDIR=/tmp UNIT=$(UNIT) MULTIPLIER_RTLIL=$(UNIT_WORK)/multipliers.il \
		yosys -q -l $(UNIT_WORK)/multipliers.log -c syn/multipliers.tcl
	TMPDIR=/tmp TIMING_ODB=1_synth.odb TIMING_SDC=1_synth.sdc TIMING_STAGE=synthesis \
		TIMING_REPORT=$(UNIT_WORK)/timing_synthesis.txt \
		$(UNIT_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing_synthesis
	$(PYTHON) syn/summary.py $(UNIT_WORK) $(UNIT)
	$(PYTHON) syn/floorplan.py $(UNIT_WORK) $(UNIT) > $(UNIT_WORK)/floorplan.mk

place-unit:
	test -f $(UNIT_WORK)/floorplan.mk || $(MAKE) synth-unit UNIT=$(UNIT)
	$(UNIT_FLOW) clean_floorplan clean_place
	TMPDIR=/tmp $(UNIT_FLOW) place
	TMPDIR=/tmp TIMING_ODB=3_place.odb TIMING_SDC=3_place.sdc TIMING_STAGE=placement \
		TIMING_REPORT=$(UNIT_WORK)/timing_placement.txt \
		$(UNIT_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing_placement
	$(PYTHON) syn/summary.py $(UNIT_WORK) $(UNIT) placement

# placed units timed as one design, every output joined to the inputs of its name
JOINED ?= ok_regs ok_detect ok_frontend
JOINED_REPORT = $(abspath $(BUILD))/syn_units/joined.txt
SLOW_LIBS = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
	$(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib)

.PHONY: time-joined
time-joined:
	rm -f $(JOINED_REPORT)
	JOINED_UNITS="$(JOINED)" JOINED_WORK=$(abspath $(BUILD))/syn_units JOINED_REPORT=$(JOINED_REPORT) \
		JOINED_SDC=$(CURDIR)/syn/constraints.sdc JOINED_LIBS="$(SLOW_LIBS)" \
		sta -no_init -exit syn/joined.tcl
	test -s $(JOINED_REPORT)
	tail -n +2 $(JOINED_REPORT) | sort -g -k 3 | head -20

synth-units:
	for unit in $(UNITS); do $(MAKE) synth-unit UNIT=$$unit || exit 1; done

place-units:
	for unit in $(UNITS); do $(MAKE) place-unit UNIT=$$unit || exit 1; done
