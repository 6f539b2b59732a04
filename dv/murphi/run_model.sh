#!/bin/sh
# ============================================================================
# run_model.sh : generate, build and run one rumur model
# ============================================================================
#
# usage: run_model.sh <build dir> <name> <model.m> <expect> [sed edits...]
# <expect> is "pass", or the failure texts, separated by "|", of which a
# demonstration must report one. The first failure found depends on thread timing.

set -u
dir=$1; name=$2; src=$3; expect=$4; shift 4
limit=${MODEL_LIMIT:-300}
threads=${MODEL_THREADS:-4}

mkdir -p "$dir"
model="$dir/$name.m"
if [ $# -gt 0 ]; then sed "$@" "$src" > "$model"; else cp "$src" "$model"; fi

# build
if ! rumur --threads "$threads" --deadlock-detection stuck --max-errors 1 \
       "$model" -o "$dir/$name.c" > "$dir/$name.gen.txt" 2>&1; then
  echo "MODEL FAILED $name: rumur could not generate the verifier"; exit 1
fi
if ! gcc -O2 -mcx16 -o "$dir/$name" "$dir/$name.c" -lpthread > "$dir/$name.cc.txt" 2>&1; then
  echo "MODEL FAILED $name: verifier does not compile"; exit 1
fi

# run under the time limit
start=$(date +%s)
timeout "$limit" "$dir/$name" > "$dir/$name.out" 2>&1
rc=$?
secs=$(( $(date +%s) - start ))
states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$dir/$name.out" | tail -1)
first=$(sed -n '/error trace for the error/{n;n;p;q}' "$dir/$name.out" | sed 's/^[[:space:]]*//')
if [ -z "$first" ]; then
  first=$(sed -n 's/^[[:space:]]*\(cover ".*" not hit\)/\1/p' "$dir/$name.out" | head -1)
fi

if [ "$rc" -eq 124 ]; then
  echo "MODEL FAILED $name: no result within $limit s"; exit 1
fi
if [ -z "$states" ]; then
  echo "MODEL FAILED $name: no state count in the verifier output (exit $rc)"; exit 1
fi
if [ "$expect" = pass ]; then
  if [ "$rc" -eq 0 ] && grep -q "No error found" "$dir/$name.out"; then
    echo "MODEL PASSED $name: $states states, $secs s"; exit 0
  fi
  echo "MODEL FAILED $name: $first ($states states, $secs s)"; exit 1
fi
if [ -n "$first" ] && printf '%s\n' "$first" | grep -Eq "$expect"; then
  echo "MODEL PASSED $name: fails as expected with \"$first\" ($states states, $secs s)"; exit 0
fi
echo "MODEL FAILED $name: expected \"$expect\", got \"${first:-no error}\" ($states states, $secs s)"
exit 1
