[tasks]
walk
walk_full
walk_cover

[options]
walk: mode prove
walk: depth 4
walk_full: mode prove
walk_full: depth 4
walk_cover: mode cover
walk_cover: depth 36
walk_cover: vcd off

[engines]
walk: smtbmc bitwuzla
walk_full: smtbmc bitwuzla
walk_cover: smtbmc --stbv yices

[script]
walk: read_slang -D SYNTHESIS lgn_pkg.sv lgn_fifo.sv lgn_maint.sv lgn_maint_walk_fv.sv --top lgn_maint_walk_fv
walk_full: read_slang -D SYNTHESIS lgn_pkg.sv lgn_fifo.sv lgn_maint.sv lgn_maint_walk_fv.sv --top lgn_maint_walk_fv -G SETS=2048 -G WAYS=16 -G TRACKERS=64
walk_cover: read_slang -D SYNTHESIS lgn_pkg.sv lgn_fifo.sv lgn_maint.sv lgn_maint_walk_fv.sv --top lgn_maint_walk_fv
prep -top lgn_maint_walk_fv
async2sync
chformal -lower

[files]
rtl/lgn_pkg.sv
rtl/lib/lgn_fifo.sv
rtl/lgn_maint.sv
formal/maint/lgn_maint_walk_fv.sv
