# Top-level testbench build and test runs

TB_BUILD   := $(BUILD)/tb
TB_SV      := dv/tb/mel_tb_pkg.sv dv/tb/mel_tb_top.sv formal/handover/mel_ho_props.sv \
              formal/handover/mel_ho_bind.sv
TB_DEPS    := $(TB_SV) dv/tb/mel_lane_rx.svh dv/tb/mel_tb.vlt
TB_C       := $(wildcard dv/tb/*.c)
MODEL_C    := $(filter-out %_selftest.c,$(wildcard dv/model/*.c))
MODEL_H    := $(wildcard dv/model/*.h)
MODEL_LIB  := $(TB_BUILD)/model/libmel_model.a
GEN_C      := $(wildcard dv/gen/*.c)
GEN_BIN    := $(patsubst dv/gen/%.c,$(TB_BUILD)/gen/%,$(GEN_C))
TB_CFLAGS  := -O2 -std=gnu11 -Wall -Idv/model

# Random initial state needs --x-initial unique; the run then picks it with
# +verilator+rand+reset+2 and a fixed seed.
TB_VFLAGS  := --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
              --top-module mel_tb_top -Idv/tb -y rtl -y rtl/prim \
              -CFLAGS -I$(CURDIR)/dv/model $(VLT) dv/tb/mel_tb.vlt

# The 8 + 2 build with line and branch coverage, which runs the tests that
# do not need the full size
COV_BUILD  := $(BUILD)/cov
COV_SIM    := $(COV_BUILD)/sim/Vmel_tb_top
RUN_TESTS  := SMALL_SIM=$(COV_SIM) SMALL_WORK=$(COV_BUILD)/run dv/run_tests.sh $(TB_BUILD)

.PHONY: test test-full test-ci measure load-fine tb-full tb-small tb-cov tb-gen tb-model slip-check checker-test

tb-full: $(TB_BUILD)/full/Vmel_tb_top
tb-small: $(TB_BUILD)/small/Vmel_tb_top
tb-cov: $(COV_SIM)
tb-gen: $(GEN_BIN)
tb-model: $(MODEL_LIB)

# Reference model and checker
$(TB_BUILD)/model/%.o: dv/model/%.c $(MODEL_H)
	@mkdir -p $(@D)
	gcc $(TB_CFLAGS) -c $< -o $@

# Testbench queries of the model state
$(TB_BUILD)/model/%.o: dv/tb/%.c $(MODEL_H)
	@mkdir -p $(@D)
	gcc $(TB_CFLAGS) -c $< -o $@

$(MODEL_LIB): $(patsubst dv/model/%.c,$(TB_BUILD)/model/%.o,$(MODEL_C)) \
              $(patsubst dv/tb/%.c,$(TB_BUILD)/model/%.o,$(TB_C))
	rm -f $@
	ar rcs $@ $^

# Stimulus generators
$(TB_BUILD)/gen/%: dv/gen/%.c $(wildcard dv/gen/*.h) dv/model/mel_crc.h
	@mkdir -p $(@D)
	gcc $(TB_CFLAGS) -Idv/gen $< -o $@ -lm

# Simulations at full size and at 8 + 2. The generated makefile links the
# model library without depending on it, so the old binary is removed first
# to make a changed library always relink.
# The full-size model is compiled in eight units whatever JOBS is. With one
# unit per job, JOBS=2 leaves a 26 MB unit that gcc had not finished after 18
# CPU minutes, and the whole build waits for it.
# Its functions are split at 5000 statements instead of Verilator's 20000,
# because the unit holding the largest ones took gcc 15 CPU minutes.
# It is compiled at -O2 instead of Verilator's -Os. With the split this cost
# no more build CPU (about 1,900 s either way on a loaded machine), and a
# 50,000-tick load stimulus took 205 CPU s instead of 246 on an idle one,
# with an identical log.
$(TB_BUILD)/full/Vmel_tb_top: $(RTL_FILES) $(TB_DEPS) $(MODEL_LIB)
	rm -f $@
	verilator $(TB_VFLAGS) --output-groups 8 --output-split-cfuncs 5000 -MAKEFLAGS OPT_FAST=-O2 \
	  -Mdir $(@D) -GNUM_DC=64 -GNUM_SG=8 \
	  $(RTL_FILES) $(TB_SV) $(CURDIR)/$(MODEL_LIB)

$(TB_BUILD)/small/Vmel_tb_top: $(RTL_FILES) $(TB_DEPS) $(MODEL_LIB)
	rm -f $@
	verilator $(TB_VFLAGS) -Mdir $(@D) -GNUM_DC=8 -GNUM_SG=2 \
	  $(RTL_FILES) $(TB_SV) $(CURDIR)/$(MODEL_LIB)

$(COV_SIM): $(RTL_FILES) $(TB_DEPS) $(MODEL_LIB)
	@mkdir -p $(@D)
	rm -f $@
	verilator $(TB_VFLAGS) --coverage-line --coverage-user -Mdir $(@D) -GNUM_DC=8 -GNUM_SG=2 \
	  $(RTL_FILES) $(TB_SV) $(CURDIR)/$(MODEL_LIB)

# Slip detection with the command line codes, every slip and idle mix
slip-check:
	python3 dv/tb/mel_slip_check.py

# The checker against model streams with one word changed, scenario:change
CHECKER_TEST  := $(TB_BUILD)/model/mel_selftest
CHECKER_CASES := mode_off:mode_header mode_off:mode_before noepoch:extra_reason runs:extra_reason

$(CHECKER_TEST): dv/model/mel_selftest.c $(MODEL_C) $(MODEL_H)
	@mkdir -p $(@D)
	gcc $(TB_CFLAGS) -o $@ dv/model/mel_selftest.c $(MODEL_C)

checker-test: $(CHECKER_TEST)
	@status=0; \
	for item in $(CHECKER_CASES); do \
	  scenario=$${item%%:*}; stim=$(TB_BUILD)/model/$$scenario.stim; \
	  python3 dv/tb/mel_stim.py $$scenario 1 > $$stim && \
	  $(CHECKER_TEST) $$stim --corrupt $${item#*:} || status=1; \
	done; \
	$(MAKE) --no-print-directory -C dv/model release-gap BUILD=$(abspath $(TB_BUILD))/selftest || status=1; \
	exit $$status

# Every top-level test, each on its own build
test: slip-check checker-test tb-full tb-cov tb-gen
	$(RUN_TESTS)

# Only the full-size tests. make coverage runs the others.
test-full: slip-check checker-test tb-full tb-gen
	TEST_SIZES=full $(RUN_TESTS)

# The full-size tests of CI, which leave the long load runs to test-full
test-ci: slip-check checker-test tb-full tb-gen
	TEST_SET=ci TEST_SIZES=full $(RUN_TESTS)

# The stated load on one and on four lanes, outside CI
measure: tb-full tb-gen
	SEED_LIST=tests/cases/measure.txt TEST_SIZES=full dv/run_tests.sh $(TB_BUILD) '^measure_'

# The stated load with the fine-time correction on, pooled over eight runs,
# and the 200-switch run with offsets and FINE_EN changed at switches,
# outside CI because it would double the time of the full-size tests
load-fine: tb-full tb-gen
	SEED_LIST=tests/cases/load_fine.txt TEST_SIZES=full dv/run_tests.sh $(TB_BUILD) '^(fullload_fine|reconfig_fine)'
