# Synthesis, timing and gate-level checks, outside CI

SYN_BUILD   := $(BUILD)/synth
SYN_NETLIST := $(SYN_BUILD)/small/netlist.v
GLS_NETLIST := $(SYN_BUILD)/gls/netlist.v
SYN_SCRIPTS := syn/synth.sh syn/synth.tcl syn/synth_report.py syn/sta.tcl syn/timing_report.py \
               syn/pnr/constraint.sdc

.PHONY: synth synth-unit gls gls-test pnr-report

synth:
	syn/synth.sh all $(SYN_BUILD) $(RTL_FILES)

# One unit at its layout parameters with the hierarchy kept, cells per instance
synth-unit:
	@mkdir -p $(SYN_BUILD)/unit
	set -o pipefail; syn/synth_unit.py $(UNIT) $(SYN_BUILD)/unit | tee $(SYN_BUILD)/unit/$(UNIT).txt

$(SYN_NETLIST): $(RTL_FILES) $(SYN_SCRIPTS)
	syn/synth.sh all $(SYN_BUILD) $(RTL_FILES)

# Reset from X on the 8 + 2 netlist in Icarus
gls: $(SYN_NETLIST) syn/gls.sh syn/gls/mel_gls_tb.sv
	syn/gls.sh $(SYN_BUILD)/small

# Top-level tests on the 2 + 1 netlist
$(GLS_NETLIST): $(RTL_FILES) $(SYN_SCRIPTS)
	syn/synth.sh gls $(SYN_BUILD) $(RTL_FILES)

gls-test: $(GLS_NETLIST) $(MODEL_LIB) tb-gen
	syn/gls_test.sh $(SYN_BUILD)/gls $(TB_BUILD)

pnr-report:
	syn/pnr_report.sh $(BUILD)/pnr
