[gold]
read_slang -D SYNTHESIS @gold@/rtl/lgn_pkg.sv @gold@/rtl/lgn_tracker_entry.sv @dv@/eqy/lgn_tracker_entry_join_env.sv --top lgn_tracker_entry_join_env
prep -top lgn_tracker_entry_join_env
flatten
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w
opt_clean

[gate]
read_slang -D SYNTHESIS @gate@/rtl/lgn_pkg.sv @gate@/rtl/lgn_tracker_entry.sv @dv@/eqy/lgn_tracker_entry_join_env.sv --top lgn_tracker_entry_join_env
prep -top lgn_tracker_entry_join_env
flatten
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w
opt_clean

[match lgn_tracker_entry_join_env]
final-gold-match u_entry.state_q
final-gold-match u_entry.entry_q
final-gold-match u_entry.attr_q
final-gold-match u_entry.vic_line_q
final-gold-match observed_q
gold-nomatch u_entry.*
gate-nomatch u_entry.*
gold-nomatch entry_observed
gate-nomatch entry_observed
gold-nomatch out_kind
gate-nomatch out_kind
gold-nomatch out_join
gate-nomatch out_join

[strategy sat]
use sat
depth 3
