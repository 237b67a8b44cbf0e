#!/usr/bin/env bash
# Runs every SymbiYosys task in formal/ side by side and prints one line a task.
#
# usage: formal/run_formal.sh BUILD_DIR [TASK_PATTERN]
#
# TASK_PATTERN, an extended regular expression, keeps the tasks whose name (file and
# task, as in flush_cover) it matches.
#
# A task passes only when SymbiYosys reports PASS. A counterexample, an unknown or
# undecided result, an error or the time limit fails the run. A task whose claim is
# "known" is a known issue of the verification plan: its result is printed with a star
# and neither passes nor fails the run.
set -u

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 BUILD_DIR [TASK_PATTERN]" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "$1")
pattern=${2:-.}
jobs=${LGN_FORMAL_JOBS:-$(nproc)}
limit=${LGN_FORMAL_TIMEOUT:-2700}
cd "$root" || exit 2

for tool in sby yosys z3 bitwuzla yices-smt2 /usr/bin/time; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FORMAL FAILED: missing tool $tool"
    exit 1
  fi
done
mkdir -p "$build"

# TASKS
# Each line names the .sby file, its task and what a pass means for the results table. The
# longest tasks come first, so that none of them starts last on a machine of few cores.
all_tasks=(
  "formal/slice/flush.sby data bounded"
  "formal/slice/flush.sby cover covered"
  "formal/slice/slice.sby own bounded"
  "formal/repl/repl.sby least proved"
  "formal/repl/repl.sby part_0_3 proved"
  "formal/repl/repl.sby part_4_7 proved"
  "formal/repl/repl.sby part_8_11 proved"
  "formal/repl/repl.sby part_12_15 proved"
  "formal/repl/repl.sby part_count proved"
  "formal/secded/secded.sby data proved"
  "formal/secded/secded.sby strobe proved"
  "formal/secded/secded.sby tag_large proved"
  "formal/secded/secded.sby tag_small proved"
  "formal/secded/secded.sby tag_reduced proved"
  "formal/repl/repl.sby victim proved"
  "formal/credit/credit.sby owed proved"
  "formal/credit/credit.sby reserve proved"
  "formal/dist/dist.sby rsp proved"
  "formal/dist/dist.sby req proved"
  "formal/credit/credit.sby bounded bounded"
  "formal/slice/slice.sby quota bounded"
  "formal/slice/slice.sby cover covered"
  "formal/slice/slice.sby busy bounded"
  "formal/slice/slice.sby busy_cover covered"
  "formal/slice/flow.sby credit bounded"
  "formal/slice/flow.sby credit_cover covered"
  "formal/slice/flow.sby grant bounded"
  "formal/slice/flow.sby grant_cover covered"
  "formal/slice/resp.sby once bounded"
  "formal/slice/resp.sby cover covered"
  "formal/maint/maint.sby walk proved"
  "formal/maint/maint.sby walk_full proved"
  "formal/maint/maint.sby walk_cover covered"
)

# LGN_FORMAL_LIST=deep runs the deeper slice proofs of formal/deep instead (make formal-deep)
deep_tasks=(
  "formal/deep/deep_resp.sby once bounded"
  "formal/deep/deep_resp.sby cover covered"
  "formal/deep/deep_flow.sby once bounded"
  "formal/deep/deep_flow.sby cover covered"
  "formal/deep/deep_slice.sby quota bounded"
  "formal/deep/deep_slice.sby quota_cover covered"
)
case ${LGN_FORMAL_LIST:-ci} in
  ci) ;;
  deep) all_tasks=("${deep_tasks[@]}") ;;
  *) echo "FORMAL FAILED: unknown task list ${LGN_FORMAL_LIST}"; exit 2 ;;
esac
selected=()
for line in "${all_tasks[@]}"; do
  read -r file task _ <<<"$line"
  grep -Eq -- "$pattern" <<<"$(basename "$file" .sby)_$task" && selected+=("$line")
done
if [ ${#selected[@]} -eq 0 ]; then
  echo "FORMAL FAILED: no task matches $pattern"
  exit 1
fi
tasks=("${selected[@]}")

run_task() {
  local file=$1 task=$2 build=$3 limit=$4
  local name
  name=$(basename "$file" .sby)_$task
  local start
  start=$(date +%s)
  /usr/bin/time -f "%U %S" -o "$build/$name.time" \
    timeout "$limit" sby -f -d "$build/$name" "$file" "$task" >"$build/$name.log" 2>&1
  echo "$? $(($(date +%s) - start))" >"$build/$name.result"
}
export -f run_task

for line in "${tasks[@]}"; do
  read -r file task _ <<<"$line"
  rm -f "$build/$(basename "$file" .sby)_$task".{result,time}
  echo "$file $task $build $limit"
done | xargs -P "$jobs" -L 1 bash -c 'run_task "$@"' _

# RESULTS
failed=0
known=0
printf '%-22s %-8s %-34s %8s %8s\n' task result "depth" seconds "cpu s"
for line in "${tasks[@]}"; do
  read -r file task claim <<<"$line"
  name=$(basename "$file" .sby)_$task
  read -r code seconds <"$build/$name.result" 2>/dev/null || { code=missing; seconds=-; }
  cpu=$(awk 'NF == 2 && $1 ~ /^[0-9.]+$/ { printf "%.0f", $1 + $2 }' "$build/$name.time" 2>/dev/null)
  status=$(cat "$build/$name/status" 2>/dev/null | awk '{print $1}')
  # Task tags can set the options, so they are read from the task's own configuration
  options=$(sby --dumpcfg "$file" "$task" 2>/dev/null | sed -n '/^\[options\]/,/^\[/p')
  mode=$(sed -n 's/^mode \(.*\)/\1/p' <<<"$options" | head -n1)
  depth=$(sed -n 's/^depth \(.*\)/\1/p' <<<"$options" | head -n1)
  if [ "$code" = 124 ]; then
    result="TIMEOUT"
  elif [ "$code" = 0 ] && [ "$status" = PASS ]; then
    result="PASS"
  else
    result="${status:-ERROR}"
  fi
  case "$mode" in
    prove) scope="$claim, k-induction depth ${depth:-20}" ;;
    bmc) scope="bounded, ${depth:-20} cycles" ;;
    cover) scope="covers, ${depth:-20} cycles" ;;
    *) scope="mode ${mode:-unknown}" ;;
  esac
  if [ "$claim" = known ]; then
    result="$result*"
    known=$((known + 1))
  fi
  printf '%-22s %-8s %-34s %8s %8s\n' "$name" "$result" "$scope" "$seconds" "${cpu:--}"
  [ "$result" = PASS ] || [ "$claim" = known ] || failed=$((failed + 1))
done

[ $known -eq 0 ] || echo "* known issue of the verification plan, neither passes nor fails the run"
if [ $failed -ne 0 ]; then
  echo "FORMAL FAILED: $failed of ${#tasks[@]} tasks did not pass (logs in $build)"
  exit 1
fi
if [ $known -ne 0 ]; then
  echo "FORMAL PASSED: $((${#tasks[@]} - known)) tasks, $known known issues not counted"
else
  echo "FORMAL PASSED: ${#tasks[@]} tasks"
fi
