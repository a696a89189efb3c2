#!/usr/bin/env bash
# Draws mutant lines and appends them to mutants.tsv.
# Usage: draw.sh COUNT_CONTROL COUNT_DATA SEED [UNIT...]
# Without units the counts are drawn across all units together, and with
# units they are drawn from each named unit in turn. With SINCE set to a
# revision, only the lines added or changed since that revision are drawn.
set -euo pipefail
cd "$(dirname "$0")/../.."

control=${1:?control count}
data=${2:?data count}
seed=${3:?seed}
shift 3
table=dv/mutants/mutants.tsv

# The engine's sub-units are units of their own. The rest of the engine is its
# top level and the small helpers that it and the sub-units share. The
# look-ahead is split the same way into its framing with the shared helpers,
# its intake and its chain.
engine_parts="bound enum level turn done topup"
units="alloc_ctrl ingest qr rotate rstore dispatch engine $(printf 'engine_%s ' $engine_parts)leaf llr rob rob_apr egress"
units="$units lookahead lookahead_pre lookahead_chain"

files_of() {
  case $1 in
    engine) echo rtl/hsd_engine.sv rtl/hsd_engine_pkg.sv rtl/hsd_engine_min.sv rtl/hsd_engine_dim.sv \
      rtl/hsd_engine_square.sv rtl/hsd_engine_operand.sv rtl/hsd_engine_cost.sv ;;
    engine_*) echo "rtl/hsd_$1.sv" ;;
    rob) echo rtl/hsd_rob.sv ;;
    rob_apr) echo rtl/hsd_rob_apr.sv ;;
    lookahead) echo rtl/hsd_lookahead.sv rtl/hsd_lookahead_pkg.sv rtl/hsd_lookahead_delay.sv \
      rtl/hsd_lookahead_recip.sv rtl/hsd_lookahead_recip_rom.sv ;;
    lookahead_pre) echo rtl/hsd_lookahead_pre.sv rtl/hsd_lookahead_dim.sv rtl/hsd_lookahead_weight.sv \
      rtl/hsd_lookahead_match.sv rtl/hsd_lookahead_moment_rom.sv ;;
    lookahead_chain) echo rtl/hsd_lookahead_chain.sv rtl/hsd_lookahead_row.sv rtl/hsd_lookahead_conj.sv \
      rtl/hsd_lookahead_metric.sv rtl/hsd_lookahead_choose.sv ;;
    *) echo rtl/hsd_"$1".sv rtl/hsd_"$1"_*.sv ;;
  esac
}

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT

# Line numbers of the new side of every hunk since SINCE
changed_lines() {
  git diff -U0 "$SINCE" -- "$1" | awk '/^@@/ {
    split($3, part, ","); start = substr(part[1], 2); count = (2 in part) ? part[2] : 1
    for (n = 0; n < count; n++) print start + n }'
}

for unit in $units; do
  for file in $(files_of "$unit"); do
    [ -f "$file" ] || continue
    if [ -n "${SINCE:-}" ]; then
      python3 dv/mutants/mutate.py lines "$file" "$unit" \
        | awk -F'\t' 'NR == FNR { keep[$1] = 1; next } keep[$2]' <(changed_lines "$file") - >> "$candidates"
    else
      python3 dv/mutants/mutate.py lines "$file" "$unit" >> "$candidates"
    fi
  done
done

[ -f "$table" ] || printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n' > "$table"
next=$(($(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -1 | sed "s/^0*//;s/^$/0/") + 1))

# Each unit's own testbench, where it has one
test_of() {
  case $1 in
    alloc_ctrl | ingest | qr | rotate | rstore | dispatch | engine | llr | rob | rob_apr | egress | lookahead) echo "unit-$1" ;;
    lookahead_pre | lookahead_chain) echo "unit-lookahead_core" ;;
    leaf | engine_*) echo "unit-engine" ;;
  esac
}

pick() {
  local class=$1 count=$2 unit=${3:-}
  awk -F'\t' -v class="$class" -v unit="$unit" 'NR == FNR { if (FNR > 1) drawn[$3 ":" $4] = 1; next }
    $4 == class && (unit == "" || $3 == unit) && !(($1 ":" $2) in drawn)' "$table" "$candidates" \
    | shuf --random-source=<(yes "$seed") -n "$count"
}

draw() {
  { pick control "$control" "${1:-}"; pick data "$data" "${1:-}"; } \
    | while IFS=$'\t' read -r file line unit class; do
      row=$(python3 dv/mutants/mutate.py fault "$file" "$line") || continue
      row=${row/%TBD/$(test_of "$unit")}
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$class" "$row" >> "$table"
      next=$((next + 1))
    done
}

if [ $# -eq 0 ]; then
  draw
else
  for unit in "$@"; do
    case " $units " in
      *" $unit "*) ;;
      *) echo "unknown unit $unit" >&2; exit 1 ;;
    esac
    next=$(($(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -1 | sed "s/^0*//;s/^$/0/") + 1))
    draw "$unit"
  done
fi
