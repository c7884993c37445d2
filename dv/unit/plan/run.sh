#!/usr/bin/env bash
# Builds and runs the projection planner unit tests in build/plan (or BUILD_DIR)
set -u
ROOT="$(cd "$(dirname "$0")/../../.." && pwd)"
BUILD="${BUILD_DIR:-$ROOT/build/plan}"
RTL="${RTL_DIR:-$ROOT/rtl}"
TB="$ROOT/dv/unit/plan"
mkdir -p "$BUILD"

VFLAGS=(--binary --assert --timing -x-assign unique -x-initial unique -Wno-fatal -Wno-lint -Wno-style
  -O2 --Mdir)
RTL_FILES=("$RTL/fst_pkg.sv" "$RTL/fst_plan_pkg.sv" "$RTL/fst_ram_1r1w.sv" "$RTL/fst_fifo.sv"
  "$RTL/fst_plan_fetch.sv" "$RTL/fst_plan_proj.sv" "$RTL/fst_plan_emit.sv" "$RTL/fst_plan.sv")

passed=0
failed=0

build() {
  local name="$1"
  shift
  if ! verilator "${VFLAGS[@]}" "$BUILD/obj_$name" --top-module tb_plan "$@" -o "sim_$name" \
    "${RTL_FILES[@]}" "$TB/tb_plan.sv" >"$BUILD/build_$name.log" 2>&1; then
    echo "BUILD FAILED $name, see $BUILD/build_$name.log"
    return 1
  fi
}

run() {
  local name="$1" test="$2" seed="$3"
  local log="$BUILD/${name}_${test}_${seed}.log"
  "$BUILD/obj_$name/sim_$name" +TEST="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST $test PASSED" "$log"; then
    passed=$((passed + 1))
    echo "PASS $name $test seed $seed"
  else
    failed=$((failed + 1))
    echo "FAIL $name $test seed $seed (exit $rc), see $log"
  fi
}

# Both fields, frames up to 512 pixels wide
if build bidir -GBIDIR_EN=1 -GMAX_WIDTH=512; then
  run bidir zero 1
  run bidir field 2
  run bidir field 3
  run bidir field 4
  run bidir mixed 5
  run bidir err 6
  run bidir err 7
else
  failed=$((failed + 1))
fi

# Forward field only
if build fwd -GBIDIR_EN=0 -GMAX_WIDTH=512; then
  run fwd field 8
  run fwd mixed 9
else
  failed=$((failed + 1))
fi

# Full width
if build full -GBIDIR_EN=1 -GMAX_WIDTH=3840; then
  run full wide 10
else
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
