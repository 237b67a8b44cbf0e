-Wno-WIDTHTRUNC
-Wno-WIDTHEXPAND
-Wno-CMPCONST
-f rtl/lgn_slice.f
-f rtl/lgn_sim.f
dv/unit/slice_small/tb_slice_small.sv
