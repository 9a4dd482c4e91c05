`verilator_config
// Assertions sample the asynchronous reset in disable iff clauses
lint_off -rule SYNCASYNCNET
// The shared package defines every width and constant of the block, and
// some of them are used only by the testbench, the register header or docs
lint_off -rule UNUSEDPARAM -file "*/mel_pkg.sv"
