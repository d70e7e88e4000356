#!/usr/bin/env bash
# Usage: equiv.sh TOP FILELIST OUTDIR LIB..
# Proves OUTDIR/netlist.v (from synth.tcl, with OUTDIR/stages) against the RTL
# in two parts, each with the checker's default rules:
#  - the top, with every module of EQUIV_KEEP as a black box in both designs
#    and the macros of EQUIV_BOXES compared at their pins;
#  - each module of EQUIV_KEEP alone, against its own RTL.
# The reset synchronizer drives the asynchronous clears, and the checker pairs
# it only as a module of its own, so it is kept through synthesis and proved
# apart. The work folder is OUTDIR/equiv; the checker refuses inputs in its
# working folder, so they lie one folder below. Extra job lines may come in
# EQUIV_JOB_EXTRA, one key per line.
set -euo pipefail

top=$1
filelist=$2
out=$3
shift 3

work_root=$(mkdir -p "$out/equiv/inputs" && cd "$out/equiv" && pwd -P)
netlist=$(cd "$out" && pwd -P)/netlist.v
stages=$(cd "$out" && pwd -P)/stages
filelist=$(cd "$(dirname "$filelist")" && pwd -P)/$(basename "$filelist")

boxes=()
for box in ${EQUIV_BOXES:-}; do
  for lib in "$@"; do
    if [ "$(basename "$lib" .lib)" = "$box" ]; then
      boxes+=(--lib "$lib")
    fi
  done
done
kept=()
for module in ${EQUIV_KEEP:-}; do
  kept+=(--blackbox "$module")
done
libs=$(printf "'%s', " "$@")

# $1 job name, $2 top, $3 golden, $4 candidate, $5 hints folder or empty
run_job() {
  local name=$1 job_top=$2 golden=$3 candidate=$4 hints=$5
  local hint_line=""
  if [ -n "$hints" ]; then
    hint_line="hints: ['$hints']"
  fi
  cat >"$work_root/$name.job" <<JOB
input_paths:
  - ['$golden', '$golden.boxes']
  - ['$candidate', '$golden.boxes']
verilog_design1_top: '$job_top'
verilog_design2_top: '$job_top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
report_json: '$name.json'
$hint_line
budget_wall_s: ${EQUIV_WALL:-2400}
threads: ${EQUIV_THREADS:-4}
budget_rss_gb: ${EQUIV_MEM_GB:-8}
${EQUIV_JOB_EXTRA:-}
JOB
  local status=0
  (cd "$work_root" && eqcheck --config "$name.job" >"$name.log" 2>&1) || status=$?
  local verdict
  verdict=$(grep -m1 'Verdict' "$work_root/$name.log" | sed 's/.*Verdict: //' || true)
  echo "equivalence $name: exit $status: ${verdict:-no verdict line}"
  return "$status"
}

# TOP WITH THE KEPT MODULES AS BOXES
gatesyn ref --top "$top" "${boxes[@]}" "${kept[@]}" -o "$work_root/inputs/ref.v" -F "$filelist" \
  >"$work_root/ref.log" 2>&1 || { tail -n 20 "$work_root/ref.log"; exit 4; }
python3 "$(dirname "$0")/netlist_modules.py" drop "$netlist" "$work_root/inputs/netlist.v" ${EQUIV_KEEP:-}
rm -rf "$work_root/inputs/stages"
cp -r "$stages" "$work_root/inputs/stages"
failed=0
run_job top "$top" inputs/ref.v inputs/netlist.v inputs/stages || failed=1

# KEPT MODULES ALONE
for module in ${EQUIV_KEEP:-}; do
  gatesyn ref --top "$module" -o "$work_root/inputs/$module.ref.v" -F "$filelist" \
    >"$work_root/$module.ref.log" 2>&1 || { tail -n 20 "$work_root/$module.ref.log"; exit 4; }
  python3 "$(dirname "$0")/netlist_modules.py" take "$netlist" "$work_root/inputs/$module.v" "$module"
  run_job "$module" "$module" "inputs/$module.ref.v" "inputs/$module.v" "" || failed=1
done

exit "$failed"
