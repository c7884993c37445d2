#!/usr/bin/env bash
# Interpolator and output stage unit test; exits non-zero on any failure
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$root/build/interp
mkdir -p "$build"

rtl=(
  "$root/rtl/fst_pkg.sv"
  "$root/rtl/fst_clkgate.sv"
  "$root/rtl/fst_ram_1r1w.sv"
  "$root/rtl/fst_fifo.sv"
  "$root/rtl/fst_axi_slice.sv"
  "$root/rtl/fst_interp_bilinear.sv"
  "$root/rtl/fst_interp_mode.sv"
  "$root/rtl/fst_interp_blend.sv"
  "$root/rtl/fst_interp.sv"
  "$root/rtl/fst_out.sv"
)
bench=("$root/dv/unit/interp/tb_interp.sv" "$root/dv/unit/interp/interp_ref.c")

passed=0
failed=0
declare -A built

# Build once per configuration: name CMF_EN FIFO_DEPTH
build_case() {
  local name=$1 cmf=$2 depth=$3
  [ -n "${built[$name]:-}" ] && return "${built[$name]}"
  verilator --binary --timing --assert -x-assign unique -x-initial unique -Wno-fatal \
    -GCMF_EN="$cmf" -GFIFO_DEPTH="$depth" --top-module tb_interp \
    --Mdir "$build/$name" -o Vtb_interp -CFLAGS -O1 "${rtl[@]}" "${bench[@]}" \
    >"$build/$name.build.log" 2>&1
  built[$name]=$?
  return "${built[$name]}"
}

run_case() {
  local name=$1 cmf=$2 depth=$3 seed=$4
  local log=$build/$name.seed$seed.log
  if ! build_case "$name" "$cmf" "$depth"; then
    echo "FAIL $name seed $seed: build, see $build/$name.build.log"
    failed=$((failed + 1))
    return
  fi
  if "$build/$name/Vtb_interp" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1 &&
    grep -q '^PASS' "$log" && ! grep -q -E '^(ERROR|FAIL)|%Error' "$log"; then
    echo "PASS $name seed $seed: $(grep 'beats checked' "$log")"
    passed=$((passed + 1))
  else
    echo "FAIL $name seed $seed, see $log"
    failed=$((failed + 1))
  fi
}

for seed in 1 2 3; do
  run_case cmf1 1 32 "$seed"
done
for seed in 1 2; do
  run_case cmf0 0 32 "$seed"
done
run_case cmf1_deep 1 256 4

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
