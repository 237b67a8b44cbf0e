#!/usr/bin/env bash
# Builds the benches with Verilator and runs every test in dv/tests/list.txt,
# dv/tests/perf/list.txt and dv/unit/*/list.txt.
#
# usage: dv/run_tests.sh BUILD_DIR [NAME_PATTERN]
#
# A list line is "name bench sets seed [known] [cycles=N] [replays]". bench is "top" for
# the top-level bench or "unit/<dir>" for a unit bench in dv/unit/<dir> (files.f and a file
# "top" naming its top module). cycles=N sets the top-level bench's cycle budget in place
# of its default. replays prints the quota replay rate of every slice from the test's log. Each bench is built once per sets value and shared by every list.
# LGN_DESIGN_F may name another file list for the design. LGN_BUILD_ONLY=1 builds the
# benches and runs no test. LGN_SKIP_BUILD=1 runs the tests on the benches already built
# in BUILD_DIR. LGN_UNIT_FLAGS adds Verilator options to the unit bench builds, and
# LGN_UNIT_JOBS and LGN_UNIT_OPT set their compiler jobs and optimization. LGN_TOP_FLAGS
# adds Verilator options to the top-level bench builds, LGN_BLOCK_FLAGS to their slice
# block alone, and LGN_OPT_FAST sets their optimization. LGN_TEST_TIMES names another
# file of expected test times in place of dv/test_times.txt. LGN_JOBS_FILE names a file that holds the number of tests to run at
# once, read again before each test starts, so that a caller can hand the runner more
# cores once its other work has ended.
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
#   UNOPTFLAT: the wrapper of the hierarchical slice block makes every output depend on
#     every input, so the slice's responses and the distributor's pops look like a loop.
#     Verilator settles it by evaluating the loop again, and the lint targets, which see
#     the whole design, check for real loops.
waivers="-Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-CASEINCOMPLETE -Wno-CMPCONST -Wno-SYMRSVDWORD"
waivers="$waivers -Wno-UNOPTFLAT"

# Verilator's generated code goes through ccache when it is installed, so that a block
# whose C++ has not changed is not compiled again.
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
  # Verilator's makefiles use a precompiled header, which ccache accepts only with these
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# Optimization of the simulation model's code. The slice's evaluation is a few functions
# of thousands of lines each, which gcc takes three to six times longer to compile at -O2
# than at -O1, and the -O1 model runs the tests slightly faster.
opt_fast=${LGN_OPT_FAST:--O1}

# The top-level benches are verilated without Verilator's data-flow optimizer. On the
# 512-set coverage bench it made the slice's C++ larger and slower: without it the build
# takes 30% less CPU time and the tests we compared 17 to 30% less, with the same logs.
# The random initial values fall on other flops with it, so a coverage point that only a
# random start state reaches can come and go.
top_dfg=-fno-dfg

# Verilator's runtime library is compiled at -Os by default. Its coverage code registers
# every point of the eight slices when a test starts and writes them at $finish, which
# takes about 1.5 s of CPU time a test on the top-level coverage bench, and about 0.95 s
# when the library is compiled at -O2.
opt_global=-O2

# The unit tests take seconds, so their benches are compiled without optimization, which
# halves their build time. Verilator's data-flow optimizer is left out as well, because
# the compiler takes two to three times longer on the code that it generates for the
# data array and slice benches.
unit_opt=${LGN_UNIT_OPT:--O0}
unit_dfg=-fno-dfg

# The slow code of the unit benches is compiled without optimization, as by default, but
# with -O0 named, so that the fast and slow precompiled headers are built by the same
# command and the second is taken from the compiler cache. LGN_UNIT_OPT_SLOW replaces it.
unit_opt_slow=${LGN_UNIT_OPT_SLOW--O0}

# Fault-injection store shared by every RAM model
fault_store=rtl/lib/lgn_sim_dpi.cpp

# COVERAGE
# LGN_COVERAGE=1 builds every bench with line, branch and covergroup points and writes
# one coverage database a test into BUILD_DIR/coverage, which make coverage merges.
coverage_flags=""
coverage_design=""
coverage_top=""
if [ "${LGN_COVERAGE:-0}" = 1 ]; then
  coverage_flags="--coverage-line --coverage-user dv/coverage/lgn_cov.vlt"
  [ -f dv/coverage/lgn_cov.f ] && coverage_design="-f dv/coverage/lgn_cov.f"
  coverage_top="-CFLAGS -DVL_USER_FINISH dv/coverage/lgn_cov_finish.cpp"
  mkdir -p "$build/coverage"
fi

design_files() {
  if [ -n "${LGN_DESIGN_F:-}" ]; then
    echo "-f $LGN_DESIGN_F"
  else
    echo "-f rtl/lgn_llc.f -f rtl/lgn_sim.f"
  fi
  echo "$coverage_design"
}

# The eight slices share one model: lgn_slice is a hierarchical block (dv/lgn_sim.vlt),
# verilated and compiled once. dv/verilate_block.sh verilates the block from the design
# files alone. The small C++ files of the bench classes and the slow code are joined into
# a few groups, because each file costs more than half a second of CPU time to load the
# precompiled header, whatever its size.
build_top() {
  local sets=$1
  local top_jobs=$2
  local dir="$build/top_$sets"
  local defines=""
  local bench_files=(dv/tb/lgn_clock_if.sv dv/tb/lgn_port_if.sv dv/tb/lgn_axi_if.sv
    dv/tb/lgn_apb_if.sv)
  if [ -f dv/tb/lgn_repl_model.sv ]; then
    defines="$defines +define+LGN_REPL_MODEL"
    bench_files+=(dv/tb/lgn_repl_model.sv)
  fi
  bench_files+=(dv/tb/lgn_tb_pkg.sv dv/tests/lgn_tests_pkg.sv dv/tb/lgn_tb_top.sv)
  [ -f dv/tests/perf/lgn_perf_select.svh ] && defines="$defines +define+LGN_PERF_TESTS"
  # shellcheck disable=SC2046
  MAKEFLAGS="${MAKEFLAGS:-} VM_HIER_VERILATOR=$root/dv/verilate_block.sh OPT_FAST=$opt_fast OPT_GLOBAL=$opt_global" \
    LGN_BENCH_FILES="${bench_files[*]}" \
    verilator --binary --timing --assert -j "$top_jobs" --x-assign unique --x-initial unique \
    --hierarchical dv/lgn_sim.vlt --output-groups 4 $top_dfg \
    $waivers $defines $coverage_flags $coverage_top ${LGN_TOP_FLAGS:-} \
    --top-module lgn_tb_top -GSETS="$sets" \
    -Idv/tb -Idv/tests --Mdir "$dir" -o Vlgn_tb_top \
    $(design_files) $fault_store "${bench_files[@]}" >"$build/logs/build_top_$sets.log" 2>&1
}

build_unit() {
  local unit=$1
  local sets=$2
  local unit_jobs=$3
  local dir="$build/unit_${unit}_$sets"
  local top
  top=$(head -n1 "dv/unit/$unit/top" 2>/dev/null)
  [ -n "$top" ] || return 1
  local unit_cover=""
  [ -n "$coverage_flags" ] && [ -f "dv/coverage/unit_$unit.f" ] && unit_cover="-f dv/coverage/unit_$unit.f"
  # Library modules that a bench's file list leaves out are found by name in rtl/lib
  MAKEFLAGS="${MAKEFLAGS:-} OPT_FAST=$unit_opt OPT_SLOW=$unit_opt_slow OPT_GLOBAL=$unit_opt" \
    verilator --binary --timing --assert -j "$unit_jobs" --x-assign unique --x-initial unique \
    $unit_dfg --top-module "$top" -GSETS="$sets" -Idv/unit/"$unit" -y rtl/lib --Mdir "$dir" -o Vtop \
    ${LGN_UNIT_FLAGS:-} $coverage_flags -f "dv/unit/$unit/files.f" $unit_cover $fault_store \
    >"$build/logs/build_unit_${unit}_$sets.log" 2>&1
}

lists="dv/tests/list.txt"
[ -f dv/tests/perf/list.txt ] && lists="$lists dv/tests/perf/list.txt"
for unit_list in dv/unit/*/list.txt; do
  [ -f "$unit_list" ] && lists="$lists $unit_list"
done

declare -A built
declare -a names setses seeds marks budgets replays keys binaries build_keys

# TEST LIST
count=0
while read -r name bench sets seed rest; do
  case "$name" in '' | \#*) continue ;; esac
  echo "$name" | grep -Eq -- "$pattern" || continue

  mark=""
  budget=""
  replay=""
  for field in $rest; do
    case "$field" in
      known) mark=known ;;
      cycles=*) budget=${field#cycles=} ;;
      replays) replay=1 ;;
    esac
  done

  if [ "$bench" = "top" ]; then
    key="top_$sets"
    binary="$build/top_$sets/Vlgn_tb_top"
  else
    key="unit_${bench#unit/}_$sets"
    binary="$build/$key/Vtop"
  fi
  if [ -z "${built[$key]:-}" ]; then
    built[$key]=pending
    build_keys+=("$key")
  fi
  names[count]=$name
  seeds[count]=$seed
  marks[count]=$mark
  budgets[count]=$budget
  replays[count]=$replay
  keys[count]=$key
  binaries[count]=$binary
  count=$((count + 1))
done < <(cat $lists)

# BUILDS
# The top-level benches build first, one after another with every compiler job, the
# bench with the most tests first so that most of the tests can start early. Verilator's
# runtime library is then compiled once and the second bench takes it from the compiler
# cache. The unit benches are small and build after them, as many at once as there are
# jobs, beside the top-level tests. The first of them builds alone, so that the others
# take their runtime library, which differs from the top-level one, from the compiler
# cache. Each build leaves ok or fail in logs/build_KEY.result for the test feed below.
top_keys=()
unit_keys=()
for key in "${build_keys[@]}"; do
  rm -f "$build/logs/build_$key.result"
  case "$key" in
    top_*) top_keys+=("$key") ;;
    *) unit_keys+=("$key") ;;
  esac
done
if [ ${#top_keys[@]} -ne 0 ]; then
  mapfile -t top_keys < <(for key in "${top_keys[@]}"; do
    printf '%s %s\n' "$(printf '%s\n' "${keys[@]}" | grep -cx "$key")" "$key"
  done | sort -k1,1nr -k2,2 | awk '{ print $2 }')
fi
unit_builds=$((${#unit_keys[@]} > 0 ? ${#unit_keys[@]} : 1))
unit_jobs=${LGN_UNIT_JOBS:-$(((jobs + unit_builds - 1) / unit_builds))}

bench_binary() {
  case "$1" in
    top_*) echo "$build/$1/Vlgn_tb_top" ;;
    *) echo "$build/$1/Vtop" ;;
  esac
}

build_one() {
  local key=$1 build_jobs=$2 status=0 rest
  if [ "${LGN_SKIP_BUILD:-0}" != 1 ]; then
    case "$key" in
      top_*) build_top "${key#top_}" "$build_jobs" ;;
      *)
        rest=${key#unit_}
        build_unit "${rest%_*}" "${rest##*_}" "$build_jobs"
        ;;
    esac
    status=$?
  fi
  if [ $status -eq 0 ] && [ -x "$(bench_binary "$key")" ]; then
    echo ok >"$build/logs/build_$key.result"
  else
    echo fail >"$build/logs/build_$key.result"
  fi
}

(
  for key in "${top_keys[@]}"; do
    build_one "$key" "$jobs"
  done
  running=0
  for key in "${unit_keys[@]}"; do
    if [ "$key" = "${unit_keys[0]}" ]; then
      build_one "$key" "$unit_jobs"
      continue
    fi
    if [ $running -ge "$jobs" ]; then
      wait -n
      running=$((running - 1))
    fi
    build_one "$key" "$unit_jobs" &
    running=$((running + 1))
  done
  wait
) &
builder=$!

if [ "${LGN_BUILD_ONLY:-0}" = 1 ]; then
  wait "$builder"
  failed_builds=0
  for key in "${build_keys[@]}"; do
    result=$(cat "$build/logs/build_$key.result" 2>/dev/null || echo fail)
    echo "BUILD $result $key"
    [ "$result" = ok ] || failed_builds=$((failed_builds + 1))
  done
  exit $((failed_builds > 0))
fi

# RUNS
# Tests run in parallel, one process each, and are reported in list order. They start
# longest first, by the CPU seconds in dv/test_times.txt, and a test missing from that
# file counts as the longest. A test is handed to a free slot only, so that a long test
# whose bench finishes building late is not queued behind the short ones.
times_file=${LGN_TEST_TIMES:-dv/test_times.txt}
declare -A expected
if [ -f "$times_file" ]; then
  while read -r name seconds _; do
    case "$name" in '' | \#*) continue ;; esac
    expected[$name]=$seconds
  done <"$times_file"
fi

run_one() {
  local index=$1 name=$2 seed=$3 binary=$4 budget=$5
  local log="$build/logs/$name.log"
  local extra=()
  [ "$budget" != "-" ] && extra+=("+CYCLES=$budget")
  [ "${LGN_COVERAGE:-0}" = 1 ] && extra+=("+verilator+coverage+file+$build/coverage/$name.dat")
  # The limit counts CPU seconds, so that a loaded machine does not end a test that is
  # within its cycle budget. A test that stops running is ended at four times the limit.
  (
    ulimit -t "$test_timeout"
    exec timeout $((test_timeout * 4)) "$binary" +TEST="$name" +SEED="$seed" +test="$name" \
      +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 "${extra[@]}"
  ) >"$log" 2>&1
  echo $? >"$build/logs/$name.status"
  touch "$finished/$index"
}
finished=$(mktemp -d "$build/logs/finished.XXXXXX")
export -f run_one
export build test_timeout finished

order=$(
  for ((index = 0; index < count; index++)); do
    rm -f "$build/logs/${names[index]}.status"
    printf '%s %s\n' "${expected[${names[index]}]:-1000000}" "$index"
  done | sort -k1,1gr -k2,2n | awk '{ print $2 }'
)

# Tests at once: LGN_JOBS, or the number in LGN_JOBS_FILE while that file holds one
max_slots=$jobs
if [ -n "${LGN_JOBS_FILE:-}" ]; then
  max_slots=$(($(nproc) > jobs ? $(nproc) : jobs))
fi
test_slots() {
  local slots=""
  [ -z "${LGN_JOBS_FILE:-}" ] || slots=$(cat "$LGN_JOBS_FILE" 2>/dev/null)
  if [[ "$slots" =~ ^[1-9][0-9]*$ ]]; then
    echo $((slots < max_slots ? slots : max_slots))
  else
    echo "$jobs"
  fi
}

declare -A ready
emitted=0
for index in $order; do
  key=${keys[index]}
  while [ -z "${ready[$key]:-}" ]; do
    if [ -f "$build/logs/build_$key.result" ]; then
      ready[$key]=$(cat "$build/logs/build_$key.result")
    else
      sleep 2
    fi
  done
  [ "${ready[$key]}" = ok ] || continue
  while [ $((emitted - $(find "$finished" -type f | wc -l))) -ge "$(test_slots)" ]; do
    sleep 1
  done
  printf '%s %s %s %s %s\n' "$index" "${names[index]}" "${seeds[index]}" \
    "${binaries[index]}" "${budgets[index]:--}"
  emitted=$((emitted + 1))
done | xargs -P "$max_slots" -L 1 bash -c 'run_one "$@"' _
wait "$builder"
rm -rf "$finished"

for key in "${build_keys[@]}"; do
  built[$key]=$(cat "$build/logs/build_$key.result" 2>/dev/null || echo fail)
done

# CPU seconds of every test of this run, in the form of dv/test_times.txt
for ((index = 0; index < count; index++)); do
  seconds=$(grep -oE 'cpu [0-9.]+ s on' "$build/logs/${names[index]}.log" 2>/dev/null |
    awk '{ print int($2 + 0.5) }')
  [ -n "$seconds" ] && echo "${names[index]} $seconds"
done >"$build/test_times.txt"

passed=0
failed=0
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
    elif [ "$status" = 124 ] || [ "$status" = 137 ] || [ "$status" = 152 ]; then
      # The test's own cycle watchdog should have ended it first
      result="FAIL"
      reason="limit of $test_timeout CPU seconds"
      [ "$status" = 124 ] && reason="wall-clock limit of $((test_timeout * 4)) s"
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
      echo "KNOWN-FAIL $name: $reason"
    else
      blocking=$((blocking + 1))
      echo "FAIL $name: $reason"
    fi
  fi

  # The tag pipeline's bound checker prints "quota replays: N of M lookups" for its slice
  # at the end of the simulation. A build without that line is reported, not failed.
  if [ -n "${replays[index]}" ]; then
    if grep -qE 'quota replays: [0-9]+ of [0-9]+ lookups' "$log" 2>/dev/null; then
      grep -E 'quota replays: [0-9]+ of [0-9]+ lookups' "$log" | awk -v name="$name" '{
        for (field = 1; field < NF; field++)
          if ($field == "replays:") { replayed = $(field + 1); lookups = $(field + 3) }
        rate = (lookups > 0) ? 100 * replayed / lookups : 0
        printf "  %s: %s (%.2f%% replayed)\n", name, $0, rate
      }'
    else
      echo "  $name: replay count not available"
    fi
  fi
done

echo "$passed passed, $failed failed"
[ $blocking -eq 0 ]
