-Wno-WIDTHTRUNC
-Wno-WIDTHEXPAND
-Wno-CMPCONST
-GTRACKERS=9
rtl/lgn_pkg.sv
rtl/lib/lgn_ecc_pkg.sv
rtl/lib/lgn_fault_pkg.sv
rtl/lib/lgn_fifo.sv
rtl/lib/lgn_rr_arb.sv
rtl/lgn_tracker_age.sv
rtl/lgn_tracker_cam.sv
rtl/lgn_tracker_slot.sv
rtl/lgn_tracker_entry.sv
rtl/lgn_tracker_issue.sv
rtl/lgn_tracker_err.sv
rtl/lgn_tracker.sv
rtl/chk/lgn_fifo_chk.sv
rtl/chk/lgn_rr_arb_chk.sv
rtl/chk/lgn_tracker_chk.sv
+incdir+dv/unit/tracker
dv/unit/tracker/tb_tracker.sv
