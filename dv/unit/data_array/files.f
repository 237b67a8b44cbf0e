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
rtl/lib/lgn_ram_sp.sv
rtl/lgn_data_bank.sv
rtl/lgn_data_array.sv
rtl/chk/lgn_fifo_chk.sv
rtl/chk/lgn_rr_arb_chk.sv
rtl/chk/lgn_ram_sp_chk.sv
rtl/chk/lgn_data_bank_chk.sv
rtl/chk/lgn_data_array_chk.sv
dv/unit/data_array/tb_data_array.sv
