#!/usr/bin/env bash
# Builds the benches with Verilator and runs every test in dv/tests/list.txt (and
# dv/tests/perf/list.txt when present).
#
# usage: dv/run_tests.sh BUILD_DIR [NAME_PATTERN]
#
# A list line is "name bench sets seed [known]". bench is "top" for the top-level
# bench or "unit/<dir>" for a unit bench in dv/unit/<dir> (files.f and a file "top"
# naming its top module). LGN_DESIGN_F may name another file list for the design.
set -u

if [ $# -lt 1 ]; then
  echo "usage: $0 BUILD_DIR [NAME_PATTERN]" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "$1")
pattern=${2:-.}
jobs=${LGN_JOBS:-$(nproc)}
test_timeout=${LGN_TEST_TIMEOUT:-600}
mkdir -p "$build/logs"
cd "$root" || exit 2

# Warnings that the bench waives, each with its reason:
#   WIDTHTRUNC, WIDTHEXPAND: the bench mixes int and packed fields on purpose in its
#     models; the design's own lint runs with every warning on.
#   CASEINCOMPLETE: a default arm is not needed on the bench's state enums.
#   SYMRSVDWORD: a bench name that is also a C++ keyword is renamed by Verilator and
#     simulates the same.
#   CMPCONST: a checker compares a counter with its own maximum; the lint target reports
#     it, and it does not change what the simulation checks.
waivers="-Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-CASEINCOMPLETE -Wno-CMPCONST -Wno-SYMRSVDWORD"

design_files() {
  if [ -n "${LGN_DESIGN_F:-}" ]; then
    echo "-f $LGN_DESIGN_F"
  elif [ -f rtl/lgn_llc.f ]; then
    echo "-f rtl/lgn_llc.f"
    [ -f rtl/lgn_sim.f ] && echo "-f rtl/lgn_sim.f"
  else
    echo rtl/lgn_pkg.sv rtl/lib/*.sv rtl/*.sv rtl/chk/*.sv | tr ' ' '\n' | grep -v '^rtl/lgn_pkg.sv$' |
      sed '1i rtl/lgn_pkg.sv'
  fi
}

build_top() {
  local sets=$1
  local dir="$build/top_$sets"
  local defines=""
  local repl_model=""
  if [ -f dv/tb/lgn_repl_model.sv ]; then
    defines="$defines +define+LGN_REPL_MODEL"
    repl_model=dv/tb/lgn_repl_model.sv
  fi
  [ -f dv/tests/perf/lgn_perf_select.svh ] && defines="$defines +define+LGN_PERF_TESTS"
  # shellcheck disable=SC2046
  verilator --binary --timing --assert -j "$jobs" --x-assign unique --x-initial unique \
    $waivers $defines --top-module lgn_tb_top -GSETS="$sets" \
    -Idv/tb -Idv/tests --Mdir "$dir" -o Vlgn_tb_top \
    $(design_files) \
    dv/tb/lgn_clock_if.sv dv/tb/lgn_port_if.sv dv/tb/lgn_axi_if.sv dv/tb/lgn_apb_if.sv \
    $repl_model \
    dv/tb/lgn_tb_pkg.sv dv/tests/lgn_tests_pkg.sv dv/tb/lgn_tb_top.sv \
    >"$build/logs/build_top_$sets.log" 2>&1
}

build_unit() {
  local unit=$1
  local sets=$2
  local dir="$build/unit_${unit}_$sets"
  local top
  top=$(head -n1 "dv/unit/$unit/top" 2>/dev/null)
  [ -n "$top" ] || return 1
  verilator --binary --timing --assert -j "$jobs" --x-assign unique --x-initial unique \
    --top-module "$top" -GSETS="$sets" -Idv/unit/"$unit" --Mdir "$dir" -o Vtop \
    -f "dv/unit/$unit/files.f" >"$build/logs/build_unit_${unit}_$sets.log" 2>&1
}

lists="dv/tests/list.txt"
[ -f dv/tests/perf/list.txt ] && lists="$lists dv/tests/perf/list.txt"
for unit_list in dv/unit/*/list.txt; do
  [ -f "$unit_list" ] && lists="$lists $unit_list"
done

declare -A built
declare -a names benches setses seeds marks keys binaries

# BUILDS
count=0
while read -r name bench sets seed mark _; do
  case "$name" in '' | \#*) continue ;; esac
  echo "$name" | grep -Eq -- "$pattern" || continue

  if [ "$bench" = "top" ]; then
    key="top_$sets"
    binary="$build/top_$sets/Vlgn_tb_top"
  else
    unit=${bench#unit/}
    key="unit_${unit}_$sets"
    binary="$build/unit_${unit}_$sets/Vtop"
  fi
  if [ -z "${built[$key]:-}" ]; then
    if [ "$bench" = "top" ]; then build_top "$sets"; else build_unit "$unit" "$sets"; fi
    if [ $? -eq 0 ] && [ -x "$binary" ]; then built[$key]=ok; else built[$key]=fail; fi
  fi
  names[count]=$name
  seeds[count]=$seed
  marks[count]=${mark:-}
  keys[count]=$key
  binaries[count]=$binary
  count=$((count + 1))
done < <(cat $lists)

# RUNS
# Tests run in parallel, one process each, and are reported in list order.
run_one() {
  local index=$1 name=$2 seed=$3 binary=$4
  local log="$build/logs/$name.log"
  timeout "$test_timeout" "$binary" +TEST="$name" +SEED="$seed" +test="$name" +seed="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1
  echo $? >"$build/logs/$name.status"
}
export -f run_one
export build test_timeout

for ((index = 0; index < count; index++)); do
  rm -f "$build/logs/${names[index]}.status"
  if [ "${built[${keys[index]}]}" = ok ]; then
    printf '%s %s %s %s\n' "$index" "${names[index]}" "${seeds[index]}" "${binaries[index]}"
  fi
done | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

passed=0
failed=0
known_failed=0
blocking=0

for ((index = 0; index < count; index++)); do
  name=${names[index]}
  log="$build/logs/$name.log"
  if [ "${built[${keys[index]}]}" != ok ]; then
    result="FAIL"
    reason="build failed, see $build/logs/build_${keys[index]}.log"
  else
    status=$(cat "$build/logs/$name.status" 2>/dev/null || echo missing)
    # Unit benches may print "PASS <name>" in place of "TEST PASSED"
    if [ "$status" = 0 ] && ! grep -Eq "^(TEST FAILED|FAIL )|%Error|%Fatal" "$log" &&
      grep -Eq "^(TEST PASSED|PASS $name)\$" "$log"; then
      result="PASS"
      reason=""
    else
      result="FAIL"
      reason=$(grep -m1 -E '^(TEST FAILED|FAIL )|%Error|%Fatal' "$log" || true)
      [ -n "$reason" ] || reason="no result line (exit status $status)"
    fi
  fi

  if [ "$result" = "PASS" ]; then
    passed=$((passed + 1))
    echo "PASS $name"
  else
    failed=$((failed + 1))
    if [ "${marks[index]}" = "known" ]; then
      known_failed=$((known_failed + 1))
      echo "KNOWN-FAIL $name: $reason"
    else
      blocking=$((blocking + 1))
      echo "FAIL $name: $reason"
    fi
  fi
done

echo "$passed passed, $failed failed"
[ $blocking -eq 0 ]
