#!/usr/bin/env bash
# Draws one-line RTL faults and appends them to mutants.tsv. Lines are drawn with shuf from
# the units' RTL, half from control files and half from datapath files, and each line gets
# the first operator of the fixed list below that applies to it. Existing rows are kept.
#   usage: draw.sh [COUNT] [SEED]
# CONTROL and DATAPATH, when set, replace the file lists, so a unit's share is drawn from its
# own files in the landing where its tests first pass.
set -euo pipefail
cd "$(dirname "$0")/../.."
count=${1:-30}
seed=${2:-forestay}
table=dv/mutants/mutants.tsv

control=(rtl/fst_regs*.sv rtl/fst_sched*.sv rtl/fst_axi_*.sv rtl/fst_fifo.sv)
datapath=(rtl/fst_decim*.sv rtl/fst_tcache*.sv rtl/fst_interp*.sv rtl/fst_out.sv)
[ -z "${CONTROL:-}" ] || read -r -a control <<<"$CONTROL"
[ -z "${DATAPATH:-}" ] || read -r -a datapath <<<"$DATAPATH"

# operator list: name, sed pattern, replacement
ops=(
  "eq-ne~ == ~ != "
  "ne-eq~ != ~ == "
  "and-or~ && ~ || "
  "or-and~ || ~ && "
  "lt-le~ < ~ <= "
  "gt-ge~ > ~ >= "
  "ge-gt~ >= ~ > "
  "plus-minus~ + ~ - "
  "minus-plus~ - ~ + "
  "one-zero~1'b1~1'b0"
  "zero-one~1'b0~1'b1"
  "not-drop~(!~("
  "bitand-bitor~ & ~ | "
)

[ -f "$table" ] || printf 'id\tclass\tfile\tline\toperator\told\tnew\ttest\n' > "$table"
# Ids keep counting past rows that left the table
next=$(($(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -1 | sed 's/^0*//') + 1))

candidates() {
  # file:line:text of logic lines: no comments, declarations, assertions or blank lines
  grep -n -H -E '(=|==|!=|&&|\|\||<|>|\+|-|1.b[01]|\(!)' "$@" |
    grep -v -E ':[0-9]+:\s*(//|logic|input|output|localparam|parameter|typedef|import|assert|assume|cover|`|\$)' |
    grep -v -E 'assert property|\|->|\|=>|##|genvar|\$error' || true
}

draw() {
  local class=$1 n=$2; shift 2
  local picked=0
  while IFS= read -r cand && [ "$picked" -lt "$n" ]; do
    local file=${cand%%:*}; local rest=${cand#*:}; local line=${rest%%:*}; local text=${rest#*:}
    grep -q -P "^[^\t]*\t[^\t]*\t${file}\t${line}\t" "$table" && continue
    local old new
    old=$(printf '%s' "$text" | sed -E 's/^\s+//')
    for op in "${ops[@]}"; do
      IFS='~' read -r name from to <<< "$op"
      # Match on the stripped text, so the fault always lands on the text it is drawn from
      if [[ "$old" == *"$from"* ]]; then
        new=${old/"$from"/"$to"}
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$class" "$file" "$line" "$name" \
          "$old" "$new" "none: no catching test named yet" >> "$table"
        next=$((next + 1)); picked=$((picked + 1))
        break
      fi
    done
  done < <(candidates "${@}" | shuf --random-source=<(yes "$seed"))
}

half=$((count / 2))
draw control "$half" "${control[@]}"
draw datapath "$((count - half))" "${datapath[@]}"
echo "$((next - 1)) rows in $table"
