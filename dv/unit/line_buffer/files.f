-Wno-WIDTHTRUNC
-Wno-WIDTHEXPAND
-Wno-CMPCONST
rtl/lgn_pkg.sv
rtl/lib/lgn_ecc_pkg.sv
rtl/lib/lgn_fault_pkg.sv
rtl/lib/lgn_fifo.sv
rtl/lib/lgn_rr_arb.sv
rtl/lib/lgn_secded_enc.sv
rtl/lib/lgn_secded_dec.sv
rtl/lib/lgn_err_merge.sv
rtl/lib/lgn_ram_1r1w.sv
rtl/lgn_line_buffer.sv
rtl/chk/lgn_fifo_chk.sv
rtl/chk/lgn_rr_arb_chk.sv
rtl/chk/lgn_ram_1r1w_chk.sv
rtl/chk/lgn_line_buffer_chk.sv
dv/unit/line_buffer/tb_line_buffer.sv
