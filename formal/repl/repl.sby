[tasks]
part_0_3 part part_range
part_4_7 part part_range
part_8_11 part part_range
part_12_15 part part_range
part_count part
victim
least

[options]
mode prove
part: depth 2
victim: depth 4
least: depth 2

[engines]
smtbmc bitwuzla

[script]
part_0_3: read_slang lgn_pkg.sv lgn_repl_part.sv lgn_repl_part_fv.sv --top lgn_repl_part_fv -G FIRST_PART=0 -G LAST_PART=3
part_4_7: read_slang lgn_pkg.sv lgn_repl_part.sv lgn_repl_part_fv.sv --top lgn_repl_part_fv -G FIRST_PART=4 -G LAST_PART=7
part_8_11: read_slang lgn_pkg.sv lgn_repl_part.sv lgn_repl_part_fv.sv --top lgn_repl_part_fv -G FIRST_PART=8 -G LAST_PART=11
part_12_15: read_slang lgn_pkg.sv lgn_repl_part.sv lgn_repl_part_fv.sv --top lgn_repl_part_fv -G FIRST_PART=12 -G LAST_PART=15
part_count: read_slang -D LGN_FV_COUNT lgn_pkg.sv lgn_repl_part.sv lgn_repl_part_fv.sv --top lgn_repl_part_fv
part: prep -top lgn_repl_part_fv
part_range: cutpoint lgn_repl_part_fv/w:u_part.removed_count
victim: read_slang lgn_pkg.sv lgn_repl_victim.sv lgn_repl_victim_fv.sv --top lgn_repl_victim_fv
victim: prep -top lgn_repl_victim_fv
least: read_slang -D LGN_FV_LEAST lgn_pkg.sv lgn_repl_victim.sv lgn_repl_victim_fv.sv --top lgn_repl_victim_fv
least: prep -top lgn_repl_victim_fv

[files]
rtl/lgn_pkg.sv
rtl/lgn_repl_victim.sv
rtl/lgn_repl_part.sv
formal/repl/lgn_repl_part_fv.sv
formal/repl/lgn_repl_victim_fv.sv
