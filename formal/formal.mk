# Formal proofs with SymbiYosys, and the same checks in Verilator simulation

FORMAL_BUILD  := $(BUILD)/formal
FORMAL_MB_SBY := formal/match_buffer/match_buffer.sby
FORMAL_SIM_VFLAGS := --binary --timing --assert -j 2 -Wall $(VLT)

FORMAL_VT_RTL := rtl/mel_pkg.sv rtl/prim/mel_delay_line.sv rtl/prim/mel_prio_enc.sv \
                 rtl/mel_timebase.sv rtl/mel_reconfig.sv rtl/mel_vt_horizon.sv rtl/mel_vt_slots.sv \
                 rtl/mel_vt_broadcast.sv rtl/mel_vt_self.sv rtl/mel_vt_slicer.sv rtl/mel_vt_reject.sv \
                 rtl/mel_validation_table.sv
FORMAL_MB_RTL := rtl/mel_pkg.sv rtl/prim/mel_prio_enc.sv rtl/mel_match_buffer.sv
FORMAL_MB_DEFS := +define+CHECK_INVARIANTS +define+CHECK_QUEUE +define+CHECK_HOLD \
                  +define+CHECK_PENDING +define+CHECK_COPY +define+CHECK_EXPIRE \
                  +define+CHECK_FAR
FORMAL_HO_RTL := rtl/mel_pkg.sv rtl/prim/mel_fifo.sv rtl/prim/mel_tmr_reg.sv \
                 rtl/mel_timebase.sv rtl/mel_reconfig.sv rtl/mel_hot_timer.sv rtl/mel_config.sv

FORMAL_VT_SBY := formal/validation_table/validation_table.sby

# Horizon induction: the base invariants, each group of the rest against the
# others one cycle earlier, and the horizon checks themselves
FORMAL_HZ_TASKS := hz_base hz_slicer hz_bound hz_steps hz_slot0 hz_slot1 hz_slot2 hz_slot3 \
                   hz_slot4 hz_goals

# Every task is its own target, so make -j runs them side by side. The
# longest go first.
FORMAL_VT_TASKS := numbers reject_cover reject order credit far $(FORMAL_HZ_TASKS)
FORMAL_VT_RUNS  := $(addprefix formal-vt-,$(FORMAL_VT_TASKS))
FORMAL_HO_RUNS  := formal-ho-prove formal-ho-cover
FORMAL_MB_RUNS  := formal-mb-prove formal-mb-reach

.PHONY: formal formal-cover formal-vt formal-handover formal-match formal-sva \
        $(FORMAL_VT_RUNS) $(FORMAL_HO_RUNS) $(FORMAL_MB_RUNS)

formal: formal-vt-numbers formal-ho-prove formal-vt-reject_cover formal-vt formal-handover \
        formal-match formal-sva

formal-vt: $(FORMAL_VT_RUNS)

$(FORMAL_VT_RUNS): formal-vt-%:
	formal/run_sby.sh $(FORMAL_VT_SBY) $* $(abspath $(FORMAL_BUILD))/vt_$*

formal-handover: $(FORMAL_HO_RUNS)

$(FORMAL_HO_RUNS): formal-ho-%:
	formal/run_sby.sh formal/handover/handover.sby $* $(abspath $(FORMAL_BUILD))/ho_$*

formal-match: $(FORMAL_MB_RUNS)

$(FORMAL_MB_RUNS): formal-mb-%:
	formal/run_sby.sh formal/match_buffer/match_buffer.sby $* $(abspath $(FORMAL_BUILD))/mb_$*

# Reach of the bounded runs, outside CI
formal-cover:
	formal/run_sby.sh $(FORMAL_VT_SBY) cover $(abspath $(FORMAL_BUILD))/vt_cover
	formal/run_sby.sh $(FORMAL_VT_SBY) reject_cover $(abspath $(FORMAL_BUILD))/vt_reject_cover
	formal/run_sby.sh formal/handover/handover.sby cover $(abspath $(FORMAL_BUILD))/ho_cover
	formal/run_sby.sh formal/match_buffer/match_buffer.sby reach $(abspath $(FORMAL_BUILD))/mb_reach

# Property modules under random legal stimulus
formal-sva: $(FORMAL_BUILD)/sim_vt/Vmel_vt_sim $(FORMAL_BUILD)/sim_ho/Vmel_ho_sim $(FORMAL_BUILD)/sim_mb/Vmel_mb_sim
	$(FORMAL_BUILD)/sim_ho/Vmel_ho_sim
	$(FORMAL_BUILD)/sim_mb/Vmel_mb_sim +verilator+seed+1 +verilator+rand+reset+2
	$(FORMAL_BUILD)/sim_vt/Vmel_vt_sim

$(FORMAL_BUILD)/sim_vt/Vmel_vt_sim: $(FORMAL_VT_RTL) $(wildcard formal/validation_table/*.sv) \
                                     formal/mel_sim_clock.sv
	@mkdir -p $(@D)
	verilator $(FORMAL_SIM_VFLAGS) --top-module mel_vt_sim -Mdir $(@D) \
	  $(FORMAL_VT_RTL) formal/validation_table/mel_vt_props.sv formal/validation_table/mel_vt_bind.sv \
	  formal/mel_sim_clock.sv formal/validation_table/mel_vt_sim.sv

$(FORMAL_BUILD)/sim_ho/Vmel_ho_sim: $(FORMAL_HO_RTL) $(wildcard formal/handover/*.sv) \
                                     formal/mel_sim_clock.sv
	@mkdir -p $(@D)
	verilator $(FORMAL_SIM_VFLAGS) --top-module mel_ho_sim -Mdir $(@D) \
	  $(FORMAL_HO_RTL) formal/handover/mel_ho_props.sv formal/handover/mel_ho_dut.sv \
	  formal/mel_sim_clock.sv formal/handover/mel_ho_sim.sv

# The harness draws its free constants from the random initial state
$(FORMAL_BUILD)/sim_mb/Vmel_mb_sim: $(FORMAL_MB_RTL) $(wildcard formal/match_buffer/*.sv)
	@mkdir -p $(@D)
	verilator $(FORMAL_SIM_VFLAGS) --x-initial unique $(FORMAL_MB_DEFS) --top-module mel_mb_sim \
	  -Mdir $(@D) $(FORMAL_MB_RTL) formal/match_buffer/mel_match_buffer_formal.sv \
	  formal/match_buffer/mel_mb_sim.sv
