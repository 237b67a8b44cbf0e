[tasks]
part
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
part: read_slang lgn_pkg.sv lgn_repl_part.sv lgn_repl_part_fv.sv --top lgn_repl_part_fv
part: prep -top lgn_repl_part_fv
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
