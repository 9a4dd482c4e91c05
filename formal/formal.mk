# Formal proofs with SymbiYosys, and the same checks in Verilator simulation

FORMAL_BUILD  := $(BUILD)/formal
FORMAL_MB_SBY := $(wildcard formal/match_buffer/match_buffer.sby)
FORMAL_SIM_VFLAGS := --binary --timing --assert -j 2 -Wall $(VLT)

FORMAL_VT_RTL := rtl/mel_pkg.sv rtl/mel_timebase.sv rtl/mel_reconfig.sv rtl/mel_vt_horizon.sv \
                 rtl/mel_vt_self.sv rtl/mel_vt_slicer.sv rtl/mel_validation_table.sv
FORMAL_MB_RTL := rtl/mel_pkg.sv rtl/prim/mel_prio_enc.sv rtl/mel_match_buffer.sv
FORMAL_MB_DEFS := +define+CHECK_INVARIANTS +define+CHECK_QUEUE +define+CHECK_HOLD \
                  +define+CHECK_PENDING +define+CHECK_COPY +define+CHECK_EXPIRE
FORMAL_HO_RTL := rtl/mel_pkg.sv rtl/prim/mel_fifo.sv rtl/prim/mel_tmr_reg.sv \
                 rtl/mel_timebase.sv rtl/mel_reconfig.sv rtl/mel_config.sv

.PHONY: formal formal-cover formal-vt formal-handover formal-match formal-sva

formal: formal-vt formal-handover $(if $(FORMAL_MB_SBY),formal-match) formal-sva

formal-vt:
	cd formal/validation_table && sby -f -d $(abspath $(FORMAL_BUILD))/vt_bmc validation_table.sby bmc
	cd formal/validation_table && sby -f -d $(abspath $(FORMAL_BUILD))/vt_horizon validation_table.sby horizon

formal-handover:
	cd formal/handover && sby -f -d $(abspath $(FORMAL_BUILD))/ho_prove handover.sby prove
	cd formal/handover && sby -f -d $(abspath $(FORMAL_BUILD))/ho_cover handover.sby cover

formal-match:
	cd formal/match_buffer && sby -f -d $(abspath $(FORMAL_BUILD))/mb_prove match_buffer.sby prove
	cd formal/match_buffer && sby -f -d $(abspath $(FORMAL_BUILD))/mb_reach match_buffer.sby reach

# Reach of the bounded runs, outside CI
formal-cover:
	cd formal/validation_table && sby -f -d $(abspath $(FORMAL_BUILD))/vt_cover validation_table.sby cover
	cd formal/handover && sby -f -d $(abspath $(FORMAL_BUILD))/ho_cover handover.sby cover
	cd formal/match_buffer && sby -f -d $(abspath $(FORMAL_BUILD))/mb_reach match_buffer.sby reach

# Property modules under random legal stimulus
formal-sva: $(FORMAL_BUILD)/sim_vt/Vmel_vt_sim $(FORMAL_BUILD)/sim_ho/Vmel_ho_sim $(FORMAL_BUILD)/sim_mb/Vmel_mb_sim
	$(FORMAL_BUILD)/sim_ho/Vmel_ho_sim
	$(FORMAL_BUILD)/sim_mb/Vmel_mb_sim +verilator+seed+1 +verilator+rand+reset+2
	$(FORMAL_BUILD)/sim_vt/Vmel_vt_sim

$(FORMAL_BUILD)/sim_vt/Vmel_vt_sim: $(FORMAL_VT_RTL) $(wildcard formal/validation_table/*.sv)
	verilator $(FORMAL_SIM_VFLAGS) --top-module mel_vt_sim -Mdir $(@D) \
	  $(FORMAL_VT_RTL) formal/validation_table/mel_vt_props.sv formal/validation_table/mel_vt_sim.sv

$(FORMAL_BUILD)/sim_ho/Vmel_ho_sim: $(FORMAL_HO_RTL) $(wildcard formal/handover/*.sv)
	verilator $(FORMAL_SIM_VFLAGS) --top-module mel_ho_sim -Mdir $(@D) \
	  $(FORMAL_HO_RTL) formal/handover/mel_ho_props.sv formal/handover/mel_ho_sim.sv

# The harness draws its free constants from the random initial state
$(FORMAL_BUILD)/sim_mb/Vmel_mb_sim: $(FORMAL_MB_RTL) $(wildcard formal/match_buffer/*.sv)
	verilator $(FORMAL_SIM_VFLAGS) --x-initial unique $(FORMAL_MB_DEFS) --top-module mel_mb_sim \
	  -Mdir $(@D) $(FORMAL_MB_RTL) formal/match_buffer/mel_match_buffer_formal.sv \
	  formal/match_buffer/mel_mb_sim.sv
