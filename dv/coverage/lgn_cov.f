dv/coverage/lgn_tag_pipe_cov.sv
dv/coverage/lgn_regs_err_cov.sv
dv/coverage/lgn_maint_cov.sv
dv/coverage/lgn_repl_part_cov.sv
dv/coverage/lgn_slice_cov.sv
dv/coverage/lgn_data_bank_cov.sv
