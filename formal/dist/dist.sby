[tasks]
rsp
rsp_cover

[options]
rsp: mode prove
rsp: depth 2
rsp_cover: mode cover
rsp_cover: depth 64
rsp_cover: vcd off

[engines]
rsp: smtbmc bitwuzla
rsp_cover: smtbmc --stbv yices

[script]
rsp: read_slang lgn_pkg.sv lgn_rr_arb.sv lgn_fifo.sv lgn_dist_rsp.sv lgn_dist_rsp_fv.sv --top lgn_dist_rsp_fv
rsp_cover: read_slang -D LGN_FV_COVER lgn_pkg.sv lgn_rr_arb.sv lgn_fifo.sv lgn_dist_rsp.sv lgn_dist_rsp_fv.sv --top lgn_dist_rsp_fv
prep -top lgn_dist_rsp_fv

[files]
rtl/lgn_pkg.sv
rtl/lib/lgn_rr_arb.sv
rtl/lib/lgn_fifo.sv
rtl/lgn_dist_rsp.sv
formal/dist/lgn_dist_rsp_fv.sv
