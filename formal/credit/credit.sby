[tasks]
owed
reserve
bounded

[options]
owed: mode prove
owed: depth 2
reserve: mode prove
reserve: depth 2
bounded: mode bmc
bounded: depth 10

[engines]
owed: smtbmc bitwuzla
reserve: smtbmc bitwuzla
bounded: abc bmc3

[script]
owed: read_slang -D LGN_FV_OWED lgn_pkg.sv lgn_rr_arb.sv lgn_ingress_credit.sv lgn_ingress_credit_fv.sv --top lgn_ingress_credit_fv
reserve: read_slang -D LGN_FV_RESERVE lgn_pkg.sv lgn_rr_arb.sv lgn_ingress_credit.sv lgn_ingress_credit_fv.sv --top lgn_ingress_credit_fv
bounded: read_slang -D LGN_FV_BOUNDED lgn_pkg.sv lgn_rr_arb.sv lgn_ingress_credit.sv lgn_ingress_credit_fv.sv --top lgn_ingress_credit_fv
prep -top lgn_ingress_credit_fv

[files]
rtl/lgn_pkg.sv
rtl/lib/lgn_rr_arb.sv
rtl/lgn_ingress_credit.sv
formal/credit/lgn_ingress_credit_fv.sv
