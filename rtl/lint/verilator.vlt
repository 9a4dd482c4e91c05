`verilator_config
// Assertions sample the asynchronous reset in disable iff clauses
lint_off -rule SYNCASYNCNET
