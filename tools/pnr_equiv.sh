#!/usr/bin/env bash
# Usage: pnr_equiv.sh TOP FILELIST NETLIST OUTDIR LIB..
# Proves a routed NETLIST against the RTL. The checker refuses inputs in its
# working folder and paths through links, so the netlist is copied one folder
# below the real OUTDIR. The macros come from their libraries (the LIB
# arguments whose cell names PNR_EQUIV_BOXES lists) as black boxes and are
# compared at their pins. PNR_EQUIV_HINTS may name the stages folder of the
# synthesis run, which guides the search. Extra job lines may come in
# PNR_EQUIV_JOB_EXTRA.
set -euo pipefail

top=$1
filelist=$2
netlist=$3
out=$4
shift 4

mkdir -p "$out/inputs"
work=$(cd "$out" && pwd -P)
boxes=()
for box in ${PNR_EQUIV_BOXES:-}; do
  for lib in "$@"; do
    if [ "$(basename "$lib" .lib)" = "$box" ]; then
      boxes+=(--lib "$lib")
    fi
  done
done
gatesyn ref --top "$top" "${boxes[@]}" -o "$work/inputs/ref.v" -F "$filelist" >"$work/ref.log" 2>&1 \
  || { tail -n 20 "$work/ref.log"; exit 4; }
cp "$netlist" "$work/inputs/routed.v"
hints=""
if [ -n "${PNR_EQUIV_HINTS:-}" ]; then
  rm -rf "$work/inputs/stages"
  cp -r "$PNR_EQUIV_HINTS" "$work/inputs/stages"
  hints="hints: ['inputs/stages']"
fi

libs=$(printf "'%s', " "$@")
cat >"$work/routed.job" <<JOB
input_paths:
  - ['inputs/ref.v', 'inputs/ref.v.boxes']
  - ['inputs/routed.v', 'inputs/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
report_json: 'equiv.json'
$hints
budget_wall_s: ${EQUIV_WALL:-2400}
threads: ${EQUIV_THREADS:-4}
budget_rss_gb: ${EQUIV_MEM_GB:-8}
${PNR_EQUIV_JOB_EXTRA:-}
JOB

cd "$work"
status=0
eqcheck --config routed.job >equiv.log 2>&1 || status=$?
verdict=$(grep -m1 'Verdict' equiv.log | sed 's/.*Verdict: //' || true)
echo "equivalence exit $status: ${verdict:-no verdict line}"
exit "$status"
