#!/usr/bin/env bash
# ============================================================================
# equivalence.sh  Netlist against its RTL with eqcheck
# ============================================================================
# Usage: equivalence.sh WORKDIR TOP FILELIST NETLIST_DIR [NAME=VALUE ..]
# NETLIST_DIR holds TOP.v and the stages folder of the same synthesis run.
# Words after NETLIST_DIR are parameters of TOP. EQ_BOXES names modules that
# both designs keep as black boxes, compared at their pins. The script exits
# with the checker's code, and only 0 is a proof.
set -euo pipefail

if [[ $# -lt 4 ]]; then
  echo "usage: $0 WORKDIR TOP FILELIST NETLIST_DIR [NAME=VALUE ..]" >&2
  exit 5
fi
top=$2
file_list=$3
budget_s=${EQ_BUDGET_S:-1800}
repo_dir=$(cd "$(dirname "$0")/.." && pwd -P)
lib_dir=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
boxes=(fakeram7_256x256 fakeregfile_32x46)
read -r -a children <<< "${EQ_BOXES:-}"

# eqcheck refuses a path through a link and inputs in its working folder, so
# the folders are resolved and every input goes one level down.
mkdir -p "$1/in" "$4"
work=$(cd "$1" && pwd -P)
netlist_dir=$(cd "$4" && pwd -P)
lib_dir=$(cd "$lib_dir" && pwd -P)
shift 4
parameters=("$@")

# ============================================================================
# Inputs
# ============================================================================
if [[ $netlist_dir != "$work/in" ]]; then
  rm -rf "$work/in/stages"
  cp "$netlist_dir/$top.v" "$work/in/$top.v"
  cp -r "$netlist_dir/stages" "$work/in/stages"
fi
[[ -s $work/in/$top.v && -d $work/in/stages ]] || {
  echo "FAIL equivalence $top: no netlist or stages in $netlist_dir" >&2
  exit 5
}

ref_options=(--top "$top")
for parameter in "${parameters[@]}"; do
  ref_options+=(-G "$parameter")
done
for box in "${boxes[@]}" "${children[@]}"; do
  ref_options+=(--blackbox "$box")
done
if [[ ${#children[@]} -gt 0 ]]; then
  ref_options+=(--boxes-by-parameters)
fi
(cd "$repo_dir" && gatesyn ref "${ref_options[@]}" --findings "$work/in/ref.findings" \
  -o "$work/in/ref.v" -f "$file_list" syn/asap7_macros.sv) > "$work/ref.log" 2>&1 || {
  tail -20 "$work/ref.log" >&2
  echo "FAIL equivalence $top: no reference" >&2
  exit 5
}

# An x, an undriven net or a full or parallel case of the RTL may take any
# value in the netlist, so such findings make x a don't-care. Otherwise the
# netlist must agree whatever an x holds.
awk '$1 !~ /^(wire|memory|module|file|box)$/' "$work/in/ref.findings" | sed 's/^/finding: /'
golden_x=free
if awk '$1 ~ /^(x|undriven|full_case|parallel_case)$/ { found = 1 } END { exit !found }' \
     "$work/in/ref.findings"; then
  golden_x=dont_care
fi
echo "golden_x: $golden_x"

# ============================================================================
# Job
# ============================================================================
# The macros come from their Liberty files, not from the reference's box
# file, because the stages of the synthesis run are read with the libraries
# alone and are left out where a macro is undefined. The registers are
# compared free, not one to one, after a reset of two cycles, because the top
# level registers its reset input once.
libs=(asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
      asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
      asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeram7_256x256.lib fakeregfile_32x46.lib)
lib_list=$(printf "'$lib_dir/%s', " "${libs[@]}")

# Child boxes
# Both designs read the child boxes from the reference's box file. The macros
# are taken out of it, as they come from the libraries.
golden_files="'in/ref.v'"
netlist_files="'in/$top.v'"
if [[ ${#children[@]} -gt 0 ]]; then
  awk -v macros="${boxes[*]}" '
    BEGIN { n = split(macros, list, " "); for (i = 1; i <= n; i++) macro[list[i]] = 1 }
    /^\(\* blackbox \*\)/ { held = $0; next }
    /^module / { name = $2; sub(/\(.*/, "", name); skip = (name in macro) }
    !skip { if (held != "") print held; print }
    { held = "" }
    /^endmodule/ { skip = 0 }
  ' "$work/in/ref.v.boxes" > "$work/in/boxes.v"
  golden_files+=", 'in/boxes.v'"
  netlist_files+=", 'in/boxes.v'"
fi

# A module with no reset input is claimed one way: every power-up of the
# netlist acts as some power-up of the RTL.
if grep -Eq '^\s*input\s+i_rst_n\s*;' "$work/in/ref.v"; then
  reset_lines=$'mode: reset\nreset: {i_rst_n: 0}\nreset_cycles: 2'
else
  reset_lines='mode: replace'
fi
# The first line alone, without a pipe that could end in SIGPIPE under pipefail
echo "${reset_lines%%$'\n'*}"
clock_line="clock: ['i_clk']"
if ! grep -Eq '^\s*input\s+i_clk\s*;' "$work/in/ref.v"; then
  clock_line=''
fi

cat > "$work/job.yaml" <<JOB
input_paths:
  - [$golden_files]
  - [$netlist_files]
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
registers: free
$reset_lines
golden_x: $golden_x
coarse_cells: true
$clock_line
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: $budget_s
threads: 2
JOB

# ============================================================================
# Proof
# ============================================================================
start=$(date +%s)
status=0
(cd "$work" && eqcheck --config job.yaml) > "$work/run.log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
verdict=$(grep -o 'Verdict: .*' "$work/run.log" | tail -1 || true)
echo "${verdict:-Verdict: none}" | fold -s -w 100
echo "exit $status after ${seconds}s, log $work/run.log"
if [[ $status -eq 0 ]]; then
  echo "PASS equivalence $top"
else
  echo "FAIL equivalence $top: exit $status"
fi
exit "$status"
