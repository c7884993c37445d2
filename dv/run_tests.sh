#!/usr/bin/env bash
# Builds the top-level testbench per build and runs tests in parallel
# Usage: dv/run_tests.sh [default|minimal] [test...]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

builds=(default minimal)
if [ $# -gt 0 ] && { [ "$1" = default ] || [ "$1" = minimal ]; }; then
  builds=("$1")
  shift
fi
requested=("$@")
list=dv/tests/top_tests.list
jobs=${JOBS:-$(nproc)}
tb=${TB_DIR:-$root/build/tb}

# Reference model as a C library
mkdir -p "$tb/model"
rm -f "$tb"/model/*.o "$tb/model/libfst_model.a"
for f in dv/model/fst_model*.c; do
  gcc -std=c99 -O2 -fPIC -c "$f" -o "$tb/model/$(basename "$f" .c).o" || { echo "0 passed, 1 failed"; exit 1; }
done
ar rcs "$tb/model/libfst_model.a" "$tb"/model/*.o

# Sequences for the tests that read them, rendered once per run
export SEQ_DIR=${SEQ_DIR:-$tb/seq}
video='^\(blend_\|ingest_\(still\|pan\|scene_cut\)_\)'
if { [ ${#requested[@]} -eq 0 ] && grep -q "$video" "$list"; } ||
  printf '%s\n' "${requested[@]}" | grep -q "$video"; then
  python3 dv/gen/fst_seqgen.py "$SEQ_DIR" >"$tb/seqgen.log" 2>&1 ||
    echo "sequence generation failed, see $tb/seqgen.log"
fi

passed=0
failed=0
for build in "${builds[@]}"; do
  out=$tb/$build
  mkdir -p "$out"
  params=()
  [ "$build" = minimal ] && params=(-GCADENCE_EN=0 -GBIDIR_EN=0 -GCMF_EN=0)

  echo "building $build"
  if ! verilator --binary --timing --assert -x-assign unique -x-initial unique \
      -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
      -f "${RTL_FILELIST:-rtl/fst_$build.f}" \
      -Idv/tb -Idv/model \
      dv/tb/fst_tb_log_pkg.sv dv/tb/fst_ctl_if.sv dv/tb/fst_axil_if.sv dv/tb/fst_axi_if.sv \
      dv/tb/fst_axis_if.sv dv/tb/fst_tb_pkg.sv dv/tb/fst_tb_top.sv \
      "$tb/model/libfst_model.a" \
      -CFLAGS "-O2 -I$root/dv/model" \
      --top-module fst_tb_top "${params[@]}" \
      -j "$jobs" -Mdir "$out/obj" -o fst_tb >"$out/build.log" 2>&1; then
    tail -40 "$out/build.log"
    echo "$build: build FAILED"
    n=$(grep -v '^\s*\(#\|$\)' "$list" | awk '$4 != "manual"' | wc -l)
    [ ${#requested[@]} -gt 0 ] && n=${#requested[@]}
    failed=$((failed + n))
    continue
  fi

  # Selected lines of the list, or unlisted names with default seed and limit
  selected=$out/selected.txt
  : >"$selected"
  if [ ${#requested[@]} -eq 0 ]; then
    grep -v '^\s*\(#\|$\)' "$list" | awk '$4 != "manual"' >>"$selected"
  else
    for t in "${requested[@]}"; do
      line=$(awk -v t="$t" '$1 == t' "$list")
      [ -n "$line" ] && echo "$line" >>"$selected" || echo "$t 1 5000000" >>"$selected"
    done
  fi

  awk '{print $1, $2, $3}' "$selected" | xargs -P "$jobs" -L 1 sh -c \
    '"$0/obj/fst_tb" +TEST=$1 +SEED=$2 +MAX_CYCLES=$3 +verilator+seed+$2 +verilator+rand+reset+2 +SEQ_DIR="$SEQ_DIR" \
       >"$0/$1.log" 2>&1; echo $? >"$0/$1.rc"' "$out"

  while read -r name _; do
    log=$out/$name.log
    rc=$(cat "$out/$name.rc" 2>/dev/null || echo 1)
    if [ "$rc" = 0 ] && grep -qx "TEST $name PASSED" "$log"; then
      echo "PASS $build $name"
      passed=$((passed + 1))
    else
      echo "FAIL $build $name ($(grep -m1 'ERROR\|%Error' "$log" | cut -c1-150))"
      failed=$((failed + 1))
    fi
  done <"$selected"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
