#!/usr/bin/env bash
# Usage: run.sh MUTANT_ID OUTDIR --build 'COMMAND' -- TEST COMMAND..
# Applies one mutant of mutants.tsv to a copy of the repository in
# OUTDIR/MUTANT_ID, builds it and runs the test there. A test that fails kills
# the mutant. A build error or a wall-clock time-out (MUTANT_TIMEOUT seconds)
# is no kill. A row whose old text is no longer found exactly once in its file
# does not run.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
id=$1
out=$2
shift 2
if [ "${1:-}" != --build ] || [ "${3:-}" != -- ] || [ $# -lt 4 ]; then
  echo "usage: run.sh ID OUTDIR --build CMD -- TEST.."
  exit 2
fi
build=$2
shift 3

row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "no mutant $id in $table"; exit 2; }
IFS=$'\t' read -r _ file line _ _ _ old new _ <<<"$row"

copy=$out/$id
rm -rf "$copy"
mkdir -p "$copy"
# Build folders stay behind, the output folder among them: besides ./build a
# tree may hold other build-* folders of many gigabytes.
tar -C "$root" --exclude='./build' --exclude='./build-*' --exclude=./.git -cf - . | tar -C "$copy" -xf -

# MUTATE
if ! python3 "$here/mutate.py" "$copy/$file" "$line" "$old" "$new"; then
  echo "$id no-line"
  exit 0
fi

cd "$copy"
if ! bash -c "$build" >build.log 2>&1; then
  echo "$id build-error"
  exit 0
fi
status=0
timeout "${MUTANT_TIMEOUT:-900}" "$@" >test.log 2>&1 || status=$?
# A kill needs a test that ran and failed. A run that stops before any
# test result, such as a refused option, is an error.
if [ $status -ne 0 ] && [ $status -ne 124 ] && ! grep -q '^FAIL ' test.log; then
  status=error
elif grep -q '^FAIL .*status 12[67])' test.log; then
  status=error
elif grep -q '^FAIL .*status timeout' test.log; then
  status=124
fi
case $status in
  0) echo "$id survived" ;;
  124) echo "$id timeout" ;;
  error) echo "$id test-error" ;;
  *) echo "$id killed" ;;
esac
