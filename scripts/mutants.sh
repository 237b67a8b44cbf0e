#!/usr/bin/env bash
# Mutant table: draw one-line RTL faults once, or run the drawn faults against their tests.
#
#   scripts/mutants.sh draw COUNT   append COUNT new rows to dv/mutants.tsv
#   scripts/mutants.sh run DIR      apply each enabled row to a copy under DIR and run its test
#
# Rows are deliberate test bugs. Each is applied to a copy of the repository, never to the
# product. A row is enabled when its test column names a test; a row whose line no longer
# holds its old text is reported as gone.
set -euo pipefail
cd "$(dirname "$0")/.."

TABLE=dv/mutants.tsv
SEED_TEXT="logone-llc mutant draw"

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

draw() {
  local count=$1
  local next_id=1
  if [ -f "$TABLE" ]; then
    next_id=$(($(tail -n +2 "$TABLE" | wc -l) + 1))
  else
    printf 'id\tfile\tline\tkind\told\tnew\ttest\n' >"$TABLE"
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
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "M$next_id" "$file" "$number" "$kind" \
          "$(sed 's/^\s*//' <<<"$text")" "$(sed 's/^\s*//' <<<"$mutated")" "-" >>"$TABLE"
        next_id=$((next_id + 1))
        break
      fi
    done
  done
  rm -f "$candidates"
}

run() {
  local work=$1
  mkdir -p "$work"
  local killed=0 survived=0 gone=0 skipped=0
  while IFS=$'\t' read -r id file number kind old new test; do
    [ "$id" = id ] && continue
    if [ "$test" = "-" ]; then
      echo "$id SKIPPED no test assigned yet"
      skipped=$((skipped + 1))
      continue
    fi
    local copy="$work/$id"
    rm -rf "$copy"
    mkdir -p "$copy"
    git ls-files -z | xargs -0 cp --parents -t "$copy"
    # A row whose line has moved is applied to the copy of its old text nearest to the
    # drawn line number. It is gone only when the text is nowhere in its file.
    number=$(awk -v old="$old" -v drawn="$number" '
      { text = $0; sub(/^[ \t]+/, "", text) }
      text == old { distance = NR > drawn ? NR - drawn : drawn - NR
                    if (best == "" || distance < best) { best = distance; found = NR } }
      END { print found }' "$copy/$file")
    if [ -z "$number" ]; then
      echo "$id GONE $file no longer holds its old text"
      gone=$((gone + 1))
      continue
    fi
    local indent
    indent=$(sed -n "${number}p" "$copy/$file" | sed -E 's/^(\s*).*/\1/')
    NEW_LINE="$indent$new" awk -v target="$number" 'NR == target { print ENVIRON["NEW_LINE"]; next } { print }' \
      "$copy/$file" >"$copy/$file.mutated"
    mv "$copy/$file.mutated" "$copy/$file"
    # The copies share one compiler cache, so only the blocks a row changes are compiled
    (cd "$copy" && CCACHE_DIR="$work/ccache" bash dv/run_tests.sh "$copy/build" "^$test\$" \
      >"$copy/run.log" 2>&1) || true
    local verdict
    verdict=$(grep -E "^(PASS|FAIL|KNOWN-FAIL) $test(:|\$)" "$copy/run.log" || true)
    case "$verdict" in
      "PASS $test")
        echo "$id SURVIVED $file:$number ($test)"
        survived=$((survived + 1))
        ;;
      *"build failed"*)
        echo "$id BUILD-ERROR $file:$number (not a kill)"
        survived=$((survived + 1))
        ;;
      *"wall-clock limit"*)
        echo "$id TIMEOUT $file:$number, the wall-clock limit ended $test (not a kill)"
        survived=$((survived + 1))
        ;;
      "")
        echo "$id NO-VERDICT $file:$number, see $copy/run.log (not a kill)"
        survived=$((survived + 1))
        ;;
      *)
        echo "$id KILLED $file:$number ($test)"
        killed=$((killed + 1))
        ;;
    esac
  done <"$TABLE"
  echo "mutants: $killed killed, $survived survived, $gone gone, $skipped without a test"
  [ "$survived" -eq 0 ] && [ "$gone" -eq 0 ]
}

case "${1:-}" in
  draw) draw "${2:-30}" ;;
  run) run "${2:-build/mutants}" ;;
  *)
    echo "usage: $0 draw COUNT | run DIR"
    exit 2
    ;;
esac
