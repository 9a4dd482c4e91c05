# Melodica-ROC build and test entry points

SHELL      := /bin/bash
BUILD      := build
RTL_F      := rtl/mel.f
VLT        := rtl/lint/verilator.vlt
RTL_FILES  := $(shell cat $(RTL_F))
SMALL_DEFS := -GNUM_DC=8 -GNUM_SG=2
JOBS       ?= 2
export JOBS

.PHONY: all lint lint-full lint-small elab test check ci help

all: lint elab test

help:
	@echo "lint  Verilator -Wall and slang on the full and the 8 + 2 build"
	@echo "elab  Yosys read_slang elaboration checks on both builds"
	@echo "test  self-checking unit and top-level tests"
	@echo "synth  synthesis and slow-corner timing of the 8 + 2 build and the full-size units"
	@echo "gls  reset from X on the 8 + 2 netlist in Icarus"
	@echo "gls-test  top-level tests and configuration flips on the 2 + 1 netlist"

# Lint
lint: lint-full lint-small

lint-full:
	verilator --lint-only -Wall --top-module mel_top $(VLT) $(RTL_FILES)
	slang --top mel_top -Werror $(RTL_FILES)

lint-small:
	verilator --lint-only -Wall --top-module mel_top $(SMALL_DEFS) $(VLT) $(RTL_FILES)
	slang --top mel_top -Werror $(SMALL_DEFS) $(RTL_FILES)

# Elaboration checks
elab:
	@mkdir -p $(BUILD)/elab
	syn/elab_check.sh full $(BUILD)/elab $(RTL_FILES)
	syn/elab_check.sh small $(BUILD)/elab $(RTL_FILES)

include dv/tests.mk
include syn/syn.mk

check: lint elab test

# Everything CI runs, stage by stage, with one summary at the end
ci:
	dv/ci.sh

# Place and route of one unit at the 8 + 2 size (outside CI)
FLOW_HOME ?= /opt/orfs/flow
UNIT      ?= mel_dc_buffer
PNR_CORES ?= $(shell nproc)
PNR_DIR    = $(abspath $(BUILD))/pnr/$(UNIT)
PNR_UNITS := mel_dc_buffer mel_strip_group mel_cmd_decoder mel_timebase mel_config \
             mel_reconfig mel_monitor mel_validation_table mel_event_builder mel_output_framer

.PHONY: pnr pnr-unit
pnr:
	@for u in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-unit UNIT=$$u || exit 1; done

pnr-unit:
	@mkdir -p $(PNR_DIR)
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	  PROJECT_ROOT=$(abspath .) UNIT=$(UNIT) WORK_HOME=$(PNR_DIR) \
	  NUM_CORES=$(PNR_CORES) 2>&1 | tee $(PNR_DIR)/flow.log
	syn/pnr_report.sh $(PNR_DIR) $(UNIT)

include dv/unit/unit.mk
include formal/formal.mk
include dv/coverage.mk

# Mutants, each planted in its own copy of the tree under build/mutants.
# The copies keep modules apart, one C++ file each, so that ccache reuses
# every module that a mutant leaves alone.
MUTANT_SIM := $(TB_BUILD)/mutant/Vmel_tb_top

.PHONY: mutants mutants-all tb-mutant
tb-mutant: $(MUTANT_SIM)

# The old binary is removed so that a changed model library always relinks
$(MUTANT_SIM): $(RTL_FILES) $(TB_DEPS) $(MODEL_LIB)
	rm -f $@
	verilator $(TB_VFLAGS) -fno-inline --output-groups 0 -Mdir $(@D) -GNUM_DC=8 -GNUM_SG=2 \
	  $(RTL_FILES) $(TB_SV) $(CURDIR)/$(MODEL_LIB)

mutants:
	dv/mutants/run.sh --subset

mutants-all:
	dv/mutants/run.sh
