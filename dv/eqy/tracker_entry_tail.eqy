[gold]
read_slang -D SYNTHESIS @gold@/rtl/lgn_pkg.sv @gold@/rtl/lgn_tracker_entry.sv @gold@/rtl/lgn_tracker_cam.sv @dv@/eqy/lgn_tracker_entry_env.sv --top lgn_tracker_entry_env
prep -top lgn_tracker_entry_env
flatten
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w
opt_clean

[gate]
read_slang -D SYNTHESIS @gate@/rtl/lgn_pkg.sv @gate@/rtl/lgn_tracker_entry.sv @gate@/rtl/lgn_tracker_cam.sv @dv@/eqy/lgn_tracker_entry_env.sv --top lgn_tracker_entry_env
prep -top lgn_tracker_entry_env
flatten
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w
opt_clean

[match lgn_tracker_entry_env]
final-gold-match u_entry.state_q
final-gold-match u_entry.attr_q
final-gold-match u_entry.vic_line_q
final-gold-match u_cam.lookup_valid_q
final-gold-match u_cam.lookup_line_q
final-gold-match u_cam.lookup_trk_q
final-gold-match u_cam.rsp_q
final-gold-match observed_q
gold-nomatch u_entry.*
gate-nomatch u_entry.*
gold-nomatch u_cam.*
gate-nomatch u_cam.*
gold-nomatch entry_observed
gate-nomatch entry_observed
gold-nomatch entry_tail
gate-nomatch entry_tail
gold-nomatch cam_*
gate-nomatch cam_*
gold-nomatch out_kind
gate-nomatch out_kind

[partition lgn_tracker_entry_env]
merge observed_*

[strategy sat]
use sat
depth 2
noapply lgn_tracker_entry_env.observed_o
noapply lgn_tracker_entry_env.u_cam.rsp_q.0
noapply lgn_tracker_entry_env.u_cam.rsp_q.15
noapply lgn_tracker_entry_env.u_entry.state_q

[strategy pdr]
use sby
engine abc pdr
xprop off
