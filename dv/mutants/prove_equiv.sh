#!/usr/bin/env bash
set -euo pipefail

build=build/mutants_equiv
jobs=$(nproc)
table=dv/mutants/table.tsv
equiv=dv/mutants/equiv
ids=()

while [ $# -gt 0 ]; do
  case "$1" in
    --build) build=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    -*) echo "prove_equiv: unknown option $1" >&2; exit 2 ;;
    *) ids+=("$1"); shift ;;
  esac
done

for tool in python3 yosys eqy sby; do
  command -v "$tool" >/dev/null || { echo "prove_equiv: $tool not found" >&2; exit 1; }
done
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(ls "$equiv")
fi
[ ${#ids[@]} -gt 0 ] || { echo "prove_equiv: no proofs under $equiv" >&2; exit 1; }

# COPIES
# Writes <work>/gold and <work>/gate, copies of rtl/ where gate holds one changed line: the
# table row of the mutant, or the row of a control file.
make_copies() {
  local work=$1 id=$2 control=$3
  rm -rf "$work"
  mkdir -p "$work/tree"
  cp -r rtl "$work/tree/rtl"
  cp -r rtl "$work/gold"
  python3 - "$table" "$id" "$control" "$work/tree" <<'EOF'
import csv
import sys
from pathlib import Path

sys.path.insert(0, "dv/mutants")
from run import apply_mutant, read_table

table, mutant, control, tree = sys.argv[1:]
if control:
    with open(control) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    if len(rows) != 1:
        sys.exit(f"prove_equiv: {control} must hold exactly one row")
    row = rows[0]
else:
    rows = [row for row in read_table(table) if row["id"] == mutant]
    if len(rows) != 1:
        sys.exit(f"prove_equiv: no row {mutant} in {table}")
    row = rows[0]
try:
    note = apply_mutant(Path(tree), row)
except LookupError as error:
    sys.exit(f"prove_equiv: {mutant}: {error}")
print(f"{row['file']}: {row['old'].strip()} -> {row['new'].strip()}" + (f" ({note})" if note else ""))
EOF
  mv "$work/tree/rtl" "$work/gate"
  rm -rf "$work/tree"
  if diff -rq "$work/gold" "$work/gate" >/dev/null; then
    echo "prove_equiv: $id: the copies do not differ" >&2
    return 1
  fi
}

# A miter needs both copies of the changed module under names of their own.
rename_module() {
  local work=$1
  local file
  file=$(diff -rq "$work/gold" "$work/gate" | awk '{print $2}')
  file=${file#"$work/gold/"}
  local module
  module=$(sed -n 's/^module \([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' "$work/gold/$file" | head -1)
  sed -i "s/^module $module\b/module ${module}_gold/" "$work/gold/$file"
  sed -i "s/^module $module\b/module ${module}_gate/" "$work/gate/$file"
}

# Prints PASS, FAIL, UNKNOWN or ERROR.
prove() {
  local work=$1 id=$2
  cp "$equiv/$id"/* "$work/"
  if [ -f "$work/$id.eqy" ]; then
    (cd "$work" && eqy -f -j "$jobs" -d eqy "$id.eqy" >eqy.log 2>&1) || true
    sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' "$work/eqy.log" | tail -1 | grep . || echo ERROR
  elif [ -f "$work/$id.sby" ]; then
    rename_module "$work"
    (cd "$work" && sby -f "$id.sby" >sby.log 2>&1) || true
    sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' "$work/sby.log" | tail -1 | grep . || echo ERROR
  else
    echo ERROR
  fi
}

# PROOFS
# Each proof has a control, a line change on the same logic that really changes behaviour. The
# control must end with a counterexample. A control that is proved or left undecided shows that
# the setup cannot tell a fault from an equivalent change, so the proof counts as not run.
failed=0
for id in "${ids[@]}"; do
  work=$build/$id
  [ -d "$equiv/$id" ] || { echo "$id: no proof under $equiv" >&2; failed=1; continue; }

  change=$(make_copies "$work/proof" "$id" "") || { failed=1; continue; }
  echo "$id: $change"
  result=$(prove "$work/proof" "$id")
  case "$result" in
    PASS) echo "$id: equivalent, proved without a bound" ;;
    *) echo "$id: not proved ($result), see $work/proof" >&2; failed=1 ;;
  esac

  if [ -f "$equiv/$id/control.tsv" ]; then
    change=$(make_copies "$work/control" "$id" "$equiv/$id/control.tsv") || { failed=1; continue; }
    echo "$id control: $change"
    result=$(prove "$work/control" "$id")
    case "$result" in
      FAIL) echo "$id control: refuted with a counterexample, as it must be" ;;
      *) echo "$id control: $result instead of a counterexample, so $id counts as not run, see $work/control" >&2; failed=1 ;;
    esac
  else
    echo "$id: no control.tsv" >&2
    failed=1
  fi
done
exit $failed
