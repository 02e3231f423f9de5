# A unit run names one unit module here and leaves every other setting alone.
export DESIGN_NAME ?= ok_ofdm_rx
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(SYN_DIR)/..)
RTL_FILELIST ?= $(REPO_DIR)/rtl/ok_ofdm_rx.f

# sources
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES := $(shell $(SYN_DIR)/filelist.sh $(RTL_FILELIST))
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# synthesis
export SYNTH_ARGS = -noabc

# A unit taken as top keeps its interface ports, which slang flattens into one
# port per modport member (cfg.soft_reset).
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports

# The sine and twiddle tables are read-only arrays of up to 1,024 x 15 bits
# that map to gates. The limit is raised past them, and the synthesis summary
# still fails on any writable array above 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 16384

# sram macros
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_NAMES = $(basename $(notdir $(wildcard $(SRAM_DIR)/lef/RM_IHPSG13_*.lef)))

export ADDITIONAL_LEFS = $(foreach name,$(SRAM_NAMES),$(SRAM_DIR)/lef/$(name).lef)
export ADDITIONAL_GDS = $(foreach name,$(SRAM_NAMES),$(SRAM_DIR)/gds/$(name).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach name,$(SRAM_NAMES),$(SRAM_DIR)/lib/$(name)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach name,$(SRAM_NAMES),$(SRAM_DIR)/lib/$(name)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach name,$(SRAM_NAMES),$(SRAM_DIR)/lib/$(name)_fast_1p32V_m55C.lib)

# The slang front end black-boxes only the cells of ADDITIONAL_LIBS, so the
# macros are named there as well as in the corner lists.
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

# corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# floorplan
# A unit run sizes its own die from its synthesis area in UNIT_FLOORPLAN.
ifneq ($(UNIT_FLOORPLAN),)
-include $(UNIT_FLOORPLAN)
endif
# The block core follows the same rule as a unit core, from the standard-cell
# area of the whole-design synthesis and the macros of make elab.
export DIE_AREA ?= 0 0 7440 7440
export CORE_AREA ?= 20 20 7420 7420
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(SYN_DIR)/pdn.tcl
export PLACE_DENSITY ?= 0.60

# The floorplan removes the synthesis buffers instead of repairing timing.
# Before placement no net has a buffer tree, so the repair works on misses of
# hundreds of ns that placement removes anyway (ok_fft: -328 to -324 ns after
# 684 moves in 29 minutes). Placement buffers the netlist again.
export REMOVE_ABC_BUFFERS = 1
