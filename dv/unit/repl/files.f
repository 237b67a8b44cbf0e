// Same width waivers as the top-level build, because rtl/lib/lgn_ram_1r1w.sv trips WIDTHEXPAND
-Wno-WIDTHTRUNC
-Wno-WIDTHEXPAND
rtl/lgn_pkg.sv
rtl/lib/lgn_fault_pkg.sv
rtl/lib/lgn_ram_1r1w.sv
rtl/chk/lgn_ram_1r1w_chk.sv
rtl/lgn_repl_part.sv
rtl/lgn_repl_victim.sv
rtl/lgn_repl.sv
rtl/chk/lgn_repl_part_chk.sv
rtl/chk/lgn_repl_chk.sv
rtl/chk/lgn_repl_victim_chk.sv
dv/tb/lgn_repl_model.sv
+incdir+dv/unit/repl
dv/unit/repl/lgn_repl_tb.sv
