# One OpenROAD flow configuration for every unit, at the 8 + 2 build size.
# UNIT names the module; PROJECT_ROOT points at the repository.

export PLATFORM         = asap7
export DESIGN_NAME      = $(UNIT)
export DESIGN_NICKNAME  = $(UNIT)
export VERILOG_FILES    = $(addprefix $(PROJECT_ROOT)/,$(shell cat $(PROJECT_ROOT)/rtl/mel.f))
export SDC_FILE         = $(PROJECT_ROOT)/syn/pnr/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 0

# Unit parameters of the 8 + 2 build
ifeq ($(UNIT),mel_validation_table)
export VERILOG_TOP_PARAMS = NUM_SRC 10 NUM_SG 2
endif
ifeq ($(UNIT),mel_event_builder)
export VERILOG_TOP_PARAMS = NUM_SRC 10 NUM_DC 8
endif
ifeq ($(UNIT),mel_monitor)
export VERILOG_TOP_PARAMS = NUM_SRC 10 NUM_DC 8
endif
ifeq ($(UNIT),mel_config)
export VERILOG_TOP_PARAMS = NUM_SRC 10 NUM_DC 8 NUM_SG 2
endif
ifeq ($(UNIT),mel_top)
export VERILOG_TOP_PARAMS = NUM_DC 8 NUM_SG 2
endif

# Corners
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
# Hold is repaired to 10 ps before routing. With port delays taken from the
# reference pin, routed wires took 1 to 5 ps of that margin on every unit
# laid out so far. The event builder keeps the 20 ps it needed under the
# earlier SDC with a fixed 150 ps port latency, where routing moved its
# output-port hold paths by up to 12 ps. It has not been rerun at 10 ps.
export HOLD_SLACK_MARGIN = 10
ifeq ($(UNIT),mel_event_builder)
export HOLD_SLACK_MARGIN = 20
endif
export SKIP_LAST_GASP = 1

# The command decoder needed a resizer buffer limit above the default 20 %
# of instances when hold carried the full 50 ps uncertainty (213 buffers for
# 104 short flop-to-flop paths and 19 port paths). The limit stays raised for
# it under the split uncertainty as well.
ifeq ($(UNIT),mel_cmd_decoder)
export PRE_CTS_TCL          = $(PROJECT_ROOT)/syn/pnr/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_ROOT)/syn/pnr/hold_buffers.tcl
endif

# Triplicated registers
export SYNTH_CANONICALIZE_TCL = $(PROJECT_ROOT)/syn/pnr/keep_tmr.tcl

# Cells, routing and per-corner timing
export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/pnr/final_checks.tcl
