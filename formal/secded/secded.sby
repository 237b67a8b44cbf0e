[tasks]
data    d64
strobe  d32
tag_large d41
tag_small d43
tag_reduced d50

[options]
mode prove
depth 1

[engines]
smtbmc z3

[script]
d64: read_slang -G DATA_W=64 -G CHECK_W=8 lgn_ecc_pkg.sv lgn_secded_enc.sv lgn_secded_dec.sv lgn_secded_fv.sv --top lgn_secded_fv
d32: read_slang -G DATA_W=32 -G CHECK_W=7 lgn_ecc_pkg.sv lgn_secded_enc.sv lgn_secded_dec.sv lgn_secded_fv.sv --top lgn_secded_fv
d41: read_slang -G DATA_W=41 -G CHECK_W=7 lgn_ecc_pkg.sv lgn_secded_enc.sv lgn_secded_dec.sv lgn_secded_fv.sv --top lgn_secded_fv
d43: read_slang -G DATA_W=43 -G CHECK_W=7 lgn_ecc_pkg.sv lgn_secded_enc.sv lgn_secded_dec.sv lgn_secded_fv.sv --top lgn_secded_fv
d50: read_slang -G DATA_W=50 -G CHECK_W=7 lgn_ecc_pkg.sv lgn_secded_enc.sv lgn_secded_dec.sv lgn_secded_fv.sv --top lgn_secded_fv
prep -top lgn_secded_fv

[files]
rtl/lib/lgn_ecc_pkg.sv
rtl/lib/lgn_secded_enc.sv
rtl/lib/lgn_secded_dec.sv
formal/secded/lgn_secded_fv.sv
