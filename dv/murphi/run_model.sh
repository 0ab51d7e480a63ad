#!/bin/bash
# Murphi model run

set -u

# Take the run name, the model, the output folder, the expected verdict
# ("pass" or the error a deliberately broken copy must report) and the edits
name=$1
model=$2
outdir=$3
expect=$4
shift 4

time_limit=300
mkdir -p "$outdir"
copy=$outdir/$name.m
log=$outdir/$name.log

fail() {
  echo "$name: FAIL ($1)"
  exit 1
}

# Apply the edits one by one, so an edit that no longer matches is caught
cp "$model" "$copy" || fail "cannot copy $model"
for expr in "$@"; do
  sed -e "$expr" "$copy" > "$copy.tmp" || fail "sed error in '$expr'"
  if cmp -s "$copy" "$copy.tmp"; then
    rm -f "$copy.tmp"
    fail "edit '$expr' changed nothing"
  fi
  mv "$copy.tmp" "$copy"
done

echo "$name: generating the verifier"
rumur --threads 1 --colour off --output "$outdir/$name.c" "$copy" > "$outdir/$name.gen.log" 2>&1 \
  || fail "rumur rejected the model, see $outdir/$name.gen.log"

echo "$name: compiling"
cc -O2 -mcx16 -o "$outdir/$name" "$outdir/$name.c" -lpthread > "$outdir/$name.cc.log" 2>&1 \
  || fail "compile error, see $outdir/$name.cc.log"

echo "$name: checking"
start=$(date +%s)
timeout "$time_limit" "$outdir/$name" > "$log" 2>&1
rc=$?
elapsed=$(( $(date +%s) - start ))

if [ $rc -eq 124 ]; then
  fail "ran past $time_limit s"
fi

# Read the summary
states=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 | awk '{print $1}')
[ -n "$states" ] || fail "no state count in $log"
error=$(grep -m1 -E 'Assertion failed|invariant .* failed|liveness .* failed|deadlock' "$log" | sed 's/^[[:space:]]*//')

if [ "$expect" = pass ]; then
  if [ $rc -eq 0 ] && grep -q 'No error found' "$log" && [ -z "$error" ]; then
    echo "$name: $states states, ${elapsed} s, no error found"
    exit 0
  fi
  fail "${error:-exit code $rc}, $states states, trace in $log"
fi

if [ $rc -ne 0 ] && [ -n "$error" ] && grep -qF "$expect" <<< "$error"; then
  echo "$name: caught as expected ($error), $states states, ${elapsed} s"
  exit 0
fi
fail "expected '$expect', got '${error:-no error}'"
