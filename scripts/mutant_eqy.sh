#!/usr/bin/env bash
# usage: mutant_eqy.sh ID TOP WORK
# Proves mutant ID of dv/mutants/mutants.tsv equivalent to the original RTL
# with eqy, at module TOP. Exits 0 only on a proof. A mutant whose equivalence holds only
# over reachable states has a SymbiYosys harness instead, which scripts/mutant_sby.sh runs.
set -euo pipefail

id=$1
top=$2
work=$3

if [ -f "formal/mutants/mutant$id.sby" ]; then
  exec scripts/mutant_sby.sh "$id" "$work"
fi

root=$(pwd)
row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' dv/mutants/mutants.tsv)
IFS=$'\t' read -r _ unit file _ <<<"$row"

rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/gold.sv"
cp "$file" "$work/gate.sv"
scripts/mutant_apply.sh "$id" "$work/gate.sv"

# every other file of the unit, and the shared packages and primitives
sources=$(cat rtl/pkg/pkg.f rtl/common/common.f "rtl/$unit/$unit.f" | grep -v -x "$file" |
  sed "s|^|$root/|" | tr '\n' ' ')

for side in gold gate; do
  printf '[%s]\nread_slang --top %s %s %s.sv\nprep -top %s\n\n' "$side" "$top" "$sources" "$side" "$top"
done >"$work/mutant.eqy"
printf '[strategy sat]\nuse sat\ndepth 5\n' >>"$work/mutant.eqy"

cd "$work"
TMPDIR=/tmp eqy -f mutant.eqy >eqy.log 2>&1
grep -q 'DONE (PASS' eqy.log
