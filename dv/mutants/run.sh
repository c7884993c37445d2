#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to its own copy of rtl/ and runs the test named in its
# row against that copy. A mutant is killed when the test fails, its watchdog included. A
# build error, a missing line or the wall-clock limit is reported as an error, never as a kill.
#   usage: run.sh [ID...]
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
out=${BUILD_DIR:-$root/build/mutants}
jobs=${JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-7200}
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out/base.ok" "$out/base.failed"

# Test column: top:<test>, unit:<unit> for all of its tests, or unit:<unit>:<test>
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/$id start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  local have
  have=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^\s+//')
  if [ "$have" != "$old" ]; then
    echo "$id ERROR line $file:$line no longer reads as in the table"
    return 2
  fi
  local indent
  indent=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^(\s*).*/\1/')
  NEWLINE="$indent$new" perl -i -pe "if (\$. == $line) { \$_ = \$ENV{NEWLINE} . \"\\n\" }" "$dir/$file"

  local kind name unit_test log=$dir/test.log
  IFS=: read -r kind name unit_test <<<"$test"
  case $kind in
    top)
      # The top-level testbench starts from the objects of the unmutated build
      while [ ! -e "$out/base.ok" ]; do
        [ -e "$out/base.failed" ] && { echo "$id ERROR base build failed, see $out/base.log"; return 2; }
        sleep 5
      done
      ln -s "$root/dv" "$dir/dv"
      SEED_OBJ=$out/base/tb/default/obj SEQ_DIR=$out/seq SEQ_READY=1 TB_DIR=$dir/tb JOBS=1 \
        timeout "$limit" bash "$dir/dv/run_tests.sh" default "$name" >"$log" 2>&1
      ;;
    unit)
      RTL_DIR=$dir/rtl BUILD_DIR=$dir/unit JOBS=1 \
        timeout "$limit" bash "dv/unit/$name/run.sh" $unit_test >"$log" 2>&1
      ;;
    *)
      echo "$id ERROR unknown test kind '$test'"
      return 2
      ;;
  esac
  local rc=$? took="$((SECONDS - start)) s, $(grep -o -m1 'built in [0-9]* s' "$log")"
  if [ $rc -eq 124 ]; then
    echo "$id ERROR wall-clock limit of $limit s, see $log"
    return 2
  fi
  if grep -q -i -E 'build failed|%Error:.*(syntax|Cannot find|not found)' "$log"; then
    echo "$id ERROR build failed, see $log"
    return 2
  fi
  if [ $rc -ne 0 ]; then
    echo "$id KILLED by $test ($took)"
    return 0
  fi
  echo "$id SURVIVED $test ($took)"
  return 1
}
export -f run_one
export root out limit

rows=$(tail -n +2 "$table" | awk -F'\t' -v sel=" $* " '
  $8 != "" && $8 !~ /^(waived|none)/ && (sel == "  " || index(sel, " " $1 " ")) { print }')
[ -n "$rows" ] || {
  echo "no mutant rows to run"
  echo "0 passed, 1 failed"
  exit 1
}

# Unmutated top-level build and sequences, made while the unit rows run. The base folder is
# laid out like a mutant's, because Verilator writes the path from its output folder to the
# working folder into the makefile, and a changed makefile rebuilds every object.
top_tests=$(printf '%s\n' "$rows" | awk -F'\t' '$8 ~ /^top:/ { sub(/^top:/, "", $8); print $8 }' | sort -u)
if [ -n "$top_tests" ]; then
  rm -rf "$out/base"
  mkdir -p "$out/base"
  cp -r "$root/rtl" "$out/base/rtl"
  ln -s "$root/dv" "$out/base/dv"
  (
    BUILD_ONLY=1 TB_DIR=$out/base/tb SEQ_DIR=$out/seq bash "$out/base/dv/run_tests.sh" default \
      $top_tests >"$out/base.log" 2>&1 && touch "$out/base.ok" || touch "$out/base.failed"
  ) &
fi

results=$(printf '%s\n' "$rows" | sort -t$'\t' -k8,8r | while IFS=$'\t' read -r id class file line op old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _)
wait
printf '%s\n' "$results" | sort
killed=$(printf '%s\n' "$results" | grep -c ' KILLED ' || true)
other=$(printf '%s\n' "$results" | grep -c -v ' KILLED ' || true)
waived=$(tail -n +2 "$table" | awk -F'\t' '$8 ~ /^waived/' | wc -l)
none=$(tail -n +2 "$table" | awk -F'\t' '$8 ~ /^none/' | wc -l)
echo "mutants: $killed killed, $other survived or broken, $waived waived, $none not yet run"
echo "$killed passed, $other failed"
[ "$other" -eq 0 ]
