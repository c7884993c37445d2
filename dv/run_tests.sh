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
mkdir -p "$tb"
tb=$(cd "$tb" && pwd)

# Reference model as a C library
mkdir -p "$tb/model"
rm -f "$tb"/model/*.o "$tb/model/libfst_model.a"
for f in dv/model/fst_model*.c; do
  gcc -std=c99 -O2 -fPIC -c "$f" -o "$tb/model/$(basename "$f" .c).o" || { echo "0 passed, 1 failed"; exit 1; }
done
ar rcs "$tb/model/libfst_model.a" "$tb"/model/*.o

# Selected lines of the list, or unlisted names with default seed and limit
selected=$tb/selected.txt
if [ ${#requested[@]} -eq 0 ]; then
  grep -v '^\s*\(#\|$\)' "$list" | awk '$4 != "manual"' >"$selected"
else
  : >"$selected"
  for t in "${requested[@]}"; do
    line=$(awk -v t="$t" '$1 == t' "$list")
    [ -n "$line" ] && echo "$line" >>"$selected" || echo "$t 1 5000000" >>"$selected"
  done
fi

# Sequences for the tests that read them, rendered while the testbenches build, unless the
# caller has rendered them already (SEQ_READY)
export SEQ_DIR=${SEQ_DIR:-$tb/seq}
rm -f "$tb/seqgen.failed"
if grep -q '^\(blend_\|me_\|ingest_\(still\|pan\|scene_cut\)_\)' "$selected" && [ -z "${SEQ_READY:-}" ]; then
  {
    python3 dv/gen/fst_seqgen.py "$SEQ_DIR" >"$tb/seqgen.log" 2>&1 || {
      echo "sequence generation failed, see $tb/seqgen.log"
      touch "$tb/seqgen.failed"
    }
  } &
fi

# Verilator writes every file on each run, so only the files that changed are copied from
# gen/ into obj/. Objects of unchanged files are kept, and a mutant build seeded from
# SEED_OBJ compiles only what its one line touched. The output groups are fixed, and the
# model library is named relative to obj/, so that neither the file set nor the makefile
# depends on JOBS or on the folder. Objects made by another version of this script or of
# Verilator are dropped.
stamp="$(cksum <"$root/dv/run_tests.sh") $(verilator --version)"

build_tb() {
  local build=$1 out=$tb/$1 params=()
  [ "$build" = minimal ] && params=(-GCADENCE_EN=0 -GBIDIR_EN=0 -GCMF_EN=0)
  if [ ! -d "$out/obj" ] && [ -n "${SEED_OBJ:-}" ]; then
    cp -a "$SEED_OBJ" "$out/obj"
  fi
  if [ "$(cat "$out/obj/stamp" 2>/dev/null)" != "$stamp" ]; then
    rm -rf "$out/obj"
    mkdir -p "$out/obj"
    echo "$stamp" >"$out/obj/stamp"
  fi
  mkdir -p "$out/gen"
  rm -f "$out/obj/fst_tb" "$out"/*.rc
  verilator --cc --exe --main --timing --assert -x-assign unique -x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
    -f "${RTL_FILELIST:-rtl/fst_$build.f}" \
    -Idv/tb -Idv/model \
    dv/tb/fst_tb_log_pkg.sv dv/tb/fst_ctl_if.sv dv/tb/fst_axil_if.sv dv/tb/fst_axi_if.sv \
    dv/tb/fst_axis_if.sv dv/tb/fst_tb_pkg.sv dv/tb/fst_tb_top.sv \
    -CFLAGS "-O2 -I$(cd dv/model && pwd -P)" -LDFLAGS ../../model/libfst_model.a \
    --top-module fst_tb_top "${params[@]}" \
    -j "$build_jobs" --output-groups 8 -Mdir "$out/gen" -o fst_tb || return 1
  local f
  for f in "$out"/gen/*; do
    cmp -s "$f" "$out/obj/${f##*/}" || cp "$f" "$out/obj/"
  done
  MAKEFLAGS= make -C "$out/obj" -f Vfst_tb_top.mk -j "$build_jobs"
}

build_jobs=$(((jobs + ${#builds[@]} - 1) / ${#builds[@]}))
for build in "${builds[@]}"; do
  echo "building $build"
  mkdir -p "$tb/$build"
  {
    start=$SECONDS
    build_tb "$build" >"$tb/$build/build.log" 2>&1
    echo "$build built in $((SECONDS - start)) s"
  } &
done
wait

# BUILD_ONLY stops here, failing if a build or the sequences failed
if [ -n "${BUILD_ONLY:-}" ]; then
  [ ! -e "$tb/seqgen.failed" ] || exit 1
  for build in "${builds[@]}"; do
    [ -x "$tb/$build/obj/fst_tb" ] || { echo "$build: build FAILED"; exit 1; }
  done
  exit 0
fi

# Every test of both builds in one pool, longest limit first
: >"$tb/runs.txt"
for build in "${builds[@]}"; do
  out=$tb/$build
  if [ -x "$out/obj/fst_tb" ]; then
    awk -v o="$out" '{ print o, $1, $2, $3 }' "$selected" >>"$tb/runs.txt"
  else
    tail -40 "$out/build.log"
    echo "$build: build FAILED"
  fi
done
sort -k4,4nr "$tb/runs.txt" | xargs -r -P "$jobs" -L 1 sh -c \
  '"$0/obj/fst_tb" +TEST=$1 +SEED=$2 +MAX_CYCLES=$3 +verilator+seed+$2 +verilator+rand+reset+2 +SEQ_DIR="$SEQ_DIR" \
     >"$0/$1.log" 2>&1; echo $? >"$0/$1.rc"'

passed=0
failed=0
for build in "${builds[@]}"; do
  out=$tb/$build
  while read -r name _ _ note; do
    log=$out/$name.log
    rc=$(cat "$out/$name.rc" 2>/dev/null || echo 1)
    if [ "$rc" = 0 ] && grep -qx "TEST $name PASSED" "$log"; then
      echo "PASS $build $name ($(grep -o -m1 'finish at [^;]*' "$log"), $(grep -o -m1 'cpu [0-9.]* s' "$log"))"
      passed=$((passed + 1))
    elif [ "${note:-}" = "known:$build" ]; then
      # Listed in doc/known_issues.rst: reported, not counted
      echo "KNOWN $build $name ($(grep -m1 'ERROR\|%Error' "$log" 2>/dev/null | cut -c1-150))"
    else
      echo "FAIL $build $name ($(grep -m1 'ERROR\|%Error' "$log" 2>/dev/null | cut -c1-150))"
      failed=$((failed + 1))
    fi
  done <"$selected"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
