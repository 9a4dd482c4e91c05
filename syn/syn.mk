# Synthesis and gate-level reset check, outside CI

SYN_BUILD := $(BUILD)/synth
SYN_NETLIST := $(SYN_BUILD)/small/netlist.v
SYN_SCRIPTS := syn/synth.sh syn/synth.tcl syn/synth_report.py

.PHONY: synth gls pnr-report

synth:
	syn/synth.sh $(SYN_BUILD) $(RTL_FILES)

$(SYN_NETLIST): $(RTL_FILES) $(SYN_SCRIPTS)
	syn/synth.sh $(SYN_BUILD) $(RTL_FILES)

gls: $(SYN_NETLIST) syn/gls.sh syn/gls/mel_gls_tb.sv
	syn/gls.sh $(SYN_BUILD)/small

pnr-report:
	syn/pnr_report.sh $(BUILD)/pnr
