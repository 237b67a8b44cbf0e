[tasks]
prove
bounded

[options]
prove: mode prove
prove: depth 3
bounded: mode bmc
bounded: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang lgn_pkg.sv lgn_rr_arb.sv lgn_ingress_credit.sv lgn_ingress_credit_fv.sv --top lgn_ingress_credit_fv
bounded: read_slang -D LGN_FV_BOUNDED lgn_pkg.sv lgn_rr_arb.sv lgn_ingress_credit.sv lgn_ingress_credit_fv.sv --top lgn_ingress_credit_fv
prep -top lgn_ingress_credit_fv

[files]
rtl/lgn_pkg.sv
rtl/lib/lgn_rr_arb.sv
rtl/lgn_ingress_credit.sv
formal/credit/lgn_ingress_credit_fv.sv
