#!/usr/bin/env bash
# Mutant table: draw one-line RTL faults once, or run the drawn faults against their checks.
#
#   scripts/mutants.sh draw COUNT   append COUNT new rows to dv/mutants.tsv
#   scripts/mutants.sh run DIR [ID] apply each row (or the rows whose id matches the
#                                   pattern ID) to a copy under DIR and run its check
#
# Rows are deliberate test bugs. Each is applied to a copy of the repository, never to the
# product. The test column of a row names what runs it:
#   <test>    a unit test from dv/unit/*/list.txt, which must fail on the mutant
#   waived    not run, with the reason in the notes (at most two rows)
#   -         no test yet, with the reason in the notes
# MUTANT_JOBS rows run at once.
set -euo pipefail
cd "$(dirname "$0")/.."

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
    next_id=$(($(table_rows | wc -l) + 1))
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
        printf '%s\t%s\t%s\n' "$file" "$number" "$kind"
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

run_row() {
  local copy=$1 test=$2
  # Mutant builds compile without optimization, which shortens the build more than it
  # slows the unit tests, and the copies share one compiler cache.
  (cd "$copy" && MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    CCACHE_DIR="$WORK/ccache" CCACHE_BASEDIR="$WORK" LGN_JOBS=2 bash dv/run_tests.sh "$copy/build" "^$test\$" \
    >"$copy/run.log" 2>&1) || true
  grep -E "^(PASS|FAIL|KNOWN-FAIL) $test(:|\$)" "$copy/run.log" >"$copy/verdict" || true
}

run() {
  WORK=$(realpath -m "$1")
  export WORK
  local pattern=${2:-.}
  local jobs=${MUTANT_JOBS:-6}
  mkdir -p "$WORK"
  local start=$SECONDS
  local -a ids files numbers tests notes states

  # APPLY
  local index=0
  while IFS=$'\t' read -r id file number kind old new test note; do
    grep -qE -- "^($pattern)\$" <<<"$id" || continue
    ids[index]=$id
    files[index]=$file
    tests[index]=$test
    notes[index]=${note:-}
    states[index]=pending
    case "$test" in
      - | waived)
        states[index]=$test
        index=$((index + 1))
        continue
        ;;
    esac
    local copy="$WORK/$id"
    rm -rf "$copy"
    mkdir -p "$copy"
    git ls-files -z | xargs -0 cp --parents -t "$copy"
    number=$(find_line "$copy/$file" "$old" "$number")
    numbers[index]=$number
    if [ -z "$number" ]; then
      states[index]=gone
      index=$((index + 1))
      continue
    fi
    local indent
    indent=$(sed -n "${number}p" "$copy/$file" | sed -E 's/^(\s*).*/\1/')
    NEW_LINE="$indent$new" awk -v target="$number" \
      'NR == target { print ENVIRON["NEW_LINE"]; next } { print }' \
      "$copy/$file" >"$copy/$file.mutated"
    mv "$copy/$file.mutated" "$copy/$file"
    index=$((index + 1))
  done < <(table_rows)

  # RUN
  local running=0
  for ((index = 0; index < ${#ids[@]}; index++)); do
    [ "${states[index]}" = pending ] || continue
    if [ "$running" -ge "$jobs" ]; then
      wait -n || true
      running=$((running - 1))
    fi
    run_row "$WORK/${ids[index]}" "${tests[index]}" &
    running=$((running + 1))
  done
  wait || true

  # REPORT
  local killed=0 survived=0 waived=0 gone=0 untested=0
  for ((index = 0; index < ${#ids[@]}; index++)); do
    local id=${ids[index]} test=${tests[index]} where="${files[index]}:${numbers[index]:-}"
    local copy="$WORK/$id"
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
      gone)
        echo "$id GONE ${files[index]} no longer holds its old text"
        gone=$((gone + 1))
        continue
        ;;
    esac
    local verdict
    verdict=$(cat "$copy/verdict" 2>/dev/null || true)
    case "$verdict" in
      "PASS $test")
        echo "$id SURVIVED $where ($test)"
        survived=$((survived + 1))
        ;;
      *"build failed"*)
        echo "$id BUILD-ERROR $where (not a kill)"
        survived=$((survived + 1))
        ;;
      *"wall-clock limit"*)
        echo "$id TIMEOUT $where, the wall-clock limit ended $test (not a kill)"
        survived=$((survived + 1))
        ;;
      "" | *"no result line"*)
        echo "$id NO-VERDICT $where, see $copy/run.log (not a kill)"
        survived=$((survived + 1))
        ;;
      *)
        echo "$id KILLED $where ($test)"
        killed=$((killed + 1))
        ;;
    esac
  done

  local status=0
  echo "$waived waived, $gone gone, $untested without a test, $((SECONDS - start)) s"
  if [ "$waived" -gt "$WAIVER_LIMIT" ]; then
    echo "more than $WAIVER_LIMIT rows waived"
    status=1
  fi
  [ "$gone" -eq 0 ] || status=1
  [ "$survived" -eq 0 ] || status=1
  echo "$killed killed, $survived survived"
  return $status
}

case "${1:-}" in
  draw) draw "${2:-30}" ;;
  run) run "${2:-build/mutants}" "${3:-.*}" ;;
  *)
    echo "usage: $0 draw COUNT | run DIR [ID]"
    exit 2
    ;;
esac
