dv/coverage/lgn_repl_part_cov.sv
