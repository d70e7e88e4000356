#!/usr/bin/env bash
# Usage: pnr_equiv.sh TOP SYNTH_NETLIST ROUTED_NETLIST OUTDIR LIB..
# Proves a routed netlist against the synthesized netlist that it was built
# from, with the checker's default rules. The synthesized netlist is proved
# against the RTL by equiv.sh; the two proofs together cover RTL to routed
# netlist. Gate against gate, the reset synchronizer pairs by its own
# registers, which it does not against the word-level RTL. The macros are
# library cells without a function and are compared at their pins. The
# checker refuses inputs in its working folder and paths through links, so
# both netlists are copied one folder below the real OUTDIR. Extra job lines
# may come in PNR_EQUIV_JOB_EXTRA.
set -euo pipefail

top=$1
golden=$2
routed=$3
out=$4
shift 4

mkdir -p "$out/inputs"
work=$(cd "$out" && pwd -P)
cp "$golden" "$work/inputs/synthesized.v"
cp "$routed" "$work/inputs/routed.v"

libs=$(printf "'%s', " "$@")
cat >"$work/routed.job" <<JOB
input_paths:
  - ['inputs/synthesized.v']
  - ['inputs/routed.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
clock: ['clk']
report_json: 'routed.json'
budget_wall_s: ${EQUIV_WALL:-2400}
threads: ${EQUIV_THREADS:-4}
budget_rss_gb: ${EQUIV_MEM_GB:-8}
${PNR_EQUIV_JOB_EXTRA:-}
JOB

cd "$work"
status=0
eqcheck --config routed.job >equiv.log 2>&1 || status=$?
verdict=$(grep -m1 'Verdict' equiv.log | sed 's/.*Verdict: //' || true)
echo "equivalence routed: exit $status: ${verdict:-no verdict line}"
exit "$status"
