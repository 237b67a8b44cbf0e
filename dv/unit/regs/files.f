-Wno-WIDTHTRUNC
-Wno-WIDTHEXPAND
-Wno-CMPCONST
rtl/lgn_pkg.sv
rtl/lgn_regs_err.sv
rtl/lgn_regs.sv
rtl/chk/lgn_regs_chk.sv
dv/unit/regs/tb_regs.sv
