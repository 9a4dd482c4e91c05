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
PNR_UNITS := mel_dc_buffer mel_strip_group mel_cmd_decoder mel_timebase \
             mel_config mel_reconfig mel_monitor mel_validation_table mel_event_builder \
             mel_output_framer
PNR_FLOW   = $(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
             PROJECT_ROOT=$(abspath .) UNIT=$(UNIT) WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-unit pnr-recheck pnr-units

# Every unit runs even after one fails, and the table covers them all
pnr:
	@status=0; \
	for u in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$u || status=1; \
	done; \
	syn/pnr_report.sh $(abspath $(BUILD))/pnr || status=1; \
	exit $$status

pnr-unit:
	@mkdir -p $(PNR_DIR)
	set -o pipefail; $(PNR_FLOW) 2>&1 | tee $(PNR_DIR)/flow.log
	syn/pnr_report.sh $(PNR_DIR) $(UNIT)

# Final checks again on a finished layout, after a change to final_checks.tcl
pnr-recheck:
	set -o pipefail; $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr/recheck.tcl) \
	  RUN_LOG_NAME_STEM=6_recheck 2>&1 | tee $(PNR_DIR)/recheck.log
	syn/pnr_report.sh $(PNR_DIR) $(UNIT)

pnr-units:
	@echo $(PNR_UNITS)

# Strip group and match core of the working tree against those of EQUIV_REF
# (outside CI), the strip group at its layout parameters and the match core
# at the DC buffer's and the strip group's depth. FAULT=1 plants the test
# fault in the copy of the working tree, and the check must then report
# unequal.
EQUIV_REF ?= 75e1294
EQUIV = syn/equiv/equiv.sh $(if $(filter 1,$(FAULT)),--fault)

.PHONY: equiv-strip-group equiv-match-buffer

equiv-strip-group:
	$(EQUIV) --unit strip-group $(EQUIV_REF) $(BUILD)/equiv

equiv-match-buffer:
	$(EQUIV) --unit match-buffer $(EQUIV_REF) $(BUILD)/equiv_match_buffer

include dv/unit/unit.mk
include formal/formal.mk
include dv/coverage.mk
include dv/sweep.mk

# Mutants, each planted in its own copy of the tree under build/mutants, or
# all of them in one copy behind a run-time selector (mutants-table).
# The copies keep modules apart, one C++ file each, so that ccache reuses
# every module that a mutant leaves alone. The table copy keeps them apart
# too: with its modules inlined, M168 survived corner_wrap, which kills it in
# this layout, and the cause was not found.
MUTANT_SIM    := $(TB_BUILD)/mutant/Vmel_tb_top
MUTANT_VFLAGS ?= -fno-inline --output-groups 0

.PHONY: mutants mutants-all mutants-table mutants-ci mutants-schemata-check tb-mutant
tb-mutant: $(MUTANT_SIM)

# The old binary is removed so that a changed model library always relinks
$(MUTANT_SIM): $(RTL_FILES) $(TB_DEPS) $(MODEL_LIB)
	rm -f $@
	verilator $(TB_VFLAGS) $(MUTANT_VFLAGS) -Mdir $(@D) -GNUM_DC=8 -GNUM_SG=2 \
	  $(RTL_FILES) $(TB_SV) $(CURDIR)/$(MODEL_LIB)

mutants:
	dv/mutants/run.sh --subset

mutants-all:
	dv/mutants/run.sh

mutants-table:
	dv/mutants/run.sh --schemata

# The whole table as CI runs it, where the proofs marked outside in
# dv/mutants/proofs.txt are left to mutants-table
mutants-ci:
	dv/mutants/run.sh --schemata --ci

# Outside CI: the table copy with the selector fixed to a row against that
# row's own copy, in Yosys, for every row, and for the modules that
# schemata.py lists at the parameters of each of their instances
mutants-schemata-check:
	python3 dv/mutants/schemata.py --check $(BUILD)/mutants/check $(if $(ROWS),--only $(ROWS))
