`verilator_config
// Only the shipped RTL is measured, so the bench, the bound checkers and the
// behavioural RAM models carry no line or branch points.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/lib/lgn_ram_1r1w.sv"
coverage_off -file "*rtl/lib/lgn_ram_sp.sv"
coverage_off -file "*rtl/lib/lgn_ram_1r1w_cell.sv"
coverage_off -file "*rtl/lib/lgn_ram_sp_cell.sv"
coverage_off -file "*rtl/lib/lgn_fault_pkg.sv"
// The wrapper that Verilator generates around the hierarchical slice block
coverage_off -file "*Vlgn_slice_e/*"
