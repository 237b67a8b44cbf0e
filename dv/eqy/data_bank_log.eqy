[gold]
read_slang -D SYNTHESIS @gold@/rtl/lgn_pkg.sv @gold@/rtl/lib/lgn_ecc_pkg.sv @gold@/rtl/lib/lgn_fifo.sv @gold@/rtl/lib/lgn_secded_enc.sv @gold@/rtl/lib/lgn_secded_dec.sv @dv@/eqy/lgn_data_bank_ram.sv @gold@/rtl/lgn_data_bank.sv --top lgn_data_bank
expose -input w:ram_rdata
expose w:ram_req_q w:ram_we_q w:ram_addr_q w:ram_wdata_q
prep -top lgn_data_bank
memory_map
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w
opt_clean

[gate]
read_slang -D SYNTHESIS @gate@/rtl/lgn_pkg.sv @gate@/rtl/lib/lgn_ecc_pkg.sv @gate@/rtl/lib/lgn_fifo.sv @gate@/rtl/lib/lgn_secded_enc.sv @gate@/rtl/lib/lgn_secded_dec.sv @dv@/eqy/lgn_data_bank_ram.sv @gate@/rtl/lgn_data_bank.sv --top lgn_data_bank
expose -input w:ram_rdata
expose w:ram_req_q w:ram_we_q w:ram_addr_q w:ram_wdata_q
prep -top lgn_data_bank
memory_map
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w
opt_clean

[match lgn_data_bank]
gold-nomatch c_log_ue_q
gate-nomatch c_log_ue_q
gold-nomatch c_valid_q
gate-nomatch c_valid_q
final-gold-match *_q
final-gold-match u_*.storage_q*
final-gold-match bank_array_*
gold-nomatch *
gate-nomatch *

[partition lgn_data_bank]
merge bank_array_hit_*
merge bank_array_err_*
merge bank_array_done_*
merge u_hit.storage_q*
merge u_vic.storage_q*
merge u_queue.storage_q*
merge u_wdata.storage_q*

[strategy sat]
use sat
depth 3
timeout 10
noapply lgn_data_bank.bank_array_err_info_o
noapply lgn_data_bank.c_bad_q
noapply lgn_data_bank.c_err_word_q
noapply lgn_data_bank.c_fix_q
noapply lgn_data_bank.c_log_ce_q
noapply lgn_data_bank.c_ue_q
noapply lgn_data_bank.c_write_q
noapply lgn_data_bank.ram_wdata_q
noapply lgn_data_bank.u_hit.storage_q.0
noapply lgn_data_bank.u_vic.storage_q.0

[strategy induction]
use sby
engine smtbmc yices
depth 2

[strategy pdr]
use sby
engine abc pdr
