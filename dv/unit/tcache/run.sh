#!/usr/bin/env bash
# Builds and runs the planner and tile cache unit tests in build/tcache (or BUILD_DIR)
set -u
ROOT="$(cd "$(dirname "$0")/../../.." && pwd)"
BUILD="${BUILD_DIR:-$ROOT/build/tcache}"
RTL="${RTL_DIR:-$ROOT/rtl}"
TB="$ROOT/dv/unit/tcache"
mkdir -p "$BUILD"

VFLAGS=(--binary --assert --timing -x-assign unique -x-initial unique -Wno-fatal -Wno-lint -Wno-style
  -O2 --Mdir)
RTL_FILES=("$RTL/fst_pkg.sv" "$RTL/fst_plan_pkg.sv" "$RTL/fst_ram_1r1w.sv" "$RTL/fst_fifo.sv"
  "$RTL/fst_clkgate.sv" "$RTL/fst_plan_fetch.sv" "$RTL/fst_plan_proj.sv" "$RTL/fst_plan_emit.sv" "$RTL/fst_plan.sv" "$RTL/fst_tcache_tags.sv" "$RTL/fst_tcache_fill.sv"
  "$RTL/fst_tcache_data.sv" "$RTL/fst_tcache_parts.sv" "$RTL/fst_tcache.sv")

passed=0
failed=0

build() {
  local name="$1" width="$2"
  if ! verilator "${VFLAGS[@]}" "$BUILD/obj_$name" --top-module tb_tcache -GMAX_WIDTH="$width" \
    -o "sim_$name" "${RTL_FILES[@]}" "$TB/tb_tcache.sv" >"$BUILD/build_$name.log" 2>&1; then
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

# Full-size cache
if build full 3840; then
  run full zero 1
  run full zero 2
  run full perf 3
  run full vec 4
  run full vec 11
  run full err 5
  run full err 12
  run full reset 10
else
  failed=$((failed + 1))
fi

# Four sets of four ways, so every way of a set gets pinned
if build small 256; then
  run small zero 6
  run small pin 7
  run small pin 8
  run small pin 13
  run small pin 14
  run small err 9
  run small err 15
else
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
