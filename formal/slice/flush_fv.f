lgn_pkg.sv
lgn_ecc_pkg.sv
lgn_macro_pkg.sv
lgn_rst_sync.sv
lgn_fifo.sv
lgn_rr_arb.sv
lgn_secded_enc.sv
lgn_secded_dec.sv
lgn_err_merge.sv
lgn_ram_sp_cell.sv
lgn_ram_1r1w_cell.sv
lgn_ram_sp.sv
lgn_ram_1r1w.sv
lgn_ingress_credit.sv
lgn_ingress.sv
lgn_repl_victim.sv
lgn_repl_part.sv
lgn_repl.sv
lgn_tag_issue.sv
lgn_tag_check.sv
lgn_tag_outcome.sv
lgn_tag_pipe.sv
lgn_tracker_age.sv
lgn_tracker_cam.sv
lgn_tracker_slot.sv
lgn_tracker_entry.sv
lgn_tracker_err.sv
lgn_tracker_issue.sv
lgn_tracker.sv
lgn_data_bank.sv
lgn_data_array.sv
lgn_line_buffer.sv
lgn_axi_master.sv
lgn_slice_resp_queue.sv
lgn_slice_resp_ctrl.sv
lgn_slice_resp.sv
lgn_maint.sv
lgn_slice.sv
lgn_slice_start_chk.sv
lgn_slice_flush_fv.sv
