# Unit testbenches: build under build/unit and run every test on fixed seeds
#
# Standalone use from the repository root: make -f dv/unit/unit.mk unit-test

SHELL := /bin/bash
JOBS ?= 2
UNIT_BUILD ?= build/unit
UNIT_MAKEFILE := $(firstword $(MAKEFILE_LIST))
UNIT_CXX_MK := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))unit_cxx.mk)

UNIT_MB_DIR := dv/unit/match_buffer
UNIT_MB_SV := rtl/mel_pkg.sv $(UNIT_MB_DIR)/mel_match_buffer_tb_pkg.sv \
              $(UNIT_MB_DIR)/mel_match_buffer_tb.sv
UNIT_MB_DEPS := $(UNIT_MB_SV) rtl/mel_match_buffer.sv $(wildcard rtl/prim/*.sv)

# Random initial state needs --x-initial unique; each run then picks it with
# +verilator+rand+reset+2 and its own seed.
UNIT_VFLAGS := --main --exe --timing --assert --x-assign unique --x-initial unique \
               -y rtl -y rtl/prim -Idv/unit rtl/lint/verilator.vlt

# Compiler cache for the C++ of every build, in the build folder unless the
# caller names another
ifneq ($(shell command -v ccache),)
OBJCACHE ?= ccache
CCACHE_DIR ?= $(abspath $(UNIT_BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR
endif

# Configurations: depth and payload of each source that uses the core
UNIT_MB_CONFIGS := d4 d32 d64
UNIT_MB_GEN_d4 := -GDEPTH=4 -GSTRIP_PAYLOAD=0
UNIT_MB_GEN_d32 := -GDEPTH=32 -GSTRIP_PAYLOAD=0
UNIT_MB_GEN_d64 := -GDEPTH=64 -GSTRIP_PAYLOAD=1

UNIT_MB_BINS := $(foreach c,$(UNIT_MB_CONFIGS),$(UNIT_BUILD)/mb_$(c)/Vmel_match_buffer_tb)

# Tests as config:test:seed:cycles
UNIT_TESTS := \
  d4:edges:11:0 d4:full:12:0 d4:credit:13:0 d4:release:14:0 d4:reset:15:0 d4:far:16:0 d4:far_alias:17:0 \
  d4:far_reuse:18:0 d4:random:101:24000 d4:random:102:24000 \
  d32:edges:21:0 d32:full:22:0 d32:credit:23:0 d32:release:24:0 d32:reset:25:0 d32:far:26:0 d32:far_alias:27:0 \
  d32:far_reuse:28:0 d32:random:201:24000 d32:random:202:24000 \
  d64:edges:31:0 d64:full:32:0 d64:credit:33:0 d64:release:34:0 d64:reset:35:0 d64:far:36:0 d64:far_alias:37:0 \
  d64:far_reuse:38:0 d64:random:301:24000 d64:random:302:24000

# Hot-pixel input stage of the double-column buffer
UNIT_HOT_DIR := dv/unit/hot_pixels
UNIT_HOT_SV := rtl/mel_pkg.sv $(UNIT_HOT_DIR)/mel_dc_buffer_hot_tb.sv
UNIT_HOT_DEPS := $(UNIT_HOT_SV) dv/unit/mel_dc_buffer_bench.svh $(wildcard rtl/*.sv) \
                 $(wildcard rtl/prim/*.sv)
UNIT_HOT_BIN := $(UNIT_BUILD)/hot/Vmel_dc_buffer_hot_tb

# Tests as test:seed:cycles
UNIT_HOT_TESTS := directed:1:0 random:41:30000 random:42:30000 random:43:30000 random:44:30000

# Fine time and region offsets of the double-column buffer
UNIT_FINE_DIR := dv/unit/fine_time
UNIT_FINE_SV := rtl/mel_pkg.sv $(UNIT_FINE_DIR)/mel_dc_buffer_fine_tb.sv
UNIT_FINE_DEPS := $(UNIT_FINE_SV) dv/unit/mel_dc_buffer_bench.svh $(wildcard rtl/*.sv) \
                  $(wildcard rtl/prim/*.sv)
UNIT_FINE_BIN := $(UNIT_BUILD)/fine/Vmel_dc_buffer_fine_tb

# Tests as test:seed:cycles
UNIT_FINE_TESTS := directed:1:0 random:51:30000 random:52:30000

UNIT_BINS := $(UNIT_MB_BINS) $(UNIT_HOT_BIN) $(UNIT_FINE_BIN)

.PHONY: unit-build unit-binaries unit-test

# Verilator writes the C++ and its makefile, and a sub-make compiles them in
# the job slots of this make. The arguments are the top module, its options
# and its sources.
define unit_build
	@mkdir -p $(@D)
	verilator $(UNIT_VFLAGS) --top-module $(1) $(2) -Mdir $(@D) $(3) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }
	+$(MAKE) --no-print-directory -C $(@D) -f V$(1).mk -f $(UNIT_CXX_MK) >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }
endef

# Every build shares $(JOBS) job slots, whether or not make was given -j
unit-build:
	@$(MAKE) --no-print-directory -f $(UNIT_MAKEFILE) -j $(JOBS) unit-binaries

unit-binaries: $(UNIT_BINS)

$(UNIT_BUILD)/mb_%/Vmel_match_buffer_tb: $(UNIT_MB_DEPS) $(UNIT_CXX_MK)
	$(call unit_build,mel_match_buffer_tb,$(UNIT_MB_GEN_$*),$(UNIT_MB_SV))

$(UNIT_HOT_BIN): $(UNIT_HOT_DEPS) $(UNIT_CXX_MK)
	$(call unit_build,mel_dc_buffer_hot_tb,,$(UNIT_HOT_SV))

$(UNIT_FINE_BIN): $(UNIT_FINE_DEPS) $(UNIT_CXX_MK)
	$(call unit_build,mel_dc_buffer_fine_tb,,$(UNIT_FINE_SV))

# Runs go $(JOBS) at a time. Each writes its result line to a file of its
# own, and the lines are printed in the order of the lists.
unit-test: unit-build
	@mkdir -p $(UNIT_BUILD)/logs; \
	results=$$(mktemp -d); \
	trap 'rm -rf "$$results"' EXIT; \
	count=0; \
	run() { \
	  local name=$$1 log=$$2; shift 2; \
	  if timeout 300 "$$@" > $$log 2>&1 && grep -q '^RESULT PASS' $$log; then \
	    echo "PASS $$name"; \
	  else \
	    echo "FAIL $$name ($$log)"; \
	  fi; \
	}; \
	slot() { \
	  count=$$((count + 1)); \
	  while [ $$(jobs -rp | wc -l) -ge $(JOBS) ]; do wait -n; done; \
	}; \
	for t in $(UNIT_TESTS); do \
	  set -- $$(echo $$t | tr ':' ' '); \
	  log=$(UNIT_BUILD)/logs/mb_$$1_$$2_$$3.log; \
	  slot; \
	  run "mb_$$1 $$2 seed $$3" $$log $(UNIT_BUILD)/mb_$$1/Vmel_match_buffer_tb +test=$$2 +seed=$$3 \
	    +cycles=$$4 +verilator+rand+reset+2 +verilator+seed+$$3 > $$results/$$count & \
	done; \
	for t in $(UNIT_HOT_TESTS); do \
	  set -- $$(echo $$t | tr ':' ' '); \
	  log=$(UNIT_BUILD)/logs/hot_$$1_$$2.log; \
	  slot; \
	  run "hot $$1 seed $$2" $$log $(UNIT_HOT_BIN) +test=$$1 +seed=$$2 +cycles=$$3 \
	    +verilator+rand+reset+2 +verilator+seed+$$2 > $$results/$$count & \
	done; \
	for t in $(UNIT_FINE_TESTS); do \
	  set -- $$(echo $$t | tr ':' ' '); \
	  log=$(UNIT_BUILD)/logs/fine_$$1_$$2.log; \
	  slot; \
	  run "fine $$1 seed $$2" $$log $(UNIT_FINE_BIN) +test=$$1 +seed=$$2 +cycles=$$3 \
	    +verilator+rand+reset+2 +verilator+seed+$$2 > $$results/$$count & \
	done; \
	wait; \
	pass=0; \
	for n in $$(seq 1 $$count); do \
	  line=$$(cat $$results/$$n 2> /dev/null); \
	  echo "$${line:-FAIL run $$n left no result}"; \
	  [[ $$line == PASS* ]] && pass=$$((pass + 1)); \
	done; \
	echo "$$pass passed, $$((count - pass)) failed"; \
	test $$pass -eq $$count
