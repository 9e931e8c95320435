#!/usr/bin/env bash
# ============================================================================
# equivalence_layout.sh  Routed netlist against its synthesized netlist
# ============================================================================
# Usage: equivalence_layout.sh WORKDIR TOP SYNTH_NETLIST ROUTED_NETLIST
# Layout sizes cells and adds buffers but keeps every register, so the
# registers are paired one to one from the first cycle. Only exit 0 is a
# proof.
set -euo pipefail

if [[ $# -ne 4 ]]; then
  echo "usage: $0 WORKDIR TOP SYNTH_NETLIST ROUTED_NETLIST" >&2
  exit 5
fi
top=$2
budget_s=${EQ_BUDGET_S:-1800}
lib_dir=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM

# eqcheck refuses a path through a link and inputs in its working folder
mkdir -p "$1/in"
work=$(cd "$1" && pwd -P)
lib_dir=$(cd "$lib_dir" && pwd -P)
for netlist in "$3" "$4"; do
  [[ -s $netlist ]] || { echo "FAIL equivalence $top: no netlist $netlist" >&2; exit 5; }
done
cp "$3" "$work/in/synth.v"
cp "$4" "$work/in/routed.v"

libs=(asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
      asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
      asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeram7_256x256.lib fakeregfile_32x46.lib)
lib_list=$(printf "'$lib_dir/%s', " "${libs[@]}")

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/synth.v']
  - ['in/routed.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
registers: paired
mode: strict
coarse_cells: false
clock: ['i_clk']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: $budget_s
threads: 2
JOB

start=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/run.log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
verdict=$(grep -o 'Verdict: .*' "$work/run.log" | tail -1 || true)
echo "${verdict:-Verdict: none}" | fold -s -w 100
echo "exit $status after ${seconds}s, log $work/run.log"
if [[ $status -eq 0 ]]; then
  echo "PASS equivalence $top routed against synthesized"
else
  echo "FAIL equivalence $top routed against synthesized: exit $status"
fi
exit "$status"
