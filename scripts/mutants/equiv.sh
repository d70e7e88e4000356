#!/usr/bin/env bash
# Usage: equiv.sh MUTANT_ID OUTDIR
# Applies one mutant of mutants.tsv to a copy of its file in OUTDIR/MUTANT_ID
# and checks the mutated module against the original with eqy, at the default
# configuration. Anything but a proof of equivalence fails.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
id=$1
out=$2

row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "no mutant $id in $table"; exit 2; }
IFS=$'\t' read -r _ file line _ _ _ old new _ <<<"$row"
top=$(basename "$file" .sv)

work=$(mkdir -p "$out" && cd "$out" && pwd)/$id
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp "$root/rtl/avh_pkg.sv" "$work/"
mkdir -p "$work/common"
cp "$root"/rtl/common/*.sv "$work/common/"
common=$(echo "$work"/common/*.sv)
cp "$root/$file" "$work/gold/$top.sv"
cp "$root/$file" "$work/gate/$top.sv"

# MUTATE
python3 "$here/mutate.py" "$work/gate/$top.sv" "$line" "$old" "$new"

# Bits of one net are proved together. One partition per bit gives about
# 7,500 partitions at the default configuration, far too many to run.
cat >"$work/$id.eqy" <<CFG
[gold]
read_slang --ignore-assertions $work/avh_pkg.sv $common $work/gold/$top.sv --top $top
prep -top $top

[gate]
read_slang --ignore-assertions $work/avh_pkg.sv $common $work/gate/$top.sv --top $top
prep -top $top

[collect *]
join *

[strategy sby]
use sby
engine smtbmc bitwuzla
CFG

cd "$work"
status=0
timeout "${EQUIV_TIMEOUT:-1200}" eqy -f -j "${EQUIV_JOBS:-2}" "$id.eqy" >eqy.log 2>&1 || status=$?
if [ $status -eq 0 ] && grep -q "DONE (PASS" eqy.log; then
  echo "$id equivalent"
else
  echo "$id not proved equivalent (status $status, see $work/eqy.log)"
  grep -E "Could not|ERROR|DONE" eqy.log | tail -n 5 || true
  exit 1
fi
