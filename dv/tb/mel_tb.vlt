`verilator_config

// The upset tests deposit into the configuration copies from the testbench,
// which is a second writer of a register that the RTL writes in always_ff.
lint_off -rule MULTIDRIVEN -file "*rtl/prim/mel_tmr_reg.sv" -match "*copy_q*"
