[tasks]
rsp
rsp_cover
req
req_cover

[options]
rsp: mode prove
rsp: depth 2
rsp_cover: mode cover
rsp_cover: depth 64
rsp_cover: vcd off
req: mode prove
req: depth 2
req_cover: mode cover
req_cover: depth 20
req_cover: vcd off

[engines]
rsp: smtbmc bitwuzla
rsp_cover: smtbmc --stbv yices
req: smtbmc bitwuzla
req_cover: smtbmc bitwuzla

[script]
rsp: read_slang lgn_pkg.sv lgn_rr_arb.sv lgn_fifo.sv lgn_dist_rsp.sv lgn_dist_rsp_fv.sv --top lgn_dist_rsp_fv
rsp_cover: read_slang -D LGN_FV_COVER lgn_pkg.sv lgn_rr_arb.sv lgn_fifo.sv lgn_dist_rsp.sv lgn_dist_rsp_fv.sv --top lgn_dist_rsp_fv
rsp: prep -top lgn_dist_rsp_fv
rsp_cover: prep -top lgn_dist_rsp_fv
req: read_slang lgn_pkg.sv lgn_rr_arb.sv lgn_fifo.sv lgn_dist_rsp.sv lgn_dist.sv lgn_dist_req_fv.sv --top lgn_dist_req_fv
req_cover: read_slang -D LGN_FV_COVER lgn_pkg.sv lgn_rr_arb.sv lgn_fifo.sv lgn_dist_rsp.sv lgn_dist.sv lgn_dist_req_fv.sv --top lgn_dist_req_fv
req: prep -top lgn_dist_req_fv
req_cover: prep -top lgn_dist_req_fv

[files]
rtl/lgn_pkg.sv
rtl/lib/lgn_rr_arb.sv
rtl/lib/lgn_fifo.sv
rtl/lgn_dist_rsp.sv
rtl/lgn_dist.sv
formal/dist/lgn_dist_rsp_fv.sv
formal/dist/lgn_dist_req_fv.sv
