-f rtl/lgn_slice.f
rtl/lgn_dist_rsp.sv
rtl/lgn_dist.sv
rtl/lgn_regs_err.sv
rtl/lgn_regs.sv
rtl/lgn_llc.sv
