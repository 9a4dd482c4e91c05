# Formal proofs with SymbiYosys, and the same checks in Verilator simulation

FORMAL_BUILD  := $(BUILD)/formal
FORMAL_MB_SBY := $(wildcard formal/match_buffer/match_buffer.sby)
FORMAL_SIM_VFLAGS := --binary --timing --assert -j 2 -Wall $(VLT)

FORMAL_VT_RTL := rtl/mel_pkg.sv rtl/mel_timebase.sv rtl/mel_reconfig.sv rtl/mel_vt_horizon.sv \
                 rtl/mel_vt_self.sv rtl/mel_vt_slicer.sv rtl/mel_validation_table.sv
FORMAL_HO_RTL := rtl/mel_pkg.sv rtl/prim/mel_fifo.sv rtl/prim/mel_tmr_reg.sv \
                 rtl/mel_timebase.sv rtl/mel_reconfig.sv rtl/mel_config.sv

.PHONY: formal formal-cover formal-vt formal-handover formal-match formal-sva

formal: formal-vt formal-handover $(if $(FORMAL_MB_SBY),formal-match) formal-sva

formal-vt:
	sby -f -d $(FORMAL_BUILD)/vt_bmc formal/validation_table/validation_table.sby bmc
	sby -f -d $(FORMAL_BUILD)/vt_horizon formal/validation_table/validation_table.sby horizon

formal-handover:
	sby -f -d $(FORMAL_BUILD)/ho_config formal/handover/handover.sby config
	sby -f -d $(FORMAL_BUILD)/ho_core formal/handover/handover.sby core
	sby -f -d $(FORMAL_BUILD)/ho_core_bmc formal/handover/handover.sby core_bmc

formal-match:
	sby -f -d $(FORMAL_BUILD)/mb_queue $(FORMAL_MB_SBY) queue
	sby -f -d $(FORMAL_BUILD)/mb_hold $(FORMAL_MB_SBY) hold
	sby -f -d $(FORMAL_BUILD)/mb_copy $(FORMAL_MB_SBY) copy

# Reach of the bounded runs, outside CI
formal-cover:
	sby -f -d $(FORMAL_BUILD)/vt_cover formal/validation_table/validation_table.sby cover
	sby -f -d $(FORMAL_BUILD)/ho_cover formal/handover/handover.sby cover
	sby -f -d $(FORMAL_BUILD)/mb_reach $(FORMAL_MB_SBY) reach

# Property modules under random legal stimulus
formal-sva: $(FORMAL_BUILD)/sim_vt/Vmel_vt_sim $(FORMAL_BUILD)/sim_ho/Vmel_ho_sim
	$(FORMAL_BUILD)/sim_ho/Vmel_ho_sim
	$(FORMAL_BUILD)/sim_vt/Vmel_vt_sim

$(FORMAL_BUILD)/sim_vt/Vmel_vt_sim: $(FORMAL_VT_RTL) $(wildcard formal/validation_table/*.sv)
	verilator $(FORMAL_SIM_VFLAGS) --top-module mel_vt_sim -Mdir $(@D) \
	  $(FORMAL_VT_RTL) formal/validation_table/mel_vt_props.sv formal/validation_table/mel_vt_sim.sv

$(FORMAL_BUILD)/sim_ho/Vmel_ho_sim: $(FORMAL_HO_RTL) $(wildcard formal/handover/*.sv)
	verilator $(FORMAL_SIM_VFLAGS) --top-module mel_ho_sim -Mdir $(@D) \
	  $(FORMAL_HO_RTL) formal/handover/mel_ho_props.sv formal/handover/mel_ho_sim.sv
