#!/usr/bin/env bash
# Luma PSNR of the model's interpolated frames on the generated sequences
# Usage: dv/quality.sh [OUT_DIR]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/quality}
mkdir -p "$out" || exit 1
out=$(cd "$out" && pwd)
list=$root/dv/tests/cases/sequences.list

fail() {
  echo "quality: $*" >&2
  exit 1
}

# Model and sequence runner
for source in "$root"/dv/model/fst_model*.c; do
  gcc -std=c99 -O2 -c "$source" -o "$out/$(basename "$source" .c).o" || fail "model build failed"
done
gcc -std=c99 -O2 -I"$root/dv/model" "$root/dv/model/fst_run.c" "$out"/fst_model*.o -lm \
  -o "$out/fst_run" || fail "fst_run build failed"

# Sequences, and minterpolate scores where ffmpeg exists
names=$(awk '!/^[[:space:]]*(#|$)/ {print $1}' "$list")
if command -v ffmpeg >/dev/null 2>&1; then
  python3 "$root/dv/gen/fst_seqgen.py" "$out/seq" --minterpolate >"$out/seqgen.log" 2>&1 ||
    fail "sequence generation failed, see $out/seqgen.log"
else
  echo "ffmpeg not found: sprite sequences only, no minterpolate comparison"
  names=$(awk '!/^[[:space:]]*(#|$)/ && $2 == "sprites" {print $1}' "$list")
  only=()
  for name in $names; do only+=(--only "$name"); done
  python3 "$root/dv/gen/fst_seqgen.py" "$out/seq" "${only[@]}" >"$out/seqgen.log" 2>&1 ||
    fail "sequence generation failed, see $out/seqgen.log"
fi
[ -n "$names" ] || fail "no sequence in $list"

# One line per sequence and rate
printf '%-22s %5s %7s %9s %9s %14s\n' sequence rate frames "mean dB" ">=32 dB" "minterpolate"
total=0
good=0
for name in $names; do
  for rate in 24 60; do
    log=$out/${name}_${rate}.log
    "$out/fst_run" "$out/seq/$name" "$rate" 0 >"$log" 2>&1 || fail "fst_run failed on $name at $rate Hz, see $log"
    summary=$(tail -1 "$log")
    frames=$(echo "$summary" | awk '{print $1}')
    mean=$(echo "$summary" | sed -n 's/.*mean \([-0-9.]*\) dB.*/\1/p')
    above=$(echo "$summary" | sed -n 's/.*dB, \([0-9]*\) at or above.*/\1/p')
    [ -n "$frames" ] && [ -n "$mean" ] && [ -n "$above" ] || fail "no summary in $log"
    reference=-
    if [ -f "$out/seq/$name/minterpolate_$rate.txt" ]; then
      reference=$(sed -n 's/^mean //p' "$out/seq/$name/minterpolate_$rate.txt")
    fi
    printf '%-22s %5s %7s %9s %8s%% %14s\n' "$name" "$rate" "$frames" "$mean" \
      "$((100 * above / frames))" "$reference"
    total=$((total + frames))
    good=$((good + above))
  done
done
[ "$total" -gt 0 ] || fail "no interpolated frame"
echo "all: $good of $total interpolated frames at or above 32 dB ($((100 * good / total))%, target 90%)"
