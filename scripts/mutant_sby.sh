#!/usr/bin/env bash
# usage: mutant_sby.sh ID WORK
# Proves mutant ID of dv/mutants/mutants.tsv equivalent to the original RTL with the
# SymbiYosys harness formal/mutants/mutant<ID>.sby, which compares both designs side by
# side. Exits 0 only when every task of the harness passes.
set -euo pipefail

id=$1
work=$2
row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' dv/mutants/mutants.tsv)
IFS=$'\t' read -r _ _ file _ <<<"$row"
module=$(basename "$file" .sv)

rm -rf "$work"
mkdir -p "$work"

# the mutated copy, renamed so that both designs can be read together
cp "$file" "$work/${module}_mutant.sv"
scripts/mutant_apply.sh "$id" "$work/${module}_mutant.sv"
sed -i -E "s/^module ${module}\b/module ${module}_mutant/" "$work/${module}_mutant.sv"

# a wrapper of the proved module in the harness gets a twin around the mutated copy
side=formal/mutants/hk_mutant${id}_side.sv
if [ -f "$side" ]; then
  sed -E -e "s/\b${module}\b/${module}_mutant/g" \
    -e "s/^module hk_mutant${id}_side\b/module hk_mutant${id}_side_mutant/" \
    "$side" >"$work/hk_mutant${id}_side_mutant.sv"
fi

MUTANT_WORK=$(cd "$work" && pwd) TMPDIR=/tmp \
  sby -f --prefix "$work/sby" "formal/mutants/mutant$id.sby" >"$work/sby.log" 2>&1
