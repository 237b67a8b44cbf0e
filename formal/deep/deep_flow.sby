[tasks]
once
cover

[options]
once: mode bmc
once: depth 22
cover: mode cover
cover: depth 22

[engines]
once: abc bmc3
cover: smtbmc yices

[script]
once: read_slang -D SYNTHESIS -D LGN_FV_LINES -D LGN_FV_WARM -D LGN_FV_BUSY -D LGN_FV_FIXED_MEM -D LGN_FV_FIXED_REGS -D LGN_FV_FEW_REQUESTS -D LGN_FV_DEEP_CLEAN -D LGN_FV_FLOW_CREDIT -D LGN_FV_FLOW_GRANT -f slice_fv.f lgn_slice_flow_fv.sv lgn_slice_deep_fv.sv --top lgn_slice_fv -G FREE_HEADERS=1
cover: read_slang -D SYNTHESIS -D LGN_FV_LINES -D LGN_FV_WARM -D LGN_FV_BUSY -D LGN_FV_FIXED_MEM -D LGN_FV_FIXED_REGS -D LGN_FV_FEW_REQUESTS -D LGN_FV_DEEP_CLEAN -D LGN_FV_FLOW_CREDIT -D LGN_FV_FLOW_GRANT -D LGN_FV_DEEP_RESP -D LGN_FV_DEEP_ACK_ONLY -f slice_fv.f lgn_slice_flow_fv.sv lgn_slice_resp_fv.sv lgn_slice_deep_fv.sv --top lgn_slice_fv -G FREE_HEADERS=1
prep -top lgn_slice_fv
cutpoint w:u_slice.u_data_array.g_bank*.u_bank.u_ram.g_flops.rdata_q w:u_slice.u_line_buffer.g_bank*.u_ram.g_flops.rdata_q
script slice_cut.ys
async2sync
chformal -lower
sim -clock clk_i -n 78 -assert -w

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
formal/slice/lgn_slice_script_fv.sv
formal/slice/lgn_slice_flow_fv.sv
formal/slice/lgn_slice_resp_fv.sv
formal/deep/lgn_slice_deep_fv.sv
