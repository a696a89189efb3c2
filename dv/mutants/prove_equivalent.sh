#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the RTL, by induction over the matched signals and else with eqy.
# Usage: prove_equivalent.sh ID WORK_DIR
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
id=${1:?mutant id}
work=${2:?work folder}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { echo "no mutant $id"; exit 1; }
file=$(cut -f3 <<< "$row")
line=$(cut -f4 <<< "$row")
old=$(cut -f7 <<< "$row")
new=$(cut -f8 <<< "$row")
module=$(basename "$file" .sv)

rm -rf "$work" && mkdir -p "$work"
cd "$work"
sources=$(sed -n '1,/^'"$module"'.sv$/p' "$root/rtl/hsd.f" | sed "s#^#$root/rtl/#" | tr '\n' ' ')
cp "$root/$file" mutant.sv
python3 "$root/dv/mutants/mutate.py" apply mutant.sv "$line" "$old" "$new"
cp mutant.sv mutant_line.sv
sed -i "s/^module $module\b/module ${module}_mutant/" mutant.sv
gate_sources=$(sed -n '1,/^'"$module"'.sv$/p' "$root/rtl/hsd.f" | grep -v "^$module.sv$" | sed "s#^#$root/rtl/#" | tr '\n' ' ')

# FUNCTION LEMMA
# A mutated line inside a function of its arguments alone is proved for
# every input of that function, which proves the unit as well.
packages=$(grep -E '_pkg\.sv$' "$root/rtl/hsd.f" | sed "s#^#$root/rtl/#" | tr '\n' ' ')
if python3 "$root/dv/mutants/function_lemma.py" "$root/$file" mutant_line.sv "$line" lemma.sv 2> /dev/null; then
  cat > lemma.ys <<YS
read_slang $packages lemma.sv --top function_lemma
prep -flatten -top function_lemma
sat -prove equal 1 -verify -show-ports
YS
  if yosys -ql lemma.log lemma.ys; then
    echo "$id: equivalent (function lemma)"
    exit 0
  fi
fi

# INDUCTION OVER MATCHED SIGNALS
# Every signal of one name in both designs gets an equivalence cell, and the
# proof holds only when every cell is proved.
cat > induct.ys <<YS
read_slang $sources --top $module
prep -flatten -top $module
rename $module gold
design -stash gold
read_slang $gate_sources mutant.sv --top ${module}_mutant
prep -flatten -top ${module}_mutant
rename ${module}_mutant gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory -nomap
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
YS

if yosys -ql induct.log induct.ys; then
  echo "$id: equivalent"
  exit 0
fi

# EQY
cat > equiv.eqy <<EQY
[gold]
read_slang $sources --top $module
prep -top $module

[gate]
read_slang $gate_sources mutant.sv --top ${module}_mutant
prep -top ${module}_mutant
rename ${module}_mutant $module

[strategy sby]
use sby
depth 2
engine smtbmc yices
EQY

eqy -f equiv.eqy > eqy.log 2>&1 || { tail -5 eqy.log; exit 1; }
grep -q "Successfully proved designs equivalent" eqy.log
echo "$id: equivalent"
