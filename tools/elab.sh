#!/usr/bin/env bash
# Usage: tools/elab.sh TOP FILE_LIST OUT_DIR
set -euo pipefail

top=$1
file_list=$2
out_dir=$3

command -v gatesyn >/dev/null || { echo "elab: gatesyn not found" >&2; exit 1; }
[ -f "$file_list" ] || { echo "elab: $file_list not found" >&2; exit 1; }
mkdir -p "$out_dir"

# Every macro model is read as a trusted file and its macro kept as a black box, as synthesis does.
options=()
for model in rtl/macros/*.sv; do
  options+=(--ours "$model")
  case $(basename "$model") in
    fake*) options+=(--blackbox "$(basename "$model" .sv)") ;;
  esac
done

sources=$out_dir/$top.sources.f
sed -e 's://.*$::' -e 's:#.*$::' "$file_list" | tr -s ' \t' '\n\n' | grep -v -e '^$' -e '^rtl/macros/' \
  > "$sources" || true

gatesyn lint --top "$top" --rules chip --no-latches "${options[@]}" -f "$sources" 2>&1 \
  | tee "$out_dir/$top.log"
