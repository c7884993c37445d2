# Steps shared by the unit run.sh scripts: build each testbench once, then run in parallel
set -u
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
unit=$(basename "$(cd "$(dirname "$0")" && pwd)")
build=${BUILD_DIR:-$root/build/$unit}
rtl=${RTL_DIR:-$root/rtl}
tb=$root/dv/unit/$unit
jobs=${JOBS:-$(nproc)}
mkdir -p "$build"
build=$(cd "$build" && pwd)

declare -A bench_args
runs=()

# Testbench builds: name, top module, Verilator arguments
testbench() {
  local name=$1
  shift
  bench_args[$name]=$(printf '%q ' "$@")
}

# Runs: testbench, test, seed, and a cycle limit for testbenches that read +MAX_CYCLES
run() {
  runs+=("$1 $2 $3 ${4:-0}")
}

build_bench() {
  local name=$1 build_jobs=$2 start=$SECONDS
  eval "local args=(${bench_args[$name]})"
  rm -f "$build/obj_$name/sim"
  MAKEFLAGS= verilator --binary --assert --timing -x-assign unique -x-initial unique -Wno-fatal \
    -Wno-lint -Wno-style -O2 -j "$build_jobs" --Mdir "$build/obj_$name" -o sim \
    --top-module "${args[@]}" >"$build/build_$name.log" 2>&1
  echo "$unit $name built in $((SECONDS - start)) s"
}

run_one() {
  local name=$1 test=$2 seed=$3 limit=$4
  local log=$build/${name}_${test}_${seed}.log args=()
  [ "$limit" = 0 ] || args=(+MAX_CYCLES="$limit")
  "$build/obj_$name/sim" +TEST="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    "${args[@]}" >"$log" 2>&1
  echo $? >"$log.rc"
}

# Runs picked by test, testbench or testbench/test name, or all of them without arguments
run_selected() {
  local selected=() run name test seed
  for run in "${runs[@]}"; do
    read -r name test seed _ <<<"$run"
    if [ $# -eq 0 ] || printf '%s\n' "$@" | grep -qx -e "$test" -e "$name" -e "$name/$test"; then
      selected+=("$run")
    fi
  done
  if [ ${#selected[@]} -eq 0 ]; then
    echo "no $unit test named $*"
    echo "0 passed, 1 failed"
    exit 1
  fi

  for run in "${selected[@]}"; do
    read -r name test seed _ <<<"$run"
    rm -f "$build/${name}_${test}_${seed}.log.rc"
  done

  # Builds in parallel, sharing JOBS, each with its own log
  local needed count
  needed=$(printf '%s\n' "${selected[@]}" | awk '!seen[$1]++ { print $1 }')
  count=$(echo "$needed" | wc -l)
  for name in $needed; do
    build_bench "$name" $(((jobs + count - 1) / count)) &
  done
  wait
  for name in $needed; do
    [ -x "$build/obj_$name/sim" ] || echo "BUILD FAILED $unit $name, see $build/build_$name.log"
  done

  export -f run_one
  export build
  printf '%s\n' "${selected[@]}" | while read -r name test seed limit; do
    [ -x "$build/obj_$name/sim" ] && echo "$name $test $seed $limit"
  done | xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _

  # A run passes on exit 0 with its pass line and no error line
  local passed=0 failed=0 log
  for run in "${selected[@]}"; do
    read -r name test seed _ <<<"$run"
    log=$build/${name}_${test}_${seed}.log
    if [ "$(cat "$log.rc" 2>/dev/null)" = 0 ] && grep -q -x -E "TEST $test PASSED|PASS" "$log" &&
      ! grep -q -E '^(ERROR|FAIL)|%Error' "$log"; then
      echo "PASS $unit $name $test seed $seed"
      passed=$((passed + 1))
    else
      echo "FAIL $unit $name $test seed $seed, see $log"
      failed=$((failed + 1))
    fi
  done
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
}
