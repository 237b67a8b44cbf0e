#!/usr/bin/env bash
# Verilator for the hierarchical top-level build, named by dv/run_tests.sh as the
# generated makefile's VM_HIER_VERILATOR.
#
# A hierarchical block is verilated from the design files alone. Verilator hands it every
# file of the top-level command line, and the bench packages hold delays, which a block
# built as a library cannot have, so the files listed in LGN_BENCH_FILES are taken out of
# its argument file. The generated makefile also starts the same block twice under -j, so
# the second call waits for the first and then finds the block already done.
#
# Verilator 5.052 puts the block's library in place of lgn_slice only in a run that was
# given a hierarchical parameters file, and it writes such a file only for type
# parameters. Without one the top-level run quietly specializes lgn_slice again and
# compiles a full copy of it, so the top-level run is given an empty file.
set -u

if [ "$#" -ne 2 ] || [ "$1" != -f ]; then
  exec verilator "$@"
fi

args=$2
if ! grep -q -- "--hierarchical-child" "$args"; then
  if grep -q -- "--hierarchical-block" "$args" && ! grep -q -- "--hierarchical-params-file" "$args"; then
    params="$args.params.v"
    : >"$params"
    # With --build the top-level run would compile the block library itself, in the
    # same folder as the generated makefile's own build of it, and the two can leave a
    # partial archive. The top-level run only generates its C++ and the generated
    # makefile builds and links everything after it.
    top_args="$args.top"
    sed 's/"--binary"/"--main" "--exe" "--timing"/' "$args" >"$top_args"
    exec verilator -f "$top_args" --hierarchical-params-file "$params"
  fi
  exec verilator "$@"
fi

exec 9>"$args.lock"
flock 9
if [ -f "$args.done" ] && [ "$args.done" -nt "$args" ]; then
  exit 0
fi

filtered="$args.design"
cp "$args" "$filtered"
for file in ${LGN_BENCH_FILES:-}; do
  grep -vxF -- "$file" "$filtered" >"$filtered.tmp"
  mv "$filtered.tmp" "$filtered"
done
# Options of the block alone follow the top-level ones and so take their place
for option in ${LGN_BLOCK_FLAGS:-}; do
  printf '"%s"\n' "$option" >>"$filtered"
done
verilator -f "$filtered" || exit 1
touch "$args.done"
