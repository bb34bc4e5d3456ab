`verilator_config
// the bound checkers use every reset in disable iff, which Verilator counts
// as an asynchronous use of a synchronous reset
lint_off -rule SYNCASYNCNET
