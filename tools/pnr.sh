#!/usr/bin/env bash
# Usage: tools/pnr.sh NAME TOP Z OUT_DIR CORES [STEPS] [SETTINGS]
# Synthesis, the OpenROAD flow on laypnr, the layout checks and the eqcheck proof of one build. STEPS
# (default "synth layout proof") reruns later steps on an earlier run's files. SETTINGS is a comma
# list of NAME=VALUE, each a parameter of the top, +NAME=VALUE, a define, and @MODULE, a unit that
# synthesis keeps. With kept units the synthesized netlist is proved against the RTL unit by unit, and
# the routed netlist against the synthesized one; without, the routed netlist against the RTL.
set -euo pipefail

name=$1
top=$2
size=$3
out_dir=$4
cores=$5
steps=${6:-synth layout proof}
settings=${7:-}

step() {
  [[ " $steps " == *" $1 "* ]]
}

repo=$(pwd -P)
list=rtl/$top.f
[ -f "$list" ] || [ ! -f "rtl/$top.sv" ] || list=rtl/$top.sv
synth_options=(-define "BS_Z=$size")
unit_options=(-define "BS_Z=$size")
units=0
IFS=, read -r -a setting_list <<< "$settings"
for setting in "${setting_list[@]}"; do
  case $setting in
    +*) synth_options+=(-define "${setting#+}"); unit_options+=(-define "${setting#+}") ;;
    @*) synth_options+=(-keep "${setting#@}"); units=1 ;;
    ?*) synth_options+=(-parameter "$setting") ;;
  esac
done
for tool in gatesyn laypnr eqcheck; do
  command -v "$tool" >/dev/null || { echo "pnr $name: $tool not found" >&2; exit 1; }
done
[ -f "$list" ] || { echo "pnr $name: $list not found" >&2; exit 1; }
[ -d "${FLOW_HOME:-}" ] || { echo "pnr $name: FLOW_HOME is not set" >&2; exit 1; }

step synth && rm -rf "$out_dir"
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd -P)
synth_dir=$out_dir/synth
flow_dir=$out_dir/flow
proof_dir=$out_dir/proof
summary=$out_dir/summary.txt
results=$flow_dir/results/asap7/$top/base
reports=$flow_dir/reports/asap7/$top/base
stage_start=$(date +%s)
status=0

elapsed() {
  local now
  now=$(date +%s)
  echo "$1 $((now - stage_start)) s" >> "$out_dir/times.txt"
  stage_start=$now
}

# SYNTHESIS
if step synth; then
echo "pnr $name: synthesis of $top at Z = $size"
gatesyn tools/synth.tcl "$top" "$list" "$synth_dir" syn/constraints.sdc "$cores" "${synth_options[@]}" -proof \
  > "$out_dir/synth.log" 2>&1 || { tail -20 "$out_dir/synth.log"; exit 1; }
elapsed synthesis
{
  echo "build $name: $top at Z = $size${settings:+, $settings}"
  sed -n 's/^cells /synthesized cells: /p; s/^macros /macros: /p; s/^worst_setup_slack_ps /synthesis worst setup slack, slow corner: /p' \
    "$synth_dir/summary.txt"
} > "$summary.synth"
fi
cp "$summary.synth" "$summary"

# LAYOUT
# PNR_ALIGN_VIRTUAL_CLOCKS=1 on the flow's command line did not reach laypnr (LPN-0034 at the clock
# tree), so the alignment is set by a script that syn/corner_modes.tcl runs in each corner's mode
# after every read_sdc.
# laypnr's clock tree allows a tenth of the period as skew unless its own -max_skew sets a limit.
# On the Z = 16 top the default left about 100 ps at WC, which hold repair must pad out on every
# short register path. A limit of 60 ps gave a tree of 58 ps.
cts_args="-sink_clustering_enable -repair_clock_nets -max_skew 60"
if step layout; then
echo "pnr $name: layout"
rm -rf "$flow_dir"
if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" DESIGN_NAME="$top" \
  SYNTH_NETLIST_FILES="$synth_dir/$top.v" WORK_HOME="$flow_dir" OPENROAD_EXE="$(command -v laypnr)" \
  MODE_SETUP_TCL="$repo/tools/align_clocks.tcl" PRE_FILLCELL_TCL="$repo/tools/route_repair.tcl" CTS_ARGS="$cts_args" NUM_CORES="$cores" finish > "$out_dir/flow.log" 2>&1; then
  elapsed layout
  tail -30 "$out_dir/flow.log"
  echo "pnr $name: the flow failed, see $out_dir/flow.log" >&2
  exit 1
fi
elapsed layout
fi

# CHECKS
echo "pnr $name: layout checks"
python3 syn/check_layout.py "$reports" --corners WC BC --summary "$out_dir/checks.txt" || status=1
cat "$out_dir/checks.txt" >> "$summary" 2>/dev/null || echo "layout checks: no figures" >> "$summary"

# EQUIVALENCE
# eqcheck refuses inputs in its working folder and paths through links, so the inputs lie one folder
# below the real folder it runs in.
if step proof; then
rm -rf "$proof_dir"
mkdir -p "$proof_dir/in"
# The slow-corner Liberty files of the standard cells and of every macro with a model.
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*.lib* \
  $(for model in rtl/macros/fake*.sv; do echo "$lib_dir/$(basename "$model" .sv).lib"; done); do
  base=$(basename "$lib" .gz)
  case $lib in
    *.gz) gunzip -c "$lib" > "$proof_dir/in/$base" ;;
    *) cp "$lib" "$proof_dir/in/$base" ;;
  esac
  libs+=("'in/$base'")
done
lib_list=$(IFS=,; echo "${libs[*]}" | sed "s/','/', '/g")
cp "$results/6_final.v" "$synth_dir/$top.ref.v.boxes" "$proof_dir/in/"

if [ $units -eq 1 ]; then
  echo "pnr $name: equivalence of the synthesized netlist, unit by unit"
  if tools/unit_proofs.sh "$top" "$list" "$synth_dir" "$out_dir/units" "$cores" "${unit_options[@]}" \
    > "$out_dir/units.log" 2>&1; then
    echo "equivalence of the synthesized netlist, unit by unit: proved" >> "$summary"
  else
    echo "equivalence of the synthesized netlist, unit by unit: not proved" >> "$summary"
    status=1
  fi
  sed 's/^/  /' "$out_dir/units/results.txt" >> "$summary" 2>/dev/null || true
  elapsed "unit proofs"

  # Both netlists hold the same registers under the same names, so they are compared one to one,
  # and the macros are the Liberty cells of both.
  echo "pnr $name: equivalence of the routed and the synthesized netlist"
  cp "$synth_dir/$top.v" "$proof_dir/in/$top.synth.v"
  cat > "$proof_dir/job.yaml" <<JOB
input_paths:
  - ['in/$top.synth.v']
  - ['in/6_final.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
registers: paired
clock: ['clk']
budget_wall_s: ${EQCHECK_BUDGET_S:-1800}
threads: ${EQCHECK_THREADS:-$cores}
report_json: 'report.json'
JOB
  proof_name="equivalence of the routed and the synthesized netlist"
else
  echo "pnr $name: equivalence of the routed netlist"
  cp "$synth_dir/$top.ref.v" "$proof_dir/in/"
  cp -r "$synth_dir/stages" "$proof_dir/in/stages"
  cat > "$proof_dir/job.yaml" <<JOB
input_paths:
  - ['in/$top.ref.v', 'in/$top.ref.v.boxes']
  - ['in/6_final.v', 'in/$top.ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQCHECK_BUDGET_S:-1800}
threads: ${EQCHECK_THREADS:-$cores}
report_json: 'report.json'
JOB
  proof_name="equivalence of the routed netlist"
fi
if (cd "$proof_dir" && eqcheck --config job.yaml > eqcheck.log 2>&1); then
  echo "$proof_name: proved" >> "$summary"
else
  rc=$?
  echo "$proof_name: not proved (exit $rc)" >> "$summary"
  tail -20 "$proof_dir/eqcheck.log"
  status=1
fi
elapsed equivalence
fi

cat "$out_dir/times.txt" >> "$summary"
cat "$summary"
exit $status
