#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to its own copy of rtl/ and runs the test named in its
# row against that copy. A mutant is killed when the test fails, its watchdog included. A
# build error or a missing line is reported as an error, never as a kill.
#   usage: run.sh [ID...]
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
out=build/mutants
mkdir -p "$out"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$root/$out/$id
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  local have
  have=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^\s+//')
  if [ "$have" != "$old" ]; then
    echo "$id ERROR line $file:$line no longer reads as in the table"; return 2
  fi
  local indent
  indent=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^(\s*).*/\1/')
  NEWLINE="$indent$new" perl -i -pe "if (\$. == $line) { \$_ = \$ENV{NEWLINE} . \"\\n\" }" "$dir/$file"
  ln -s "$root/dv" "$dir/dv"
  local kind=${test%%:*} name=${test#*:}
  local log=$dir/test.log
  case $kind in
    top) (cd "$dir" && JOBS=2 bash dv/run_tests.sh default "$name") > "$log" 2>&1 ;;
    unit) (cd "$dir" && JOBS=2 bash "dv/unit/$name/run.sh") > "$log" 2>&1 ;;
    *) echo "$id ERROR unknown test kind '$test'"; return 2 ;;
  esac
  local rc=$?
  if grep -q -i -E 'build failed|%Error:.*(syntax|Cannot find|not found)' "$log"; then
    echo "$id ERROR build failed, see $log"; return 2
  fi
  if [ $rc -ne 0 ]; then echo "$id KILLED by $test"; return 0; fi
  echo "$id SURVIVED $test"; return 1
}
export -f run_one
export root out

rows=$(tail -n +2 "$table" | awk -F'\t' -v sel=" $* " '
  $8 != "" && $8 !~ /^(waived|none)/ && (sel == "  " || index(sel, " " $1 " ")) { print }')
[ -n "$rows" ] || { echo "no mutant rows to run"; echo "0 passed, 1 failed"; exit 1; }

results=$(printf '%s\n' "$rows" | while IFS=$'\t' read -r id class file line op old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "${JOBS:-$(nproc)}" bash -c 'run_one "$@"' _)
printf '%s\n' "$results" | sort
killed=$(printf '%s\n' "$results" | grep -c ' KILLED ' || true)
other=$(printf '%s\n' "$results" | grep -c -v ' KILLED ' || true)
waived=$(tail -n +2 "$table" | awk -F'\t' '$8 ~ /^waived/' | wc -l)
none=$(tail -n +2 "$table" | awk -F'\t' '$8 ~ /^none/' | wc -l)
echo "mutants: $killed killed, $other survived or broken, $waived waived, $none not yet run"
echo "$killed passed, $other failed"
[ "$other" -eq 0 ]
