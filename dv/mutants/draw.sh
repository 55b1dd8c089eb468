#!/usr/bin/env bash
# draw mutant lines once; the table only ever grows
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
seed=${SEED:-20261220}
per_class=${PER_CLASS:-15}

control_units="regs sched cmd seq dma pwr"
datapath_units="spad feed cell array post"

# lines a fixed operator applies to, outside comments and assertion blocks
candidates() {
  for unit in "$@"; do
    for file in rtl/mar_"${unit}".sv rtl/mar_"${unit}"_*.sv; do
      [ -f "$file" ] || continue
      awk -v file="$file" -v unit="$unit" '
        /`ifndef SYNTHESIS/ {skip = 1}
        /`endif/ {skip = 0}
        {
          code = $0
          sub(/\/\/.*/, "", code)
          if (skip || code ~ /^[ \t]*$/) next
          if (code ~ /(==|!=|&&|\|\||1.b[01]| < | > | \+ | - | & | \| |![a-z(])/) {
            print unit "\t" file "\t" FNR
          }
        }' "$file"
    done
  done
}

draw() {
  local count=$1
  shift
  candidates "$@" | shuf -n "$count" --random-source=<(yes "$seed")
}

[ -f "$table" ] && { echo "$table exists; later draws only add rows" >&2; exit 1; }
{
  printf 'id\tclass\tunit\tfile\tline\told\tnew\ttest\n'
  {
    draw "$per_class" $control_units | sed 's/^/control\t/'
    draw "$per_class" $datapath_units | sed 's/^/datapath\t/'
  } | python3 dv/mutants/operator.py
} > "$table"
echo "drew $(($(wc -l < "$table") - 1)) mutants into $table"
