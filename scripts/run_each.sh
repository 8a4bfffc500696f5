#!/usr/bin/env bash
# usage: run_each.sh KIND LOG_DIR NAME...
# Runs make KIND-NAME for each NAME, RUN_JOBS at a time, and prints a PASS or FAIL line per NAME.
set -uo pipefail

kind=$1
label=$kind
[ "$kind" = run ] && label=test
dir=$2
shift 2
jobs=${RUN_JOBS:-1}

if [ $# -eq 0 ]; then
  echo "FAIL $label: nothing to run"
  exit 1
fi

run_one() {
  local name=$1
  local log="$dir/$name/$kind.log"
  local start=$SECONDS
  local result=FAIL
  mkdir -p "$dir/$name"
  if ${MAKE:-make} --no-print-directory "$kind-$name" >"$log" 2>&1 &&
    ! grep -q -E '%(Error|Fatal)' "$log"; then
    result=PASS
  fi
  echo "$result" >"$dir/$name/$kind.result"
  if [ "$result" = PASS ]; then
    echo "PASS $label $name ($((SECONDS - start)) s)"
  else
    echo "FAIL $label $name ($((SECONDS - start)) s, $log)"
  fi
}

running=0
for name in "$@"; do
  rm -f "$dir/$name/$kind.result"
  run_one "$name" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# a failing test listed in the known-issues file is reported but does not fail the run
known_file=${KNOWN_FAILURES:-dv/known_failures.tsv}
passed=0
failed=0
known=0
for name in "$@"; do
  if [ "$(cat "$dir/$name/$kind.result" 2>/dev/null)" = PASS ]; then
    passed=$((passed + 1))
  elif [ "$kind" = run ] && [ -f "$known_file" ] && cut -f1 "$known_file" | grep -qx "$name"; then
    known=$((known + 1))
    echo "KNOWN FAIL $label $name: $(awk -F'\t' -v n="$name" '$1 == n {print $2}' "$known_file")"
  else
    failed=$((failed + 1))
  fi
done

echo "$label: $passed passed, $failed failed, $known known failures"
[ "$failed" -eq 0 ]
