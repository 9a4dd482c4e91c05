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

FORMAL_VT_SBY := formal/validation_table/validation_table.sby

formal-vt:
	formal/run_sby.sh $(FORMAL_VT_SBY) credit $(abspath $(FORMAL_BUILD))/vt_credit
	formal/run_sby.sh $(FORMAL_VT_SBY) order $(abspath $(FORMAL_BUILD))/vt_order
	formal/run_sby.sh $(FORMAL_VT_SBY) numbers $(abspath $(FORMAL_BUILD))/vt_numbers
	formal/run_sby.sh $(FORMAL_VT_SBY) horizon $(abspath $(FORMAL_BUILD))/vt_horizon

formal-handover:
	cd formal/handover && sby -f -d $(abspath $(FORMAL_BUILD))/ho_config handover.sby config
	cd formal/handover && sby -f -d $(abspath $(FORMAL_BUILD))/ho_core handover.sby core
	cd formal/handover && sby -f -d $(abspath $(FORMAL_BUILD))/ho_core_bmc handover.sby core_bmc

formal-match:
	cd formal/match_buffer && sby -f -d $(abspath $(FORMAL_BUILD))/mb_queue match_buffer.sby queue
	cd formal/match_buffer && sby -f -d $(abspath $(FORMAL_BUILD))/mb_hold match_buffer.sby hold
	cd formal/match_buffer && sby -f -d $(abspath $(FORMAL_BUILD))/mb_copy match_buffer.sby copy
	cd formal/match_buffer && sby -f -d $(abspath $(FORMAL_BUILD))/mb_expire match_buffer.sby expire

# Reach of the bounded runs, outside CI
formal-cover:
	formal/run_sby.sh $(FORMAL_VT_SBY) cover $(abspath $(FORMAL_BUILD))/vt_cover
	cd formal/handover && sby -f -d $(abspath $(FORMAL_BUILD))/ho_cover handover.sby cover
	cd formal/match_buffer && sby -f -d $(abspath $(FORMAL_BUILD))/mb_reach match_buffer.sby reach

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
