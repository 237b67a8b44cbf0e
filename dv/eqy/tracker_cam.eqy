[gold]
read_slang -D SYNTHESIS @gold@/rtl/lgn_pkg.sv @gold@/rtl/lgn_tracker_cam.sv @dv@/eqy/lgn_tracker_cam_env.sv --top lgn_tracker_cam_env
prep -top lgn_tracker_cam_env
flatten
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w
opt_clean

[gate]
read_slang -D SYNTHESIS @gate@/rtl/lgn_pkg.sv @gate@/rtl/lgn_tracker_cam.sv @dv@/eqy/lgn_tracker_cam_env.sv --top lgn_tracker_cam_env
prep -top lgn_tracker_cam_env
flatten
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 3 -n 2 -w
opt_clean

[match lgn_tracker_cam_env]
final-gold-match u_cam.lookup_line_q
final-gold-match u_cam.lookup_trk_q
gold-nomatch u_cam.*
gate-nomatch u_cam.*
gold-nomatch env_*
gate-nomatch env_*

[partition lgn_tracker_cam_env]
merge busy_*_o
merge order_*
merge vic_order_*
merge lookup_rsp_o lookup_rsp_o

[strategy pdr]
use sby
engine abc pdr
