#!/bin/sh
# Builds the reference model, runs its C unit test and a Verilator DPI smoke test
set -e
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/model}
mkdir -p "$out"
out=$(cd "$out" && pwd)
cc=${CC:-gcc}
flags="-std=c99 -O2 -Wall -Wextra -pedantic -Werror -fPIC"

# library
for unit in "" _regs _sched _decim _interp _plan _me _vpp _pair _fallback; do
  $cc $flags -c "$root/dv/model/fst_model$unit.c" -o "$out/fst_model$unit.o"
done
rm -f "$out/libfst_model.a"
ar rcs "$out/libfst_model.a" "$out"/fst_model*.o

# sequence runner, used by the quality measurement
$cc $flags "$root/dv/model/fst_run.c" "$out/libfst_model.a" -lm -o "$out/fst_run"

# C unit tests
$cc $flags "$root/dv/model/test_model.c" "$out/libfst_model.a" -o "$out/test_model"
"$out/test_model" | tee "$out/test_model.log"
$cc $flags "$root/dv/model/test_plan.c" "$out/libfst_model.a" -o "$out/test_plan"
"$out/test_plan" | tee "$out/test_plan.log"
$cc $flags "$root/dv/model/test_me.c" "$out/libfst_model.a" -o "$out/test_me"
"$out/test_me" | tee "$out/test_me.log"
$cc $flags "$root/dv/model/test_fallback.c" "$out/libfst_model.a" -o "$out/test_fallback"
"$out/test_fallback" | tee "$out/test_fallback.log"

# DPI smoke test, a missing Verilator counts as a failure
if command -v verilator >/dev/null 2>&1; then
  verilator --binary -Wall -Wno-DECLFILENAME --top-module dpi_smoke -Mdir "$out/dpi_smoke" \
    -I"$root/dv/model" "$root/dv/model/dpi_smoke.sv" "$out/libfst_model.a" -CFLAGS -O2 \
    >"$out/dpi_smoke_build.log" 2>&1 || { cat "$out/dpi_smoke_build.log"; echo "dpi: 0 passed, 1 failed" >"$out/dpi_smoke.log"; }
  if [ -x "$out/dpi_smoke/Vdpi_smoke" ]; then
    "$out/dpi_smoke/Vdpi_smoke" | grep -v '^-' | tee "$out/dpi_smoke.log"
  fi
else
  echo "dpi: verilator not found"
  echo "dpi: 0 passed, 1 failed" >"$out/dpi_smoke.log"
fi

# generated sequences through the model under the linear-blend policy, so NumPy can
# recompute every output frame from zero vectors
: >"$out/sequences.log"
for run in "sprites_320 60" "testsrc2_frac_320 24"; do
  set -- $run
  rm -rf "$out/dump_$1"
  mkdir -p "$out/dump_$1"
  if python3 "$root/dv/gen/fst_seqgen.py" "$out/seq" --only "$1" >/dev/null &&
    "$out/fst_run" "$out/seq/$1" "$2" 6 "$out/dump_$1" >"$out/run_$1.log"; then
    python3 "$root/dv/model/check_model.py" "$out/seq/$1" "$2" "$out/dump_$1" |
      sed "s/^/$1: /" | tee -a "$out/sequences.log" || true
  else
    echo "$1: 0 passed, 1 failed" | tee -a "$out/sequences.log"
  fi
done

# totals
cat "$out/test_model.log" "$out/test_plan.log" "$out/test_me.log" "$out/test_fallback.log" "$out/dpi_smoke.log" "$out/sequences.log" |
  sed -n 's/^\([a-z0-9_]*: \)\{0,1\}\([0-9]*\) passed, \([0-9]*\) failed$/\2 \3/p' |
  awk '{ p += $1; f += $2; n++ } END { if (n != 7) f++; printf "%d passed, %d failed\n", p, f; exit f != 0 }'
