#!/usr/bin/env bash
# usage: dv/netlist/compare_folding.sh NETLIST TOP_MODULE BUILD_DIR [CYCLES]
set -eu -o pipefail

netlist=$1
top=$2
build=$3
cycles=${4:-4000}
root=$(cd "$(dirname "$0")/../.." && pwd)
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
comb_cells=$(printf "$cells/asap7sc7p5t_%s_RVT_TT_201020.v " AO OA INVBUF SIMPLE)
mkdir -p "$build"

python3 "$root/dv/netlist/fold_cells.py" $comb_cells --netlist "$netlist" "$build/folded.v"
# A hierarchical netlist names its submodules with escaped identifiers, which are renamed too
sed -e "s/^module $top(/module folded_$top(/" -e 's/^\(module \|\s\+\)\\lgn_/\1\\folded_lgn_/' \
  "$build/folded.v" > "$build/folded_renamed.v"

# PORTS
# Every input but the clock and reset takes new random bits each cycle, and every output of
# the two netlists must match bit for bit, unknown bits included.
awk -v top="$top" '
  $0 ~ "^module " top "\\(" { inside = 1; next }
  inside && /^endmodule/ { exit }
  inside && /^ *(input|output) / {
    sub(/;$/, "")
    name = $NF
    range = (NF == 3) ? $2 " " : ""
    width = 1
    if (NF == 3) {
      split($2, bounds, /[\[\]:]/)
      width = bounds[2] - bounds[3] + 1
    }
    if (name == "clk_i" || name == "rst_ni") next
    if ($1 == "input") {
      print "reg " range name ";" > ports
      print name " = {" int(width / 32) + 1 "{$random}};" > drive
      print "." name "(" name ")," > model
      print "." name "(" name ")," > folded
    } else {
      print "wire " range "model_" name ";" > ports
      print "wire " range "folded_" name ";" > ports
      print "." name "(model_" name ")," > model
      print "." name "(folded_" name ")," > folded
      print "if (model_" name " !== folded_" name ") begin errors = errors + 1; " \
            "if (errors <= 10) $display(\"cycle %0d: " name " model %b folded %b\", cycle, model_" \
            name ", folded_" name "); end" > check
    }
  }
' ports="$build/lgn_compare_ports.vh" drive="$build/lgn_compare_drive.vh" \
  check="$build/lgn_compare_check.vh" model="$build/lgn_compare_model.vh" \
  folded="$build/lgn_compare_folded.vh" "$netlist"
if [ ! -s "$build/lgn_compare_check.vh" ]; then
  echo "FAIL no output ports of $top found in $netlist"
  exit 1
fi

iverilog -g2005-sv -o "$build/compare.vvp" -DLGN_DUT="$top" -DLGN_FOLDED="folded_$top" -I "$build" -s lgn_fold_compare_tb -Plgn_fold_compare_tb.CYCLES="$cycles" \
  "$root/dv/netlist/lgn_fold_compare_tb.v" "$root/dv/netlist/lgn_macro_models.v" "$netlist" \
  "$build/folded_renamed.v" $comb_cells "$cells/asap7sc7p5t_SEQ_RVT_TT_220101.v" \
  2> "$build/iverilog.log" || { cat "$build/iverilog.log"; exit 1; }
vvp -n "$build/compare.vvp" | tee "$build/compare.log"
grep -q '^PASS$' "$build/compare.log"
