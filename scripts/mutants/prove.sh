#!/usr/bin/env bash
# Usage: prove.sh MUTANT_ID OUTDIR
# Runs every task of the SymbiYosys proof in scripts/mutants/MUTANT_ID, with
# the mutant applied to a copy of its file for the tasks that read it. Any
# task that does not pass, a cover task included, fails the proof. A folder
# with a Yosys equivalence script MUTANT_ID.ys instead runs that script, which
# must leave no unproven equivalence.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
id=$1
out=$2

row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "no mutant $id in $table"; exit 2; }
IFS=$'\t' read -r _ file line _ _ _ old new _ <<<"$row"
[ -f "$here/$id/$id.sby" ] || [ -f "$here/$id/$id.ys" ] || { echo "no proof in $here/$id"; exit 2; }

work=$(mkdir -p "$out" && cd "$out" && pwd)/$id
rm -rf "$work"
mkdir -p "$work/mutant"
cp "$here/$id"/* "$work/"
cp "$root/$file" "$work/mutant/"
[ ! -f "$work/$id.sby" ] || sed -i "s#^\.\./\.\./\.\./#$root/#" "$work/$id.sby"

# MUTATE
python3 "$here/mutate.py" "$work/mutant/$(basename "$file")" "$line" "$old" "$new"

# EQUIVALENCE SCRIPT, reading the RTL through a link
if [ -f "$work/$id.ys" ]; then
  ln -s "$root/rtl" "$work/rtl"
  cd "$work"
  start=$(date +%s)
  status=0
  timeout "${PROVE_TIMEOUT:-1200}" yosys -q -l "$id.log" "$id.ys" >/dev/null 2>&1 || status=$?
  if [ $status -eq 0 ] && grep -q "are proven and 0 are unproven" "$id.log"; then
    echo "$id equivalence: PASS in $(($(date +%s) - start)) s"
    echo "$id equivalent"
    exit 0
  fi
  echo "$id equivalence: FAIL (status $status, see $work/$id.log)"
  grep -E "ERROR|are proven" "$id.log" | tail -n 3 || true
  exit 1
fi

tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$work/$id.sby")
[ -n "$tasks" ] || { echo "$id: no tasks in $id.sby"; exit 1; }

cd "$work"
for task in $tasks; do
  start=$(date +%s)
  status=0
  timeout "${PROVE_TIMEOUT:-1200}" sby -f -d "$work/$task" "$id.sby" "$task" >"$task.log" 2>&1 || status=$?
  if [ $status -eq 0 ] && grep -q "DONE (PASS" "$task.log"; then
    echo "$id $task: PASS in $(($(date +%s) - start)) s"
  else
    echo "$id $task: FAIL (status $status, see $work/$task.log)"
    grep -E "summary|DONE|ERROR" "$task.log" | tail -n 5 || true
    exit 1
  fi
done
echo "$id equivalent"
