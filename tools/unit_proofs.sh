#!/usr/bin/env bash
# Usage: tools/unit_proofs.sh TOP FILE_LIST SYNTH_DIR OUT_DIR THREADS [-define NAME=VALUE]..
# Proves a netlist synthesized with its units kept (synth.tcl -keep) against the RTL unit by unit with
# eqcheck. Each kept module is compared with its own source, the kept modules below it and the macros
# taken as boxes on both sides; variants of a module (NAME__HASH) are proved within the module above.
# UNITS, if set, limits the run to the units it names.
set -euo pipefail

top=$1
list=$2
synth_dir=$3
out_dir=$4
threads=$5
shift 5
defines=()
while [ $# -gt 0 ]; do
  case $1 in
    -define) defines+=(-D "$2"); shift 2 ;;
    *) echo "unit_proofs: unknown option $1" >&2; exit 1 ;;
  esac
done

for tool in gatesyn eqcheck; do
  command -v "$tool" >/dev/null || { echo "unit_proofs: $tool not found" >&2; exit 1; }
done
netlist=$synth_dir/$top.v
[ -f "$netlist" ] || { echo "unit_proofs: $netlist not found" >&2; exit 1; }

[ -n "${UNITS:-}" ] || rm -rf "$out_dir"
mkdir -p "$out_dir/in"
out_dir=$(cd "$out_dir" && pwd -P)

# Sources as synthesis reads them, without macro models and bound checkers
sources=()
expand() {
  local word nested=0
  for word in $(sed -e 's://.*$::' -e 's:#.*$::' "$1"); do
    if [ $nested -eq 1 ]; then
      expand "$word"
      nested=0
    elif [ "$word" = "-f" ]; then
      nested=1
    elif [[ $word != rtl/macros/* && $word != rtl/checkers/* && $word != +* ]]; then
      sources+=("$word")
    fi
  done
}
expand "$list"

# Slow-corner libraries of the standard cells. The macros are boxes of the reference, whose file of
# boxes serves both sides, so their libraries are left out.
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*.lib*; do
  base=$(basename "$lib" .gz)
  case $lib in
    *.gz) gunzip -c "$lib" > "$out_dir/in/$base" ;;
    *) cp "$lib" "$out_dir/in/$base" ;;
  esac
  libs+=("'in/$base'")
done
lib_list=$(IFS=,; echo "${libs[*]}" | sed "s/','/', '/g")

units=$(python3 syn/split_netlist.py "$netlist" "$top" /dev/null --list | grep -v -e '__')
status=0
[ -n "${UNITS:-}" ] || : > "$out_dir/results.txt"
for unit in $units; do
  if [ -n "${UNITS:-}" ] && [[ " $UNITS " != *" $unit "* ]]; then
    continue
  fi
  kept_below=$(python3 syn/split_netlist.py "$netlist" "$unit" /dev/null --list | grep -v -e '__' | grep -v -x "$unit" || true)
  direct=()
  for child in $kept_below; do
    direct+=(--box "$child")
  done
  boxes=()
  for model in rtl/macros/fake*.sv; do
    boxes+=(--blackbox "$(basename "$model" .sv)" "$model")
  done
  for child in $kept_below; do
    boxes+=(--blackbox "$child")
  done

  # Reference from the source, netlist of the unit without the kept modules below it
  gatesyn ref --top "$unit" --hierarchical "${boxes[@]}" "${defines[@]}" -o "$out_dir/in/$unit.ref.v" \
    --findings "$out_dir/in/$unit.findings" "${sources[@]}" > "$out_dir/$unit.ref.log" 2>&1 \
    || { echo "$unit reference failed" | tee -a "$out_dir/results.txt"; status=1; continue; }
  python3 syn/split_netlist.py "$netlist" "$unit" "$out_dir/in/$unit.v" "${direct[@]}"

  # An x of the source (a read past the end of an array, an open constant) may take any value in the
  # netlist, as gatesyn ref advises where its findings name one.
  golden_x=free
  if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$out_dir/in/$unit.findings"; then
    golden_x=dont_care
  fi

  cat > "$out_dir/$unit.yaml" <<JOB
input_paths:
  - ['in/$unit.ref.v', 'in/$unit.ref.v.boxes']
  - ['in/$unit.v', 'in/$unit.ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
budget_wall_s: ${EQCHECK_BUDGET_S:-1800}
threads: $threads
report_json: '$unit.json'
JOB
  start=$(date +%s)
  if (cd "$out_dir" && eqcheck --config "$unit.yaml" > "$unit.log" 2>&1); then
    result="proved"
  else
    result="not proved (exit $?)"
    status=1
  fi
  cells=$(grep -c '_ASAP7_75t_R ' "$out_dir/in/$unit.v" || true)
  [ $golden_x = free ] || result="$result, golden_x: $golden_x"
  printf '%-22s %8s cells %5d s  %s\n' "$unit" "$cells" $(( $(date +%s) - start )) "$result" | tee -a "$out_dir/results.txt"
done
exit $status
