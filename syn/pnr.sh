#!/usr/bin/env bash
# Layout of a reduced-size minimal build through the stock OpenROAD flow, slow and fast corners
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$root/build/pnr}")
filelist=${FILELIST:-rtl/fst_minimal.f}
params=${PARAMS:-CADENCE_EN 0 BIDIR_EN 0 CMF_EN 0 MAX_WIDTH 320 MAX_HEIGHT 180}
top=${TOP:-fst_frc_top}
target=${TARGET:-finish}

# The run works on its own copy of rtl/ and syn/, so edits made meanwhile cannot reach it
mkdir -p "$out"
rm -rf "$out/rtl" "$out/syn"
cp -r "$root/rtl" "$root/syn" "$out/"
cd "$out"

expand() {
  local line
  while read -r line || [[ -n $line ]]; do
    case $line in
      '' | //*) ;;
      -f\ *) expand "${line#-f }" ;;
      *) echo "$out/$line" ;;
    esac
  done <"$1"
}

export FST_TOP=$top FST_NICKNAME=${top}_pnr FST_SYN_DIR=$out/syn
FST_FILES=$(expand "$filelist" | tr "\n" " ")
export FST_FILES
export FST_PARAMS=$params

# RAM wrappers map arrays over 4,096 bits to macros (config.mk). Any other array that big is
# mocked as one row and listed below, so its area and address paths are missing.
export SYNTH_MOCK_LARGE_MEMORIES=1

echo "pnr: $top ($params) from $filelist, target $target, in $out"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$out/syn/config.mk" NUM_CORES="${NUM_CORES:-4}" "$target"

# Summary
reports=$out/reports/asap7/${top}_pnr/base
echo "pnr: memories mocked as one row:"
sed 's/^/  /' "$reports/synth_mocked_memories.txt" | grep . || echo "  none"
grep -A 4 -E "^finish report_(tns|worst_slack)$" "$reports/6_finish.rpt"
grep -h "^Design area" "$out/logs/asap7/${top}_pnr/base/6_report.log"
