#!/usr/bin/env bash
# Mutant table: draw one-line RTL faults, or run the drawn faults against their checks.
#
#   scripts/mutants.sh draw COUNT   append COUNT new rows to dv/mutants.tsv
#   scripts/mutants.sh run DIR [ID] apply each row (or the rows whose id matches the
#                                   pattern ID) to a copy under DIR and run its check,
#                                   keeping the top-level benches when MUTANT_KEEP is set
#
# Rows are deliberate test bugs. Each is applied to a copy of the repository, never to the
# product. The test column of a row names what runs it:
#   <test>    a unit test from dv/unit/*/list.txt or a top-level test from dv/tests, which
#             must pass on the design and fail on the mutant, by its verdict, its cycle
#             watchdog or a bound assertion
#   eqy:NAME  an equivalence proof by dv/eqy/NAME.eqy between the design and the mutant
#   waived    not run, with the reason in the notes (at most two rows)
#   retired   not run, because the job of its line has left the design; the notes name the
#             commit that removed it and what took its place
#   -         no test yet, with the reason in the notes
# A row is never removed or drawn again. When the design rewrites its line, the same fault
# moves to the line that now does that job, and until then the row counts as gone.
# A row whose notes begin with "known:" is a survivor that no test kills yet. It is still
# run and reported, and does not fail the run, like a test marked known in a list.
# MUTANT_JOBS rows run at once (one per core by default). MUTANT_TOP_JOBS limits the
# top-level rows that build at once (MUTANT_JOBS by default), each with MUTANT_BUILD_JOBS
# compiler jobs (one by default), and MUTANT_BUILD_WRAPPER, when set, is a command that
# the run's top-level builds run under, all in one call.
set -euo pipefail
cd "$(dirname "$0")/.."

SCRIPT=$(realpath scripts/mutants.sh)
TABLE=dv/mutants.tsv
SEED_TEXT="logone-llc mutant draw"
WAIVER_LIMIT=2

# Operators in a fixed order: a line takes the first one that applies.
OPERATORS=(
  ' == / != '
  ' != / == '
  ' && / || '
  ' || / && '
  ' < / <= '
  ' > / >= '
  " 1'b1/ 1'b0"
  " 1'b0/ 1'b1"
  ' + 1/ - 1'
  ' - 1/ + 1'
  ' & / | '
  ' | / & '
  ' ^ / | '
  '(!/('
  ' ~/ '
)

control_line() {
  grep -qE 'valid|ready|state|pop|push|grant|gnt|busy|free|wake|owed|credit|done|hit|full|empty|stall' <<<"$1"
}

# Table rows without comments and the header
table_rows() {
  grep -vP '^(#|id\t)' "$TABLE"
}

draw() {
  local count=$1
  local next_id=1
  if [ -f "$TABLE" ]; then
    next_id=$(($(table_rows | cut -f1 | tr -d M | sort -n | tail -n1) + 1))
  else
    printf 'id\tfile\tline\tkind\told\tnew\ttest\tnotes\n' >"$TABLE"
  fi

  local candidates
  candidates=$(mktemp)
  for file in rtl/lgn_*.sv rtl/lib/lgn_*.sv; do
    case "$file" in rtl/lgn_pkg.sv | rtl/lib/lgn_fault_pkg.sv) continue ;; esac
    grep -nE "(assign|<=|=).*(==|!=|&&|\|\||<|>|1'b[01]|\+ 1|- 1| & | \| | \^ |\(!| ~)" "$file" |
      grep -vE '^\s*[0-9]+:\s*(//|for |localparam )' |
      while IFS=: read -r number text; do
        local kind=data
        control_line "$text" && kind=control
        # A line that a row already holds is not drawn again
        if ! table_rows | awk -F'\t' -v file="$file" -v old="$(sed 's/^\s*//' <<<"$text")" \
          '$2 == file && $5 == old { found = 1 } END { exit !found }'; then
          printf '%s\t%s\t%s\n' "$file" "$number" "$kind"
        fi
      done || true
  done >"$candidates"

  local half=$((count / 2))
  {
    grep -P '\tcontrol$' "$candidates" | shuf -n "$half" --random-source=<(yes "$SEED_TEXT")
    grep -P '\tdata$' "$candidates" | shuf -n "$((count - half))" --random-source=<(yes "$SEED_TEXT")
  } | while IFS=$'\t' read -r file number kind; do
    local text old new
    text=$(sed -n "${number}p" "$file")
    for operator in "${OPERATORS[@]}"; do
      old=${operator%%/*}
      new=${operator#*/}
      if [[ "$text" == *"$old"* ]]; then
        local mutated=${text/"$old"/"$new"}
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "M$next_id" "$file" "$number" "$kind" \
          "$(sed 's/^\s*//' <<<"$text")" "$(sed 's/^\s*//' <<<"$mutated")" "-" "" >>"$TABLE"
        next_id=$((next_id + 1))
        break
      fi
    done
  done
  rm -f "$candidates"
}

# Line of FILE that holds OLD, compared with runs of blanks squeezed so that a reformatted
# line is still found. A moved line is taken at the copy nearest to the drawn number.
find_line() {
  local file=$1 old=$2 drawn=$3
  awk -v old="$old" -v drawn="$drawn" '
    function squeeze(text) { gsub(/[ \t]+/, " ", text); sub(/^ /, "", text); sub(/ $/, "", text); return text }
    BEGIN { want = squeeze(old) }
    squeeze($0) == want { distance = NR > drawn ? NR - drawn : drawn - NR
                          if (best == "" || distance < best) { best = distance; found = NR } }
    END { print found }' "$file"
}

# RUN
# Copy of the repository's tracked files, with the mutant applied when a row is given
make_copy() {
  local copy=$1 file=${2:-} number=${3:-} new=${4:-}
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  [ -n "$file" ] || return 0
  local indent
  indent=$(sed -n "${number}p" "$copy/$file" | sed -E 's/^(\s*).*/\1/')
  NEW_LINE="$indent$new" awk -v target="$number" \
    'NR == target { print ENVIRON["NEW_LINE"]; next } { print }' \
    "$copy/$file" >"$copy/$file.mutated"
  mv "$copy/$file.mutated" "$copy/$file"
}

# Builds the benches of PATTERN's tests in COPY with the least compiler effort and runs
# them. The copies share one compiler cache, so a mutant recompiles only the C++ that its
# changed line touches. Verilator would otherwise join a bench's C++ files into groups,
# and a changed line would then compile its whole group again. The top level outside the
# slice block keeps its groups, because no row of the slice changes it, and the 175 small
# files of the bench classes would each load the precompiled header.
# OPT_SLOW stays empty, which also compiles without optimization. With -O0 in both, the
# fast and slow precompiled headers are built by the same command, ccache keeps one
# header for both, and every file of the other kind then misses in each mutant.
# Verilator's data-flow optimizer is left out. Its temporaries are numbered across the
# whole model, so a fault in one unit often changed the root class's declarations, the
# precompiled header with them, and every file of the block missed the cache.
run_tests_in() {
  local copy=$1 pattern=$2 jobs=$3 log=${4:-run.log}
  local flags="--output-groups 0 -fno-dfg"
  (cd "$copy" && MAKEFLAGS="OPT=-O0 OPT_FAST=-O0 OPT_GLOBAL=-O0" \
    LGN_UNIT_FLAGS="$flags" LGN_TOP_FLAGS=-fno-dfg LGN_BLOCK_FLAGS="--output-groups 0" \
    LGN_OPT_FAST=-O0 LGN_UNIT_OPT_SLOW= \
    CCACHE_DIR="$WORK/ccache" CCACHE_BASEDIR="$WORK" LGN_JOBS=$jobs \
    LGN_TEST_TIMEOUT=${LGN_TEST_TIMEOUT:-900} \
    bash dv/run_tests.sh "$copy/build" "$pattern" >"$copy/$log" 2>&1) || true
}

# CPU seconds (user and system) of a command and its children, written to FILE. The
# figure is left out where /usr/bin/time is missing, and the command runs all the same.
cpu_seconds() {
  local file=$1 status=0
  shift
  if [ ! -x /usr/bin/time ]; then
    "$@" || status=$?
    return $status
  fi
  /usr/bin/time -f 'cpu %U %S' -o "$file.time" "$@" || status=$?
  awk '$1 == "cpu" { printf "%.0f\n", $2 + $3 }' "$file.time" >"$file"
  rm -f "$file.time"
  return $status
}

# TOP-LEVEL ROUTE
# The top-level bench holds lgn_slice as a hierarchical block, a library of its own, so a
# mutant inside the slice verilates and compiles only that block and links it with the
# reference bench's objects. Modules that the top level instances outside the slice
# (the distributor's FIFOs, for example) would be mutated in the slice alone, so their
# rows rebuild the whole bench.
outside_slice_modules() {
  local -a files queue
  local file module
  local -A seen
  mapfile -t files < <(grep -vxF -f rtl/lgn_slice.f <(grep -v '^-f' rtl/lgn_llc.f))
  mapfile -t queue < <(grep -ohE '^\s*module\s+lgn_\w+' "${files[@]}" | awk '{ print $2 }')
  while [ ${#queue[@]} -ne 0 ]; do
    module=${queue[0]}
    queue=("${queue[@]:1}")
    [ -z "${seen[$module]:-}" ] && [ "$module" != lgn_slice ] || continue
    seen[$module]=1
    echo "$module"
    file=$(grep -lE "^\s*module\s+$module\b" rtl/*.sv rtl/lib/*.sv | head -n1)
    [ -n "$file" ] || continue
    mapfile -t -O ${#queue[@]} queue < <(
      awk -v self="$module" '$1 == "module" { inside = ($2 == self) } inside' "$file" |
        grep -oE '^\s*lgn_\w+\s+(#|u_|g_)' | grep -oE 'lgn_\w+')
  done
}

slice_only_file() {
  local file=$1 module
  for module in $(grep -ohE '^\s*module\s+lgn_\w+' "$file" | awk '{ print $2 }'); do
    grep -qxF "$module" <<<"$OUTSIDE_SLICE" && return 1
  done
  grep -qxF "$file" rtl/lgn_slice.f
}

# Builds COPY's bench of SETS sets from its own slice block and the reference's other
# objects. Verilator checks at start-up that a block library and its wrapper carry the
# same hash of the block's contents, and a mutant changes that hash. The wrapper is
# compared with the reference's without the hash and the scheduling costs, and the
# library is then given the reference's hash, so the reference's top-level objects link
# with it unchanged.
build_top_mutant() {
  local copy=$1 sets=$2
  local reference="$WORK/reference/build/top_$sets" top="$copy/build/top_$sets"
  local arguments block name objects libraries hash
  mkdir -p "$top" "$copy/build/logs"
  local log="$copy/build/logs/build_top_$sets.log"
  : >"$log"
  OBJCACHE=""
  ! command -v ccache >/dev/null 2>&1 || OBJCACHE=ccache
  for arguments in "$reference"/*__hierMkArgs.f.design; do
    block=$(basename "$arguments" __hierMkArgs.f.design)
    name=${block#V}
    hash=$(grep -oE 'expected_hash__V = [0-9]+U' "$reference/$block/$name.cpp") || return 1

    # A block library built earlier from the same design files, options and reference
    # hash is reused
    local key cached
    key=$( (
      echo "$hash"
      grep -v '^-Mdir' "$arguments"
      cd "$copy" && git -C "$OLDPWD" ls-files -z rtl | xargs -0 sha1sum
    ) | sha1sum | cut -c1-16)
    cached="$WORK/blocks/$key/lib$name.a"
    if [ -f "$cached" ]; then
      echo "block library from $cached" >>"$log"
      libraries="${libraries:-} $cached"
      continue
    fi

    sed "s#^-Mdir .*#-Mdir $top/$block#" "$arguments" >"$top/$block.f"
    (cd "$copy" && verilator -f "$top/$block.f") >>"$log" 2>&1 || return 1
    if ! diff <(wrapper_text "$reference/$block/$name.sv") \
      <(wrapper_text "$top/$block/$name.sv") >>"$log"; then
      echo "the block's ports differ from the reference" >>"$log"
      return 1
    fi
    sed -i -E "s/expected_hash__V = [0-9]+U/$hash/" "$top/$block/$name.cpp"
    CCACHE_DIR="$WORK/ccache" CCACHE_BASEDIR="$WORK" \
      CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime \
      make -C "$top/$block" -f "$block.mk" VM_PREFIX="$block" OBJCACHE="$OBJCACHE" OPT_FAST=-O0 \
      -j "${MUTANT_BUILD_JOBS:-1}" >>"$log" 2>&1 || return 1
    mkdir -p "$WORK/blocks/$key"
    cp "$top/$block/lib$name.a" "$cached"
    libraries="${libraries:-} $cached"
  done
  objects=$(make_variable "$reference" '$(VK_USER_OBJS) $(VK_GLOBAL_OBJS) $(VK_OBJS)')
  # shellcheck disable=SC2046,SC2086
  (cd "$reference" && $(make_variable "$reference" '$(LINK) $(LDFLAGS)') $objects \
    $libraries $(make_variable "$reference" '$(LOADLIBES) $(LDLIBS) $(LIBS)') \
    -o "$top/Vlgn_tb_top") >>"$log" 2>&1
}

wrapper_text() {
  sed -E '/protectlib_hash__V = /d; /^profile_data /d' "$1"
}

# Value of a make expression in the reference bench's generated makefile
make_variable() {
  make -s -n -C "$1" -f Vlgn_tb_top.mk -o Vlgn_tb_top.mk --eval "lgn_print: ; @echo $2" lgn_print |
    sed 's/^echo //'
}

# Top-level builds of a run, each line of LIST one copy: "reference PATTERN", "block SETS"
# or "whole PATTERN". The reference builds first, then MUTANT_TOP_JOBS copies at once.
build_tops() {
  local list=$1 kind copy argument
  while read -r copy kind argument; do
    [ "$kind" = reference ] || continue
    cpu_seconds "$copy/build_top.cpu" bash "$SCRIPT" build "$copy" "$argument" "$MUTANT_JOBS" \
      build_top.log
  done <"$list"
  grep -v ' reference ' "$list" | xargs -r -P "$MUTANT_TOP_JOBS" -L 1 bash "$SCRIPT" build-one
}

build_one() {
  local copy=$1 kind=$2 argument=$3 status=0 start=$SECONDS
  case "$kind" in
    block) cpu_seconds "$copy/build.cpu" bash "$SCRIPT" build-block "$copy" "$argument" || status=1 ;;
    whole)
      cpu_seconds "$copy/build.cpu" bash "$SCRIPT" build "$copy" "$argument" 1
      grep -q "^BUILD ok" "$copy/build.log" || status=1
      ;;
  esac
  echo "$status" >"$copy/build.status"
  echo "$((SECONDS - start)) s" >"$copy/build.time"
}

# Runs row INDEX, whose top-level bench is already built
run_row() {
  local index=$1
  local copy="$WORK/${ids[index]}" test=${tests[index]}
  case "${routes[index]}" in
    unit)
      make_copy "$copy" "${files[index]}" "${numbers[index]}" "${news[index]}"
      cpu_seconds "$copy/build.cpu" bash "$SCRIPT" build "$copy" "^$test\$" 1
      cpu_seconds "$copy/run.cpu" bash "$SCRIPT" run-tests "$copy" "^$test\$" 1
      rm -rf "$copy"/build/unit_*
      ;;
    block | whole)
      if [ "$(cat "$copy/build.status" 2>/dev/null)" = 0 ]; then
        cpu_seconds "$copy/run.cpu" bash "$SCRIPT" run-tests "$copy" "^$test\$" 1
      else
        echo "FAIL $test: build failed, see $copy/build/logs" >"$copy/run.log"
      fi
      [ -n "${MUTANT_KEEP:-}" ] || rm -rf "$copy"/build/top_*
      ;;
    eqy)
      make_copy "$copy" "${files[index]}" "${numbers[index]}" "${news[index]}"
      sed -e "s#@gold@#$WORK/reference#g; s#@gate@#$copy#g; s#@dv@#$PWD/dv#g" \
        "dv/eqy/${test#eqy:}.eqy" >"$copy/proof.eqy"
      # The limit counts the CPU seconds of each process, as the tests' limit does, so that
      # the checks running beside a proof do not end it. Four times that in wall-clock
      # time ends a proof that stops running.
      local limit=${MUTANT_EQY_TIMEOUT:-1800}
      (cd "$copy" && ulimit -t "$limit" &&
        cpu_seconds "$copy/run.cpu" timeout $((limit * 4)) eqy -f -j 1 proof.eqy \
        >"$copy/run.log" 2>&1) || true
      ;;
  esac
}

run() {
  WORK=$(realpath -m "$1")
  export WORK
  local pattern=${2:-.}
  local jobs=${MUTANT_JOBS:-$(nproc)}
  mkdir -p "$WORK"
  local start=$SECONDS
  local -a ids files numbers olds news tests notes states routes runs
  local -A needed first_row
  declare -gA bench_of bench_sets
  OUTSIDE_SLICE=$(outside_slice_modules)

  # TESTS
  local name bench sets lists
  lists=$(ls dv/tests/list.txt dv/tests/perf/list.txt dv/unit/*/list.txt 2>/dev/null)
  while read -r name bench sets _; do
    case "$name" in '' | \#*) continue ;; esac
    bench_of[$name]=$bench
    bench_sets[$name]=$sets
  done < <(cat $lists)

  # ROWS
  local index=0
  while IFS=$'\t' read -r id file number kind old new test note; do
    grep -qE -- "^($pattern)\$" <<<"$id" || continue
    ids[index]=$id
    files[index]=$file
    news[index]=$new
    tests[index]=$test
    notes[index]=${note:-}
    states[index]=pending
    case "$test" in
      - | waived | retired)
        states[index]=$test
        index=$((index + 1))
        continue
        ;;
    esac
    numbers[index]=$(find_line "$file" "$old" "$number")
    if [ -z "${numbers[index]}" ]; then
      states[index]=gone
    elif [[ "$test" == eqy:* ]]; then
      if [ -f "dv/eqy/${test#eqy:}.eqy" ]; then routes[index]=eqy; else states[index]=unlisted; fi
    elif [ -z "${bench_of[$test]:-}" ]; then
      states[index]=unlisted
    else
      needed[$test]=1
      case "${bench_of[$test]}" in
        top) if slice_only_file "$file"; then routes[index]=block; else routes[index]=whole; fi ;;
        *) routes[index]=unit ;;
      esac
    fi

    # Two rows whose faults have moved onto the same line with the same change and the
    # same check are one mutant, so it runs once and both rows take its result
    runs[index]=$id
    if [ "${states[index]}" = pending ]; then
      local twin="$file:${numbers[index]}:$new:$test"
      if [ -n "${first_row[$twin]:-}" ]; then
        runs[index]=${first_row[$twin]}
        states[index]=shared
      else
        first_row[$twin]=$id
      fi
    fi
    index=$((index + 1))
  done < <(table_rows)

  # REFERENCE
  # Every test that a row names runs once on the design itself and must pass there. Its
  # build also fills the compiler cache and holds the top-level objects that the mutants
  # of the slice link with.
  local -A reference
  local tree top_names="" unit_names="" binary top_missing=0 unit_missing=0
  tree=$(git ls-files -z rtl dv | grep -zvE '^dv/(mutants.tsv|eqy/)' | xargs -0 sha1sum | sha1sum)
  if [ "$(cat "$WORK/reference/tree" 2>/dev/null)" != "$tree" ]; then
    make_copy "$WORK/reference"
    echo "$tree" >"$WORK/reference/tree"
  fi
  for test in "${!needed[@]}"; do
    case "${bench_of[$test]}" in
      top)
        top_names="$top_names|$test"
        [ -x "$WORK/reference/build/top_${bench_sets[$test]}/Vlgn_tb_top" ] || top_missing=1
        ;;
      *)
        unit_names="$unit_names|$test"
        binary="$WORK/reference/build/unit_${bench_of[$test]#unit/}_${bench_sets[$test]}/Vtop"
        [ -x "$binary" ] || unit_missing=1
        ;;
    esac
  done

  # TOP-LEVEL BUILDS
  # They run under one call of MUTANT_BUILD_WRAPPER, beside the unit rows
  local list="$WORK/top_builds.list" top_pid=""
  : >"$list"
  [ -z "$top_names" ] || [ "$top_missing" -eq 0 ] ||
    echo "$WORK/reference reference ^(${top_names#|})\$" >>"$list"
  for ((index = 0; index < ${#ids[@]}; index++)); do
    [ "${states[index]}" = pending ] || continue
    case "${routes[index]}" in
      block | whole)
        make_copy "$WORK/${ids[index]}" "${files[index]}" "${numbers[index]}" "${news[index]}"
        rm -f "$WORK/${ids[index]}/build.status"
        if [ "${routes[index]}" = block ]; then
          echo "$WORK/${ids[index]} block ${bench_sets[${tests[index]}]}" >>"$list"
        else
          echo "$WORK/${ids[index]} whole ^${tests[index]}\$" >>"$list"
        fi
        ;;
    esac
  done
  if [ -s "$list" ]; then
    MUTANT_JOBS=$jobs MUTANT_TOP_JOBS=${MUTANT_TOP_JOBS:-$jobs} \
      ${MUTANT_BUILD_WRAPPER:-} bash "$SCRIPT" build-tops "$list" &
    top_pid=$!
  fi

  # UNIT ROWS
  if [ -n "$unit_names" ]; then
    [ "$unit_missing" -eq 0 ] ||
      cpu_seconds "$WORK/reference/build_unit.cpu" \
        bash "$SCRIPT" build "$WORK/reference" "^(${unit_names#|})\$" "$jobs" build_unit.log
    cpu_seconds "$WORK/reference/run_unit.cpu" \
      bash "$SCRIPT" run-tests "$WORK/reference" "^(${unit_names#|})\$" "$jobs" run_unit.log
  fi
  local running=0 pass
  for pass in unit top; do
    if [ "$pass" = top ]; then
      [ -z "$top_pid" ] || ! kill -0 "$top_pid" 2>/dev/null || wait "$top_pid" || true
      if [ -n "$top_names" ]; then
        cpu_seconds "$WORK/reference/run_top.cpu" \
          bash "$SCRIPT" run-tests "$WORK/reference" "^(${top_names#|})\$" "$jobs" run_top.log
      fi
    fi
    for test in "${!needed[@]}"; do
      if grep -qx "PASS $test" "$WORK/reference"/run_*.log 2>/dev/null; then
        reference[$test]=pass
      else
        reference[$test]=fail
      fi
    done
    for ((index = 0; index < ${#ids[@]}; index++)); do
      [ "${states[index]}" = pending ] || continue
      case "$pass:${routes[index]}" in
        unit:unit) [ "${reference[${tests[index]}]:-}" = pass ] || continue ;;
        unit:eqy) ;;
        top:block | top:whole) [ "${reference[${tests[index]}]:-}" = pass ] || continue ;;
        *) continue ;;
      esac
      while [ "$running" -ge "$jobs" ]; do
        local finished=""
        wait -n -p finished || true
        [ "$finished" = "$top_pid" ] || running=$((running - 1))
      done
      run_row "$index" &
      running=$((running + 1))
    done
  done
  wait || true

  # A survivor of a known row is counted apart and does not fail the run
  count_survivor() {
    if [[ "${notes[$1]}" == known:* ]]; then
      echo "${ids[$1]} is a known survivor: ${notes[$1]#known: }"
      known=$((known + 1))
    else
      survived=$((survived + 1))
    fi
  }

  # REPORT
  local killed=0 proved=0 survived=0 known=0 waived=0 retired=0 gone=0 untested=0
  for ((index = 0; index < ${#ids[@]}; index++)); do
    local id=${ids[index]} test=${tests[index]} where="${files[index]}:${numbers[index]:-}"
    local run=$WORK/${runs[index]:-$id}
    [ "${states[index]}" != shared ] ||
      echo "$id is the same mutant with the same check as ${runs[index]} and takes its result"
    case "${states[index]}" in
      -)
        echo "$id NO-TEST ${notes[index]}"
        untested=$((untested + 1))
        continue
        ;;
      waived)
        echo "$id WAIVED ${notes[index]}"
        waived=$((waived + 1))
        continue
        ;;
      retired)
        echo "$id RETIRED ${notes[index]}"
        retired=$((retired + 1))
        continue
        ;;
      gone)
        echo "$id GONE ${files[index]} no longer holds its old text"
        gone=$((gone + 1))
        continue
        ;;
      unlisted)
        echo "$id NOT-RUN $test is in no test list (not a kill)"
        count_survivor "$index"
        continue
        ;;
    esac
    if [ "${routes[index]}" = eqy ]; then
      if grep -q "Successfully proved designs equivalent" "$run/run.log" 2>/dev/null; then
        echo "$id PROVED $where equivalent ($test)"
        proved=$((proved + 1))
      else
        echo "$id NOT-PROVED $where, see $run/run.log (not a proof)"
        count_survivor "$index"
      fi
      continue
    fi
    if [ "${reference[$test]:-}" != pass ]; then
      echo "$id NOT-RUN $where, $test fails on the design itself, see $WORK/reference/run_*.log (not a kill)"
      count_survivor "$index"
      continue
    fi
    local verdict
    verdict=$(grep -E "^(PASS|FAIL|KNOWN-FAIL) $test(:|\$)" "$run/run.log" 2>/dev/null || true)
    case "$verdict" in
      "PASS $test")
        echo "$id SURVIVED $where ($test)"
        count_survivor "$index"
        ;;
      *"build failed"*)
        echo "$id BUILD-ERROR $where (not a kill)"
        count_survivor "$index"
        ;;
      *"wall-clock limit"* | *"CPU seconds"*)
        echo "$id TIMEOUT $where, the runner's time limit ended $test (not a kill)"
        count_survivor "$index"
        ;;
      *"cycle watchdog"* | *"cycle budget"* | *"no progress for"*)
        echo "$id KILLED $where ($test, cycle watchdog)"
        killed=$((killed + 1))
        ;;
      *"FAIL $test: FAIL "* | *"FAIL $test: TEST FAILED"*)
        echo "$id KILLED $where ($test, verdict)"
        killed=$((killed + 1))
        ;;
      *"Assertion failed"*)
        echo "$id KILLED $where ($test, bound assertion)"
        killed=$((killed + 1))
        ;;
      *)
        echo "$id NO-VERDICT $where, see $run/run.log (not a kill)"
        count_survivor "$index"
        ;;
    esac
  done

  local status=0
  echo "$waived waived, $retired retired, $gone gone, $untested without a test, $((SECONDS - start)) s"
  if [ "$waived" -gt "$WAIVER_LIMIT" ]; then
    echo "more than $WAIVER_LIMIT rows waived"
    status=1
  fi
  [ "$gone" -eq 0 ] || status=1
  [ "$untested" -eq 0 ] || status=1
  [ "$survived" -eq 0 ] || status=1
  echo "$killed killed, $proved proved equivalent, $survived survived, $known known survivors"

  # CPU SECONDS
  # A figure that /usr/bin/time did not write shows as a dash
  local file figure line
  local -A spent=()
  for file in reference/build_unit reference/build_top reference/run_unit reference/run_top; do
    figure=$(cat "$WORK/$file.cpu" 2>/dev/null || echo -)
    spent[$file]=$figure
  done
  echo "CPU s of the reference: unit builds ${spent[reference/build_unit]}," \
    "top-level build ${spent[reference/build_top]}, unit tests ${spent[reference/run_unit]}," \
    "top-level tests ${spent[reference/run_top]}"
  for ((index = 0; index < ${#ids[@]}; index++)); do
    [ -n "${routes[index]:-}" ] && [ "${states[index]}" = pending ] || continue
    line="CPU s of ${ids[index]}:"
    [ "${routes[index]}" = eqy ] || line="$line build $(cat "$WORK/${ids[index]}/build.cpu" 2>/dev/null || echo -),"
    echo "$line run $(cat "$WORK/${ids[index]}/run.cpu" 2>/dev/null || echo -)"
  done
  return $status
}

case "${1:-}" in
  draw) draw "${2:-30}" ;;
  run) run "${2:-build/mutants}" "${3:-.*}" ;;
  # Steps that MUTANT_BUILD_WRAPPER runs
  build)
    LGN_BUILD_ONLY=1 run_tests_in "$2" "$3" "$4" "${5:-build.log}"
    ;;
  run-tests)
    LGN_SKIP_BUILD=1 run_tests_in "$2" "$3" "$4" "${5:-run.log}"
    ;;
  build-block) build_top_mutant "$2" "$3" ;;
  build-tops) build_tops "$2" ;;
  build-one) build_one "$2" "$3" "$4" ;;
  *)
    echo "usage: $0 draw COUNT | run DIR [ID]"
    exit 2
    ;;
esac
