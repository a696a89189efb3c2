#!/usr/bin/env bash
# Draws mutant lines across the units and appends them to mutants.tsv.
# Usage: draw.sh COUNT_CONTROL COUNT_DATA SEED
set -euo pipefail
cd "$(dirname "$0")/../.."

control=${1:?control count}
data=${2:?data count}
seed=${3:?seed}
table=dv/mutants/mutants.tsv

units="alloc_ctrl ingest qr rotate rstore dispatch engine leaf llr rob egress"
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT

for unit in $units; do
  for file in rtl/hsd_"$unit".sv rtl/hsd_"$unit"_*.sv; do
    [ -f "$file" ] || continue
    python3 dv/mutants/mutate.py lines "$file" "$unit" >> "$candidates"
  done
done

[ -f "$table" ] || printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n' > "$table"
next=$(($(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -1 | sed "s/^0*//;s/^$/0/") + 1))

test_of() {
  case $1 in
    alloc_ctrl | ingest | qr | rotate | engine | llr) echo "unit-$1" ;;
    leaf) echo "unit-engine" ;;
    rstore | dispatch) echo "top-smoke" ;;
    rob | egress) echo "top-flow" ;;
  esac
}

pick() {
  local class=$1 count=$2
  awk -F'\t' -v class="$class" 'NR == FNR { if (FNR > 1) drawn[$3 ":" $4] = 1; next }
    $4 == class && !(($1 ":" $2) in drawn)' "$table" "$candidates" \
    | shuf --random-source=<(yes "$seed") -n "$count"
}

{ pick control "$control"; pick data "$data"; } | while IFS=$'\t' read -r file line unit class; do
  row=$(python3 dv/mutants/mutate.py fault "$file" "$line") || continue
  row=${row/%TBD/$(test_of "$unit")}
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$class" "$row" >> "$table"
  next=$((next + 1))
done
