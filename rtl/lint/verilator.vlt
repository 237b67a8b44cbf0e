`verilator_config
// Package constants serve the RTL, the register header and the testbench, so a build need not use each one.
lint_off -rule UNUSEDPARAM -file "*/lgn_pkg.sv"
