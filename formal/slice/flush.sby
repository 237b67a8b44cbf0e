[tasks]
data
cover

[options]
data: mode bmc
data: depth 26
cover: mode cover
cover: depth 28
cover: vcd off

[engines]
data: abc bmc3
cover: smtbmc --stbv yices

[script]
data: read_slang -D SYNTHESIS -f flush_fv.f --top lgn_slice_flush_fv
cover: read_slang -D SYNTHESIS -D LGN_FV_COVER -f flush_fv.f --top lgn_slice_flush_fv
prep -top lgn_slice_flush_fv
cutpoint lgn_slice_flush_fv/u_slice.u_data_array.g_bank*.u_bank.u_ram.g_flops.mem_q
async2sync
chformal -lower
script flush_start.ys

[files]
rtl/lgn_pkg.sv
rtl/lib/lgn_ecc_pkg.sv
rtl/lib/lgn_macro_pkg.sv
rtl/lib/lgn_rst_sync.sv
rtl/lib/lgn_fifo.sv
rtl/lib/lgn_rr_arb.sv
rtl/lib/lgn_secded_enc.sv
rtl/lib/lgn_secded_dec.sv
rtl/lib/lgn_err_merge.sv
rtl/lib/lgn_ram_sp_cell.sv
rtl/lib/lgn_ram_1r1w_cell.sv
rtl/lib/lgn_ram_sp.sv
rtl/lib/lgn_ram_1r1w.sv
rtl/lgn_ingress_credit.sv
rtl/lgn_ingress.sv
rtl/lgn_repl_victim.sv
rtl/lgn_repl_part.sv
rtl/lgn_repl.sv
rtl/lgn_tag_issue.sv
rtl/lgn_tag_check.sv
rtl/lgn_tag_outcome.sv
rtl/lgn_tag_pipe.sv
rtl/lgn_tracker_age.sv
rtl/lgn_tracker_cam.sv
rtl/lgn_tracker_slot.sv
rtl/lgn_tracker_entry.sv
rtl/lgn_tracker_err.sv
rtl/lgn_tracker_issue.sv
rtl/lgn_tracker.sv
rtl/lgn_data_bank.sv
rtl/lgn_data_array.sv
rtl/lgn_line_buffer.sv
rtl/lgn_axi_master.sv
rtl/lgn_slice_resp_queue.sv
rtl/lgn_slice_resp_ctrl.sv
rtl/lgn_slice_resp.sv
rtl/lgn_maint.sv
rtl/lgn_slice.sv
rtl/chk/lgn_slice_start_chk.sv
formal/slice/lgn_slice_flush_fv.sv
formal/slice/flush_fv.f
formal/slice/flush_start.ys
