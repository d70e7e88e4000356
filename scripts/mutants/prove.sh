#!/usr/bin/env bash
# Usage: prove.sh MUTANT_ID OUTDIR
# Runs every task of the SymbiYosys proof in scripts/mutants/MUTANT_ID, with
# the mutant applied to a copy of its file for the tasks that read it. Any
# task that does not pass, a cover task included, fails the proof.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
id=$1
out=$2

row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "no mutant $id in $table"; exit 2; }
IFS=$'\t' read -r _ file line _ _ _ old new _ <<<"$row"
[ -f "$here/$id/$id.sby" ] || { echo "no proof $here/$id/$id.sby"; exit 2; }

work=$(mkdir -p "$out" && cd "$out" && pwd)/$id
rm -rf "$work"
mkdir -p "$work/mutant"
cp "$here/$id"/* "$work/"
cp "$root/$file" "$work/mutant/"
sed -i "s#^\.\./\.\./\.\./#$root/#" "$work/$id.sby"

# MUTATE
python3 "$here/mutate.py" "$work/mutant/$(basename "$file")" "$line" "$old" "$new"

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
