#!/usr/bin/env bash
# Builds the replacement unit testbench and runs the lines of list.txt.
# Usage: run.sh BUILD_DIR [TEST_NAME]
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:?usage: run.sh BUILD_DIR [TEST_NAME]}
only=${2:-}
mkdir -p "$build"
passed=0
failed=0

while read -r name bench sets seed known; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "$only" && "$name" != "$only" ]] && continue
  obj="$build/repl_$sets"
  if [[ ! -x "$obj/Vlgn_repl_tb" ]]; then
    (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -f dv/unit/repl/files.f rtl/lib/lgn_sim_dpi.cpp --top-module "$(cat dv/unit/repl/top)" -GSETS="$sets" \
      -Mdir "$obj" -j 4 > "$build/build_$sets.log" 2>&1) || {
      echo "BUILD FAILED at $sets sets, see $build/build_$sets.log"
      exit 2
    }
  fi
  log="$build/$name.log"
  timeout 600 "$obj/Vlgn_repl_tb" +test="$name" +seed="$seed" > "$log" 2>&1
  status=$?
  if [[ $status -eq 0 ]] && grep -qx "PASS $name" "$log" && ! grep -qE "^(FAIL |ERROR|%Error|%Fatal)" "$log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name${known:+ (known issue)}, see $log"
    failed=$((failed + 1))
  fi
done < "$root/dv/unit/repl/list.txt"

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
