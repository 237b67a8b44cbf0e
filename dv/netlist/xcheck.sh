#!/usr/bin/env bash
# usage: dv/netlist/xcheck.sh NETLIST TOP_MODULE BUILD_DIR
set -eu -o pipefail

netlist=$1
top=$2
build=$3
root=$(cd "$(dirname "$0")/../.." && pwd)
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
mkdir -p "$build"

# Port lists come from the netlist, which flattens every packed struct into one vector.
# Single-bit outputs and valid, ready, done, grant, pop, busy, free, full and room vectors
# are control outputs, and an unknown bit on one fails the test. Other outputs are
# counted, and those unknown in the last cycle are printed with an x on each unknown bit.
awk -v top="$top" '
  $0 ~ "^module " top "\\(" { inside = 1; next }
  inside && /^endmodule/ { exit }
  inside && /^ *(input|output) / {
    sub(/;$/, "")
    name = $NF
    range = (NF == 3) ? $2 " " : ""
    if (name == "clk_i" || name == "rst_ni") next
    if ($1 == "input") {
      print "reg " range name " = 0;" > ports
    } else {
      print "wire " range name ";" > ports
      control = range == "" || name ~ /(valid|ready|done|grant|gnt|pop|busy|free|full|can_rsv|irq|room)/
      if (control)
        print "if (^" name " === 1'\''bx) begin control_errors = control_errors + 1; " \
              "$display(\"cycle %0d: unknown control output " name " = %b\", cycle, " name "); end" > check
      else
        print "if (^" name " === 1'\''bx) begin data_unknown = data_unknown + 1; " \
              "if (cycle == CHECK_CYCLES - 1) $display(\"last cycle: data output " name \
              " unknown in bits %b\", " name " ^ " name "); end" > check
    }
    print "." name "(" name ")," > connect
  }
' ports="$build/lgn_xcheck_ports.vh" connect="$build/lgn_xcheck_connect.vh" \
  check="$build/lgn_xcheck_check.vh" "$netlist"
if [ ! -s "$build/lgn_xcheck_check.vh" ]; then
  echo "FAIL no output ports of $top found in $netlist"
  exit 1
fi

iverilog -g2005-sv -o "$build/xcheck.vvp" -DLGN_DUT="$top" -I "$build" -s lgn_xcheck_tb \
  "$root/dv/netlist/lgn_xcheck_tb.v" "$root/dv/netlist/lgn_macro_models.v" "$netlist" \
  "$cells"/asap7sc7p5t_{AO,OA,INVBUF,SIMPLE}_RVT_TT_201020.v "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v \
  2>&1 | tee "$build/iverilog.log"
vvp -n "$build/xcheck.vvp" | tee "$build/xcheck.log"
grep -q '^PASS$' "$build/xcheck.log"
