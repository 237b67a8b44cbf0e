dv/coverage/lgn_data_bank_cov.sv
