#!/usr/bin/env bash
# usage: mutants_run.sh [--report] [ID...]
# Applies each mutant of dv/mutants/mutants.tsv to its own copy of the tree and
# runs the row's test there. A failing test kills the mutant. A survivor listed
# in equivalent.tsv counts only when its proof (eqy, or the SymbiYosys harness
# of formal/mutants) passes again, and one listed in waivers.tsv counts as
# waived. A survivor listed as a known issue is
# reported as such. Every other survivor, a mutant that does not build and a
# line that no longer holds the old text fail the run. --report prints the
# results of an earlier run of the same rows without running them.
set -uo pipefail

report_only=0
if [ "${1:-}" = --report ]; then
  report_only=1
  shift
fi

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
equivalent=dv/mutants/equivalent.tsv
work=${MUTANT_DIR:-build/mutants}
limit=${MUTANT_TIMEOUT:-1800}
jobs=${RUN_JOBS:-2}
mkdir -p "$work"

ids=("$@")
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(tail -n +2 "$table" | cut -f1)

run_one() {
  local id=$1 row unit file line test copy result
  row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  IFS=$'\t' read -r _ unit file line _ _ _ test <<<"$row"
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r Makefile rtl dv scripts "$copy"/
  [ -d formal ] && cp -r formal "$copy"/
  if ! scripts/mutant_apply.sh "$id" "$copy/$file"; then
    echo "GONE mutant $id ($file:$line no longer holds the old text)"
    return
  fi
  # The copy builds with the flags of the test's own build, coverage included, so that
  # ccache serves every C++ file but those that the mutated line changes.
  (cd "$copy" && timeout "$limit" make --no-print-directory BUILD_DIR=build "run-$test" >mutant.log 2>&1)
  local rc=$?
  if [ $rc -eq 124 ]; then
    result="TIMEOUT"
  elif ! ls "$copy"/build/*/obj/sim >/dev/null 2>&1 && ! ls "$copy"/build/*/*/sim >/dev/null 2>&1; then
    result="NOBUILD"
  elif [ $rc -ne 0 ] || grep -q -E '%(Error|Fatal)' "$copy/mutant.log"; then
    result="KILLED"
  elif [ -f "$waivers" ] && tail -n +2 "$waivers" | cut -f1 | grep -qx "$id"; then
    result="WAIVED"
  elif top=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id {print $2}' "$equivalent") && [ -n "$top" ]; then
    if scripts/mutant_eqy.sh "$id" "$top" "$work/$id-eqy" >/dev/null 2>&1; then
      result="EQUIVALENT"
    else
      result="SURVIVED"
    fi
  else
    result="SURVIVED"
  fi
  # the copy's executables and C++ are not read again; its sources stay for the proofs
  rm -rf "$copy"/build/*/obj
  echo "$result mutant $id $unit $file:$line ($test)"
}

if [ "$report_only" -eq 0 ]; then
  running=0
  for id in "${ids[@]}"; do
    run_one "$id" >"$work/$id.result" 2>&1 &
    running=$((running + 1))
    if [ "$running" -ge "$jobs" ]; then
      wait -n
      running=$((running - 1))
    fi
  done
  wait
fi

# a survivor listed in the known-issues file is reported but does not fail the run
known_file=${KNOWN_FAILURES:-dv/known_failures.tsv}
status=0
for id in "${ids[@]}"; do
  if grep -q '^SURVIVED' "$work/$id.result" && [ -f "$known_file" ] &&
    cut -f1 "$known_file" | grep -qx "mutant-$id"; then
    echo "KNOWN SURVIVOR mutant $id: $(awk -F'\t' -v n="mutant-$id" '$1 == n {print $2}' "$known_file")"
    continue
  fi
  if [ -f "$work/$id.result" ]; then
    cat "$work/$id.result"
  else
    echo "FAIL mutant $id: no result"
  fi
  grep -q -E '^(KILLED|WAIVED|EQUIVALENT)' "$work/$id.result" 2>/dev/null || status=1
done
exit $status
