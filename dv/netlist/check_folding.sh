#!/usr/bin/env bash
# usage: dv/netlist/check_folding.sh BUILD_DIR FLOP_MODELS CELL_MODELS...
set -eu -o pipefail

build=$1
seq_cells=$2
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$build"

# Yosys reads neither the conditional paths of a specify block nor the flop primitives
# that some of these files carry, and neither takes part in a combinational function.
sed -e '/^\s*specify\s*$/,/^\s*endspecify\s*$/d' -e '/^primitive /,/^endprimitive/d' "$@" \
  > "$build/cells_plain.v"
python3 "$root/dv/netlist/fold_cells.py" "$@" --library "$build/folded.v"
sed 's/^module \(\S*\) (/module folded_\1 (/' "$build/folded.v" > "$build/folded_renamed.v"

# EQUIVALENCE
# Every folded cell against the platform's model, output by output
cells=$(sed -n 's/^module folded_\(\S*\) (.*/\1/p' "$build/folded_renamed.v")
{
  echo "read_verilog $build/cells_plain.v $build/folded_renamed.v"
  echo "proc"
  for cell in $cells; do
    echo "equiv_make $cell folded_$cell equiv_$cell"
  done
  echo "equiv_simple"
  echo "equiv_status -assert"
} > "$build/check_folding.ys"
yosys -q -l "$build/check_folding.log" "$build/check_folding.ys"

# A cell whose outputs found no partner would pass the assertion without a proof
count=$(echo "$cells" | wc -w)
proved=$(grep -c '^Found [0-9]* unproven \$equiv cells .* in equiv_' "$build/check_folding.log" || true)
if [ "$proved" -ne "$count" ]; then
  echo "FAIL $proved of $count folded cells compared with their models"
  exit 1
fi
echo "PASS $count folded cells proved equal to their models"

# FLOPS
# Yosys cannot read the flops' table primitives, so every flop cell of the platform that the
# folding handles is simulated beside its folded form in Icarus, in the form that synthesis
# leaves: clocked from one net, with the asynchronous reset or set live and the other pin
# on a tie cell. This compares, it does not prove.
flops=$(sed -n 's/^module \(DFF\(ASR\)\?[HL]QN\?x\w*_ASAP7_75t_R\) .*/\1/p' "$seq_cells")
awk -v flops="$flops" '
  function pin(name, net, last) { printf "    .%s(%s)%s\n", name, net, last ? "" : "," }
  BEGIN {
    count = split(flops, cell, " ")
    for (index_ = 1; index_ <= count; index_++) {
      asr = cell[index_] ~ /^DFFASR/
      for (variant = 0; variant <= asr; variant++) bits++
    }
    print "module flop_cells(clk, d, resetn, setn, q);"
    print "  input clk;"
    print "  input resetn;"
    print "  input setn;"
    printf "  input [%d:0] d;\n  output [%d:0] q;\n  wire tie_high;\n", bits - 1, bits - 1
    print "  TIEHIx1_ASAP7_75t_R tie (\n    .H(tie_high)\n  );"
    bit = 0
    for (index_ = 1; index_ <= count; index_++) {
      asr = cell[index_] ~ /^DFFASR/
      for (variant = 0; variant <= asr; variant++) {
        printf "  %s flop_%d (\n", cell[index_], bit
        pin("CLK", "clk")
        pin("D", "d[" bit "]")
        if (asr) {
          pin("RESETN", variant ? "tie_high" : "resetn")
          pin("SETN", variant ? "setn" : "tie_high")
        }
        pin(cell[index_] ~ /QNx/ ? "QN" : "Q", "q[" bit "]", 1)
        print "  );"
        bit++
      }
    }
    print "endmodule"
    print bits > "/dev/stderr"
  }' > "$build/flop_cells.v" 2> "$build/flop_count"
python3 "$root/dv/netlist/fold_cells.py" "$@" --netlist "$build/flop_cells.v" "$build/flop_cells_folded.v"
sed 's/^module flop_cells(/module folded_flop_cells(/' "$build/flop_cells_folded.v" > "$build/flop_cells_renamed.v"
iverilog -g2005-sv -o "$build/flops.vvp" -DLGN_FLOPS="$(cat "$build/flop_count")" -s lgn_fold_flop_tb \
  "$root/dv/netlist/lgn_fold_flop_tb.v" "$build/flop_cells.v" "$build/flop_cells_renamed.v" \
  "$@" "$seq_cells" 2> "$build/flops_iverilog.log" || { cat "$build/flops_iverilog.log"; exit 1; }
vvp -n "$build/flops.vvp" | tee "$build/flops.log"
grep -q '^PASS$' "$build/flops.log"
