#!/usr/bin/env bash
# Usage: check.sh OUTDIR MODEL.m VARIANT EXPECT
# EXPECT is "pass", or text that the verifier must print when it fails.
set -euo pipefail

out=$1
model=$2
variant=$3
expect=$4
name=$(basename "$model" .m)-v$variant
mkdir -p "$out"

sed "s/^\(  VARIANT *: *\)0;/\1$variant;/" "$model" >"$out/$name.m"
if ! grep -q "^  VARIANT *: *$variant;" "$out/$name.m"; then
  echo "FAIL $name: no VARIANT constant in $model"
  exit 1
fi

rumur --quiet --threads 1 --deadlock-detection off --output "$out/$name.c" "$out/$name.m"
"${CC:-gcc}" -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

set +e
timeout "${MODEL_TIMEOUT:-300}" "$out/$name" >"$out/$name.log" 2>&1
status=$?
set -e
states=$(grep -Eo '[0-9]+ states' "$out/$name.log" | tail -n 1 || true)

if [ "$expect" = pass ]; then
  if [ "$status" -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
    echo "PASS $name: no error, $states"
    exit 0
  fi
elif [ "$status" -ne 0 ] && [ "$status" -ne 124 ] \
  && grep -qF "$expect" "$out/$name.log"; then
  echo "PASS $name: fault caught as \"$expect\" after $states"
  exit 0
fi
echo "FAIL $name: exit $status, expected \"$expect\", log in $out/$name.log"
exit 1
