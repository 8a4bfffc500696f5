#!/usr/bin/env bash
# usage: mutant_apply.sh ID TARGET
# Writes the new text of mutant ID of dv/mutants/mutants.tsv into TARGET, a copy
# of the row's file, keeping the line's indentation. Exits 3 when the line no
# longer holds the old text.
set -euo pipefail

id=$1
target=$2
row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' dv/mutants/mutants.tsv)
IFS=$'\t' read -r _ _ _ line _ old new _ <<<"$row"

text=$(sed -n "${line}p" "$target")
[ "$(printf '%s' "$text" | sed -E 's/^[[:space:]]+//')" = "$old" ] || exit 3

indent=$(printf '%s' "$text" | sed -E 's/^([[:space:]]*).*/\1/')
NEW_LINE="$indent$new" LINE_NO=$line perl -i -pe 'if ($. == $ENV{LINE_NO}) { $_ = $ENV{NEW_LINE} . "\n" }' "$target"
