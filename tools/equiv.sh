#!/usr/bin/env bash
# Usage: equiv.sh TOP FILELIST OUTDIR LIB..
# Proves OUTDIR/netlist.v (from synth.tcl, with OUTDIR/stages) against the RTL.
# Extra job lines may come in EQUIV_JOB_EXTRA, one key per line.
set -euo pipefail

top=$1
filelist=$2
out=$3
shift 3

gatesyn ref --top "$top" -o "$out/ref.v" -F "$filelist" >"$out/ref.log" 2>&1

libs=$(printf "'%s', " "$@")
work=$(cd "$out/.." && pwd -P)
name=$(basename "$out")
cat >"$work/$name.job" <<JOB
input_paths:
  - ['$name/ref.v', '$name/ref.v.boxes']
  - ['$name/netlist.v', '$name/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['$name/stages']
budget_wall_s: ${EQUIV_WALL:-1800}
${EQUIV_JOB_EXTRA:-}
JOB

cd "$work"
status=0
eqcheck --config "$name.job" >"$name/equiv.log" 2>&1 || status=$?
grep -m1 'Verdict' "$name/equiv.log" | sed 's/.*Verdict: //' || true
exit "$status"
