# Unit testbenches: build under build/unit and run every test on fixed seeds
#
# Standalone use from the repository root: make -f dv/unit/unit.mk unit-test

UNIT_BUILD ?= build/unit
UNIT_MB_DIR := dv/unit/match_buffer
UNIT_MB_SV := rtl/mel_pkg.sv $(UNIT_MB_DIR)/mel_match_buffer_tb_pkg.sv \
              $(UNIT_MB_DIR)/mel_match_buffer_tb.sv
UNIT_MB_DEPS := $(UNIT_MB_SV) rtl/mel_match_buffer.sv $(wildcard rtl/prim/*.sv)

# Random initial state needs --x-initial unique; each run then picks it with
# +verilator+rand+reset+2 and its own seed.
UNIT_VFLAGS := --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
               --top-module mel_match_buffer_tb -y rtl -y rtl/prim -Idv/unit \
               -CFLAGS -O1 rtl/lint/verilator.vlt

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
UNIT_HOT_VFLAGS := $(filter-out --top-module mel_match_buffer_tb,$(UNIT_VFLAGS)) \
                   --top-module mel_dc_buffer_hot_tb

# Tests as test:seed:cycles
UNIT_HOT_TESTS := directed:1:0 random:41:30000 random:42:30000 random:43:30000 random:44:30000

# Fine time and region offsets of the double-column buffer
UNIT_FINE_DIR := dv/unit/fine_time
UNIT_FINE_SV := rtl/mel_pkg.sv $(UNIT_FINE_DIR)/mel_dc_buffer_fine_tb.sv
UNIT_FINE_DEPS := $(UNIT_FINE_SV) dv/unit/mel_dc_buffer_bench.svh $(wildcard rtl/*.sv) \
                  $(wildcard rtl/prim/*.sv)
UNIT_FINE_BIN := $(UNIT_BUILD)/fine/Vmel_dc_buffer_fine_tb
UNIT_FINE_VFLAGS := $(filter-out --top-module mel_match_buffer_tb,$(UNIT_VFLAGS)) \
                    --top-module mel_dc_buffer_fine_tb

# Tests as test:seed:cycles
UNIT_FINE_TESTS := directed:1:0 random:51:30000 random:52:30000

.PHONY: unit-build unit-test

unit-build: $(UNIT_MB_BINS) $(UNIT_HOT_BIN) $(UNIT_FINE_BIN)

$(UNIT_BUILD)/mb_%/Vmel_match_buffer_tb: $(UNIT_MB_DEPS)
	@mkdir -p $(@D)
	verilator $(UNIT_VFLAGS) $(UNIT_MB_GEN_$*) -Mdir $(@D) $(UNIT_MB_SV) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

unit-test: $(UNIT_MB_BINS) $(UNIT_HOT_BIN) $(UNIT_FINE_BIN)
	@mkdir -p $(UNIT_BUILD)/logs; \
	pass=0; fail=0; \
	for t in $(UNIT_TESTS); do \
	  set -- $$(echo $$t | tr ':' ' '); \
	  log=$(UNIT_BUILD)/logs/mb_$$1_$$2_$$3.log; \
	  if timeout 300 $(UNIT_BUILD)/mb_$$1/Vmel_match_buffer_tb +test=$$2 +seed=$$3 \
	       +cycles=$$4 +verilator+rand+reset+2 +verilator+seed+$$3 > $$log 2>&1 \
	     && grep -q '^RESULT PASS' $$log; then \
	    echo "PASS mb_$$1 $$2 seed $$3"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL mb_$$1 $$2 seed $$3 ($$log)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	for t in $(UNIT_HOT_TESTS); do \
	  set -- $$(echo $$t | tr ':' ' '); \
	  log=$(UNIT_BUILD)/logs/hot_$$1_$$2.log; \
	  if timeout 300 $(UNIT_HOT_BIN) +test=$$1 +seed=$$2 +cycles=$$3 \
	       +verilator+rand+reset+2 +verilator+seed+$$2 > $$log 2>&1 \
	     && grep -q '^RESULT PASS' $$log; then \
	    echo "PASS hot $$1 seed $$2"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL hot $$1 seed $$2 ($$log)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	for t in $(UNIT_FINE_TESTS); do \
	  set -- $$(echo $$t | tr ':' ' '); \
	  log=$(UNIT_BUILD)/logs/fine_$$1_$$2.log; \
	  if timeout 300 $(UNIT_FINE_BIN) +test=$$1 +seed=$$2 +cycles=$$3 \
	       +verilator+rand+reset+2 +verilator+seed+$$2 > $$log 2>&1 \
	     && grep -q '^RESULT PASS' $$log; then \
	    echo "PASS fine $$1 seed $$2"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL fine $$1 seed $$2 ($$log)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(UNIT_HOT_BIN): $(UNIT_HOT_DEPS)
	@mkdir -p $(@D)
	verilator $(UNIT_HOT_VFLAGS) -Mdir $(@D) $(UNIT_HOT_SV) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(UNIT_FINE_BIN): $(UNIT_FINE_DEPS)
	@mkdir -p $(@D)
	verilator $(UNIT_FINE_VFLAGS) -Mdir $(@D) $(UNIT_FINE_SV) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }
