rtl/chk/lgn_axi_master_chk.sv
rtl/chk/lgn_data_array_chk.sv
rtl/chk/lgn_data_bank_chk.sv
rtl/chk/lgn_dist_chk.sv
rtl/chk/lgn_fifo_chk.sv
rtl/chk/lgn_ingress_chk.sv
rtl/chk/lgn_ingress_credit_chk.sv
rtl/chk/lgn_line_buffer_chk.sv
rtl/chk/lgn_maint_chk.sv
rtl/chk/lgn_ram_1r1w_chk.sv
rtl/chk/lgn_ram_sp_chk.sv
rtl/chk/lgn_regs_chk.sv
rtl/chk/lgn_repl_chk.sv
rtl/chk/lgn_repl_part_chk.sv
rtl/chk/lgn_repl_victim_chk.sv
rtl/chk/lgn_rr_arb_chk.sv
rtl/chk/lgn_slice_chk.sv
rtl/chk/lgn_slice_resp_queue_chk.sv
rtl/chk/lgn_slice_resp_ctrl_chk.sv
rtl/chk/lgn_tag_pipe_chk.sv
rtl/chk/lgn_tracker_chk.sv
rtl/chk/lgn_slice_flow_chk.sv
rtl/chk/lgn_slice_answer_chk.sv
rtl/chk/lgn_slice_start_chk.sv
