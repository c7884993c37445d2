#!/usr/bin/env bash
# Builds and runs the motion estimator unit tests in build/me (or BUILD_DIR)
set -u
ROOT="$(cd "$(dirname "$0")/../../.." && pwd)"
BUILD="${BUILD_DIR:-$ROOT/build/me}"
RTL="${RTL_DIR:-$ROOT/rtl}"
TB="$ROOT/dv/unit/me"
mkdir -p "$BUILD/model"
BUILD="$(cd "$BUILD" && pwd)"

VFLAGS=(--binary --assert --timing -x-assign unique -x-initial unique -Wno-fatal -Wno-lint -Wno-style
  -O2 --build-jobs 4 -I"$ROOT/dv/unit/swin" --Mdir)
RTL_FILES=("$RTL/fst_pkg.sv" "$RTL/fst_me_pkg.sv" "$RTL/fst_me_op_pkg.sv" "$RTL/fst_clkgate.sv"
  "$RTL/fst_ram_1r1w.sv" "$RTL/fst_ram_1p.sv" "$RTL/fst_fifo.sv" "$RTL/fst_swin_load.sv"
  "$RTL/fst_swin_read.sv" "$RTL/fst_swin.sv" "$RTL/fst_sad_array.sv" "$RTL/fst_me_refine.sv"
  "$RTL/fst_me_issue.sv" "$RTL/fst_me_fetch.sv" "$RTL/fst_me_field.sv" "$RTL/fst_me.sv")

passed=0
failed=0

# Reference model as a C library
rm -f "$BUILD"/model/*.o "$BUILD/model/libfst_model.a"
model_ok=1
for f in "$ROOT"/dv/model/fst_model*.c; do
  gcc -std=c99 -O2 -fPIC -c "$f" -o "$BUILD/model/$(basename "$f" .c).o" || model_ok=0
done
[ $model_ok -eq 1 ] && ar rcs "$BUILD/model/libfst_model.a" "$BUILD"/model/*.o || model_ok=0

build() {
  local name="$1"
  shift
  if [ $model_ok -ne 1 ] || ! verilator "${VFLAGS[@]}" "$BUILD/obj_$name" --top-module tb_me "$@" \
    -o "sim_$name" "${RTL_FILES[@]}" "$TB/tb_me.sv" "$BUILD/model/libfst_model.a" \
    >"$BUILD/build_$name.log" 2>&1; then
    echo "BUILD FAILED $name, see $BUILD/build_$name.log"
    return 1
  fi
}

# Tests run in the background and are collected by finish
pids=()
names=()
run() {
  local name="$1" test="$2" seed="$3"
  local log="$BUILD/${name}_${test}_${seed}.log"
  ("$BUILD/obj_$name/sim_$name" +TEST="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    >"$log" 2>&1
    rc=$?
    [ $rc -eq 0 ] && grep -q "TEST $test PASSED" "$log") &
  pids+=($!)
  names+=("$name $test $seed")
}

finish() {
  for i in "${!pids[@]}"; do
    set -- ${names[$i]}
    if wait "${pids[$i]}"; then
      passed=$((passed + 1))
      echo "PASS $1 $2 seed $3"
    else
      failed=$((failed + 1))
      echo "FAIL $1 $2 seed $3, see $BUILD/$1_$2_$3.log"
    fi
  done
  pids=()
  names=()
}

build fwd -GBIDIR_EN=0 &
fwd_build=$!
if build bidir -GBIDIR_EN=1; then
  run bidir shift 1
  run bidir sprite 2
  run bidir flat 3
  run bidir noise 4
  run bidir paths 5
  run bidir ranges 6
  run bidir sizes 7
  run bidir err 8
  run bidir reset 9
  run bidir perf 10
  run bidir sprite 15
  run bidir sizes 16
  run bidir noise 17
  run bidir flat 18
  run bidir reset 19
else
  failed=$((failed + 1))
fi
if wait $fwd_build; then
  run fwd shift 11
  run fwd sprite 12
  run fwd noise 13
  run fwd ranges 14
  run fwd sizes 20
  run fwd err 21
else
  failed=$((failed + 1))
fi
finish

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
