`verilator_config
// Package constants serve the RTL, the register header and the testbench, so a build need not use each one.
lint_off -rule UNUSEDPARAM -file "*/lgn_pkg.sv"
// slice_of_addr takes a whole byte address and hashes only its line bits.
lint_off -rule UNUSEDSIGNAL -file "*/lgn_pkg.sv" -match "*'addr'*"
// The synchronizer flops are set asynchronously and released synchronously, which is their job.
lint_off -rule SYNCASYNCNET -file "*/lib/lgn_rst_sync.sv"
// Checkers watch a few fields of the interface structures they are bound to.
lint_off -rule UNUSEDSIGNAL -file "*/chk/*"
// A checker compares a FIFO count with its own maximum, which is constant for a full-size count.
lint_off -rule CMPCONST -file "*/chk/lgn_fifo_chk.sv"
