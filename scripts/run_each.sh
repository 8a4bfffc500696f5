#!/usr/bin/env bash
# usage: run_each.sh KIND LOG_DIR NAME... [-- KIND LOG_DIR NAME...]...
# Runs make KIND-NAME for each NAME, RUN_JOBS at a time, and prints a PASS or FAIL line per NAME
# and a summary line per KIND. Every group shares one pool, and items start in the order given,
# each once the items it waits for have ended. Two kinds are not make targets of that form:
#   build   make NAME, a shared simulation; a run whose target needs it waits for it
#   mutant  scripts/mutants_run.sh NAME, after the run of the row's test when that is in the pool
set -uo pipefail

jobs=${RUN_JOBS:-1}
make_cmd=${MAKE:-make}
mutant_table=dv/mutants/mutants.tsv

kinds=()
dirs=()
names=()
group_kinds=()
declare -A group_dir
declare -A index_of

# groups
while [ $# -gt 0 ]; do
  kind=$1
  dir=$2
  shift 2
  [ -n "${group_dir[$kind]+set}" ] || group_kinds+=("$kind")
  group_dir[$kind]=$dir
  while [ $# -gt 0 ] && [ "$1" != "--" ]; do
    index_of["$kind:$1"]=${#names[@]}
    kinds+=("$kind")
    dirs+=("$dir")
    names+=("$1")
    shift
  done
  [ $# -eq 0 ] || shift
done

# CPU seconds, user and system, of the children that this shell has waited for, into cpu; times
# runs in this shell, because a subshell has no children of its own
child_cpu() {
  local times_file=$1 user system
  times >"$times_file"
  read -r user system < <(sed -n 2p "$times_file")
  cpu=$(awk -v u="$user" -v s="$system" 'function sec(t, m) {
      split(t, m, "m"); sub("s", "", m[2]); return m[1] * 60 + m[2]
    }
    BEGIN { printf "%.0f", sec(u) + sec(s) }')
}

# one line per item, for the table of CI times
cpu_log=${CPU_LOG:-}
record_cpu() {
  [ -n "$cpu_log" ] || return 0
  printf '%s\t%s\t%s\t%s\n' "$1" "$2" "$3" "$4" >>"$cpu_log"
}

label_of() {
  case $1 in
    run) echo test ;;
    *) echo "$1" ;;
  esac
}

# build/top/obj/sim is logged as top
build_key() {
  local key=${1%/obj/sim}
  key=${key##*/}
  [ -n "$key" ] || key=${1//\//_}
  echo "$key"
}

log_of() {
  local i=$1
  case ${kinds[$i]} in
    build) echo "${dirs[$i]}/$(build_key "${names[$i]}").log" ;;
    mutant) echo "${dirs[$i]}/${names[$i]}.pool.log" ;;
    *) echo "${dirs[$i]}/${names[$i]}/${kinds[$i]}.log" ;;
  esac
}

result_of() {
  local i=$1
  case ${kinds[$i]} in
    build) echo "${dirs[$i]}/$(build_key "${names[$i]}").result" ;;
    mutant) echo "${dirs[$i]}/${names[$i]}.result" ;;
    *) echo "${dirs[$i]}/${names[$i]}/${kinds[$i]}.result" ;;
  esac
}

# what each item waits for
declare -a waits
has_build=0
for kind in "${group_kinds[@]}"; do
  [ "$kind" = build ] && has_build=1
done
# The prerequisites of each run target come from the database of make, read with an empty goal
# of its own, because -q still runs recipes that call make.
declare -A run_prereqs
if [ $has_build -eq 1 ]; then
  while IFS= read -r line; do
    run_prereqs[${line%%:*}]=${line#*:}
  done < <($make_cmd --no-print-directory -pq --eval 'pool-database:' pool-database 2>/dev/null |
    grep -E '^run-[^ :]+:')
  if [ ${#run_prereqs[@]} -eq 0 ]; then
    echo "FAIL pool: no run targets in the make database"
    exit 1
  fi
fi
for i in "${!names[@]}"; do
  waits[$i]=""
  case ${kinds[$i]} in
    run)
      for prereq in ${run_prereqs[run-${names[$i]}]:-}; do
        [ "$prereq" != "|" ] || break
        build=${index_of["build:$prereq"]:-}
        [ -z "$build" ] || waits[$i]+=" $build"
      done
      ;;
    mutant)
      test=$(awk -F'\t' -v id="${names[$i]}" 'NR > 1 && $1 == id {print $8}' "$mutant_table")
      run=${index_of["run:$test"]:-}
      [ -z "$run" ] || waits[$i]+=" $run"
      ;;
  esac
done

run_one() {
  local i=$1
  local kind=${kinds[$i]} dir=${dirs[$i]} name=${names[$i]}
  local label log result_file start=$SECONDS result=FAIL
  label=$(label_of "$kind")
  log=$(log_of "$i")
  result_file=$(result_of "$i")
  mkdir -p "$(dirname "$log")"
  case $kind in
    build)
      if $make_cmd --no-print-directory "$name" >"$log" 2>&1; then
        result=PASS
      fi
      ;;
    mutant)
      # the script writes the row's result itself, and --report prints it
      MUTANT_DIR=$dir RUN_JOBS=1 scripts/mutants_run.sh "$name" >"$log" 2>&1
      local cpu
      child_cpu "$log.times"
      record_cpu mutant "$name" $((SECONDS - start)) "$cpu"
      return
      ;;
    *)
      if $make_cmd --no-print-directory "$kind-$name" >"$log" 2>&1 &&
        ! grep -q -E '%(Error|Fatal)' "$log"; then
        result=PASS
      fi
      ;;
  esac
  echo "$result" >"$result_file"
  local wall=$((SECONDS - start)) cpu
  child_cpu "$log.times"
  record_cpu "$label" "$name" "$wall" "$cpu"
  if [ "$result" = PASS ]; then
    echo "PASS $label $name ($wall s, $cpu s CPU)"
  else
    echo "FAIL $label $name ($wall s, $cpu s CPU, $log)"
  fi
}

# a run whose shared build failed is not started, because its make would build again
failed_build() {
  local i=$1 dep
  for dep in ${waits[$i]}; do
    if [ "${kinds[$dep]}" = build ] && [ "${state[$dep]}" = failed ]; then
      echo "$(log_of "$dep")"
      return 0
    fi
  done
  return 1
}

ready() {
  local dep
  for dep in ${waits[$1]}; do
    case ${state[$dep]} in
      passed | failed) ;;
      *) return 1 ;;
    esac
  done
  return 0
}

declare -a state
for i in "${!names[@]}"; do
  state[$i]=pending
  rm -f "$(result_of "$i")"
done

declare -A item_of_pid
running=0
remaining=${#names[@]}
status=0
while [ "$remaining" -gt 0 ]; do
  started=0
  if [ "$running" -lt "$jobs" ]; then
    for i in "${!names[@]}"; do
      [ "${state[$i]}" = pending ] || continue
      ready "$i" || continue
      if build_log=$(failed_build "$i"); then
        mkdir -p "$(dirname "$(result_of "$i")")"
        echo FAIL >"$(result_of "$i")"
        echo "FAIL $(label_of "${kinds[$i]}") ${names[$i]} (0 s, not run, its build failed, $build_log)"
        state[$i]=failed
        remaining=$((remaining - 1))
        started=1
        break
      fi
      run_one "$i" &
      item_of_pid[$!]=$i
      state[$i]=running
      running=$((running + 1))
      started=1
      break
    done
  fi
  [ "$started" -eq 0 ] || continue

  if [ "$running" -eq 0 ]; then
    echo "FAIL pool: items wait for items that never start"
    status=1
    break
  fi
  finished=
  wait -n -p finished
  if [ -z "$finished" ] || [ -z "${item_of_pid[$finished]+set}" ]; then
    echo "FAIL pool: lost track of a running item"
    status=1
    break
  fi
  i=${item_of_pid[$finished]}
  unset "item_of_pid[$finished]"
  running=$((running - 1))
  remaining=$((remaining - 1))
  if [ "${kinds[$i]}" = mutant ] || [ "$(cat "$(result_of "$i")" 2>/dev/null)" = PASS ]; then
    state[$i]=passed
  else
    state[$i]=failed
  fi
done
wait

# summaries
known_file=${KNOWN_FAILURES:-dv/known_failures.tsv}
for kind in "${group_kinds[@]}"; do
  dir=${group_dir[$kind]}
  label=$(label_of "$kind")
  members=()
  for i in "${!names[@]}"; do
    [ "${kinds[$i]}" = "$kind" ] && members+=("$i")
  done
  [ ${#members[@]} -gt 0 ] || [ "$kind" != build ] || continue
  if [ ${#members[@]} -eq 0 ]; then
    echo "FAIL $label: nothing to run"
    status=1
    continue
  fi

  if [ "$kind" = mutant ]; then
    ids=()
    for i in "${members[@]}"; do
      ids+=("${names[$i]}")
    done
    MUTANT_DIR=$dir scripts/mutants_run.sh --report "${ids[@]}" || status=1
    continue
  fi

  passed=0
  failed=0
  known=0
  for i in "${members[@]}"; do
    name=${names[$i]}
    if [ "$(cat "$(result_of "$i")" 2>/dev/null)" = PASS ]; then
      passed=$((passed + 1))
    elif [ "$kind" = run ] && [ -f "$known_file" ] && cut -f1 "$known_file" | grep -qx "$name"; then
      known=$((known + 1))
      echo "KNOWN FAIL $label $name: $(awk -F'\t' -v n="$name" '$1 == n {print $2}' "$known_file")"
    else
      failed=$((failed + 1))
    fi
  done

  # a failed shared build fails the runs that wait for it, and the run itself
  if [ "$kind" = build ]; then
    [ "$failed" -eq 0 ] || status=1
    continue
  fi
  echo "$label: $passed passed, $failed failed, $known known failures"
  [ "$failed" -eq 0 ] || status=1
done
exit $status
