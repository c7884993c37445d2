#!/usr/bin/env bash
# Builds and runs the AXI master unit tests in build/axi (or BUILD_DIR, on RTL_DIR)
set -u
ROOT="$(cd "$(dirname "$0")/../../.." && pwd)"
BUILD="${BUILD_DIR:-$ROOT/build/axi}"
RTL="${RTL_DIR:-$ROOT/rtl}"
TB="$ROOT/dv/unit/axi_master"
mkdir -p "$BUILD"

VFLAGS=(--binary --assert --timing -x-assign unique -x-initial unique -Wno-fatal -Wno-lint -Wno-style
  -O2 --Mdir)
RTL_FILES=("$RTL/fst_pkg.sv" "$RTL/fst_clkgate.sv" "$RTL/fst_ram_1p.sv" "$RTL/fst_ram_1r1w.sv" "$RTL/fst_fifo.sv" "$RTL/fst_axi_slice.sv"
  "$RTL/fst_axi_rd.sv" "$RTL/fst_axi_wr.sv" "$RTL/fst_axi_master.sv")

passed=0
failed=0

build() {
  local name="$1" top="$2"
  shift 2
  if ! verilator "${VFLAGS[@]}" "$BUILD/obj_$name" --top-module "$top" -o "sim_$name" \
    "${RTL_FILES[@]}" "$@" >"$BUILD/build_$name.log" 2>&1; then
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

# Storage wrappers used by the master
if build storage tb_storage "$TB/tb_storage.sv"; then
  run storage storage 1
  run storage storage 2
else
  failed=$((failed + 1))
fi

# The same with the RAMs over 4,096 bits built from macro models
if build macros tb_storage +define+FST_RAM_MACROS "$TB/asap7_macro_models.sv" "$TB/tb_storage.sv"; then
  run macros storage 3
else
  failed=$((failed + 1))
fi

if build axi tb_axi_master "$TB/tb_axi_master.sv"; then
  run axi clean 1
  run axi mixed 2
  run axi mixed 3
  run axi saturate 4
  run axi stall 5
  run axi storm 7
  run axi priority 6
else
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
