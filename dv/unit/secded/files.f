-Wno-WIDTHTRUNC
-Wno-WIDTHEXPAND
rtl/lib/lgn_ecc_pkg.sv
rtl/lib/lgn_secded_enc.sv
rtl/lib/lgn_secded_dec.sv
dv/unit/secded/secded_case.sv
dv/unit/secded/tb_secded.sv
rtl/chk/lgn_secded_dec_chk.sv
