[tasks]
own
quota
cover
busy
busy_cover

[options]
own: mode bmc
own: depth 11
quota: mode bmc
quota: depth 11
cover: mode cover
cover: depth 11
busy: mode bmc
busy: depth 10
busy_cover: mode cover
busy_cover: depth 10
cover: vcd off
busy_cover: vcd off

[engines]
own: smtbmc yices
quota: smtbmc yices
cover: smtbmc yices
# From the busy start yices needs minutes for the assertions of step 6 with the present
# ingress, with or without the room rule, and bitwuzla about ten seconds a step
busy: smtbmc bitwuzla
busy_cover: smtbmc yices

[script]
own: read_slang -D SYNTHESIS -D LGN_FV_LINES -D LGN_FV_WARM -D LGN_FV_START -D LGN_FV_SCRUB -D LGN_FV_OWN -f slice_fv.f --top lgn_slice_fv
quota: read_slang -D SYNTHESIS -D LGN_FV_LINES -D LGN_FV_WARM -D LGN_FV_START -D LGN_FV_QUOTA -f slice_fv.f --top lgn_slice_fv
cover: read_slang -D SYNTHESIS -D LGN_FV_LINES -D LGN_FV_WARM -D LGN_FV_START -D LGN_FV_SCRUB -D LGN_FV_OWN -D LGN_FV_OCC -D LGN_FV_QUOTA -f slice_fv.f --top lgn_slice_fv
busy: read_slang -D SYNTHESIS -D LGN_FV_LINES -D LGN_FV_WARM -D LGN_FV_BUSY -D LGN_FV_OWN -D LGN_FV_OCC -D LGN_FV_QUOTA -f slice_fv.f --top lgn_slice_fv
busy_cover: read_slang -D SYNTHESIS -D LGN_FV_LINES -D LGN_FV_WARM -D LGN_FV_BUSY -D LGN_FV_OWN -D LGN_FV_OCC -D LGN_FV_QUOTA -f slice_fv.f --top lgn_slice_fv
prep -top lgn_slice_fv
cutpoint lgn_slice_fv/u_slice.u_data_array.g_bank*.u_bank.u_ram.g_flops.mem_q
cutpoint lgn_slice_fv/u_slice.u_line_buffer.g_bank*.u_ram.g_flops.mem_q
script slice_cut.ys
async2sync
chformal -lower
own: script slice_start.ys
quota: script slice_start.ys
cover: script slice_start.ys
busy: sim -clock clk_i -n 78 -assert -w
busy_cover: sim -clock clk_i -n 78 -assert -w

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
formal/slice/lgn_slice_env_fv.sv
formal/slice/lgn_slice_fv.sv
formal/slice/lgn_slice_own_fv.sv
formal/slice/slice_fv.f
formal/slice/slice_cut.ys
formal/slice/slice_start.ys
formal/slice/lgn_slice_script_fv.sv
