#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the RTL with eqy.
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
sed -i "s/^module $module\b/module ${module}_mutant/" mutant.sv
gate_sources=$(sed -n '1,/^'"$module"'.sv$/p' "$root/rtl/hsd.f" | grep -v "^$module.sv$" | sed "s#^#$root/rtl/#" | tr '\n' ' ')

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
