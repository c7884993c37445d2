#!/usr/bin/env bash
# Builds and runs the search-window and SAD-array unit tests in build/swin (or BUILD_DIR)
set -u
ROOT="$(cd "$(dirname "$0")/../../.." && pwd)"
BUILD="${BUILD_DIR:-$ROOT/build/swin}"
RTL="${RTL_DIR:-$ROOT/rtl}"
TB="$ROOT/dv/unit/swin"
mkdir -p "$BUILD"
BUILD="$(cd "$BUILD" && pwd)"

VFLAGS=(--binary --assert --timing -x-assign unique -x-initial unique -Wno-fatal -Wno-lint -Wno-style
  -O2 --build-jobs 4 -I"$TB" --Mdir)
COMMON=("$RTL/fst_pkg.sv" "$RTL/fst_me_pkg.sv" "$RTL/fst_clkgate.sv")
SWIN_FILES=("$RTL/fst_ram_1r1w.sv" "$RTL/fst_ram_1p.sv" "$RTL/fst_swin_load.sv" "$RTL/fst_swin_read.sv"
  "$RTL/fst_swin.sv")
SAD_FILES=("$RTL/fst_sad_array.sv")

passed=0
failed=0

build() {
  local name="$1" top="$2"
  shift 2
  if ! verilator "${VFLAGS[@]}" "$BUILD/obj_$name" --top-module "$top" -o "sim_$name" \
    "${COMMON[@]}" "$@" >"$BUILD/build_$name.log" 2>&1; then
    echo "BUILD FAILED $name, see $BUILD/build_$name.log"
    return 1
  fi
}

# Runs one test in the background; results are collected by finish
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
  names+=("$name $test seed $seed")
}

finish() {
  for i in "${!pids[@]}"; do
    if wait "${pids[$i]}"; then
      passed=$((passed + 1))
      echo "PASS ${names[$i]}"
    else
      failed=$((failed + 1))
      echo "FAIL ${names[$i]}, see $BUILD/$(echo "${names[$i]}" | awk '{print $1 "_" $2 "_" $4}').log"
    fi
  done
  pids=()
  names=()
}

build swin tb_swin "${SWIN_FILES[@]}" "$TB/tb_swin.sv" &
swin_build=$!
if build sad tb_sad "${SAD_FILES[@]}" "$TB/tb_sad.sv"; then
  run sad sad_rand 1
  run sad sad_rand 2
  run sad sad_gate 3
  run sad sad_gate 4
else
  failed=$((failed + 1))
fi

if wait $swin_build; then
  run swin basic 1
  run swin basic 2
  run swin edges 3
  run swin stall 4
  run swin err 5
  run swin err 6
  run swin reset 7
  run swin reset 8
else
  failed=$((failed + 1))
fi
finish

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
