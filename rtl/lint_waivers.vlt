`verilator_config
// the bound checkers use every reset in disable iff, which Verilator counts
// as an asynchronous use of a synchronous reset
lint_off -rule SYNCASYNCNET
// the symbol link leaves the synchronization unit for a decoder that the
// present top does not hold, so nothing reads it
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/rb_sym_if.sv"
