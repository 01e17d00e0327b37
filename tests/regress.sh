#!/usr/bin/env bash
# Regression runner: builds every build of tests/cases/*.list with Verilator,
# runs every run and known line on it, and prints one verdict per run.
# Usage: regress.sh [BUILD ...] limits the run to the named builds;
# REGRESS_TESTS (a regex on test names), REGRESS_SIM (build folder) and
# REGRESS_VFLAGS (extra Verilator flags, e.g. coverage) serve make coverage
# and make mutants.
set -uo pipefail
cd "$(dirname "$0")/.."

sim=${REGRESS_SIM:-build/sim}
only_builds=" $* "
test_filter=${REGRESS_TESTS:-.*}
extra_vflags=${REGRESS_VFLAGS:-}
logs=$sim/logs
slots=$(nproc)
# The benches' cycle watchdogs end a run long before this; the wall clock
# only catches a simulator that hangs; the longest run (a refresh of 16,777,216
# cycles at -O0) takes about four minutes.
run_timeout=${REGRESS_TIMEOUT:-900}

declare -A top args
builds=() runs=()
passed=0 failed=0 known_fail=0 known_pass=0 run_count=0

bad_line() {
  echo "FAIL        cannot parse $1: $2"
  failed=$((failed + 1))
}

# Each of the words after the first matches the pattern $1. Plain words only,
# so that the fields can be split again safely.
all_match() {
  local pattern=$1 item
  shift
  for item; do [[ $item =~ ^$pattern$ ]] || return 1; done
}
word='[-+=.,:/A-Za-z0-9_]+'
shopt -s nullglob
for list in tests/cases/*.list; do
  number=0
  while IFS= read -r line || [[ -n $line ]]; do
    number=$((number + 1))
    read -r -a field <<<"${line%%#*}"
    ((${#field[@]})) || continue
    where="$list:$number"
    case ${field[0]} in
      build)
        name=${field[1]:-}
        if ((${#field[@]} >= 4)) && [[ $name =~ ^[A-Za-z0-9_]+$ && -z ${top[$name]+set} &&
          ${field[2]} =~ ^[A-Za-z_][A-Za-z0-9_]*$ && -f ${field[3]} ]] &&
          all_match "-G[A-Za-z_][A-Za-z0-9_]*=$word" "${field[@]:4}"; then
          top[$name]=${field[2]}
          args[$name]="-f ${field[3]} ${field[*]:4}"
          if [[ $only_builds == "  " || $only_builds == *" $name "* ]]; then
            builds+=("$name")
          fi
        else
          bad_line "$where" "$line"
        fi
        ;;
      run | known)
        # A known line carries its reason after " -- "; a run line has none.
        text=${line%%#*} reason=
        if [[ ${field[0]} == known && $text == *' -- '* ]]; then
          reason=${text#* -- } text=${text%% -- *}
          read -r -a field <<<"$text"
        fi
        # Seed 0 would make Verilator pick a seed of its own.
        if ((${#field[@]} >= 4)) && [[ ${field[2]} =~ ^[A-Za-z0-9_]+$ &&
          ${field[3]} =~ ^[1-9][0-9]*$ && (${field[0]} == run || $reason =~ [^[:space:]]) ]] &&
          all_match "\+$word" "${field[@]:4}"; then
          if [[ $only_builds == "  " || $only_builds == *" ${field[1]} "* ]] &&
            [[ ${field[2]} =~ ^($test_filter)$ ]]; then
            runs+=("$where ${field[*]}")
          fi
        else
          bad_line "$where" "$line"
        fi
        ;;
      *) bad_line "$where" "$line" ;;
    esac
  done <"$list"
done

rm -rf "$logs"
mkdir -p "$logs"

wait_for_slot() {
  while (($(jobs -rp | wc -l) >= slots)); do wait -n; done
}

for name in "${builds[@]}"; do
  wait_for_slot
  (
    rm -f "$sim/$name/V${top[$name]}"
    # args and extra_vflags hold plain words, split on purpose. Each bench's
    # file list starts with the file lists of the blocks it instantiates.
    verilator --binary --timing --assert -j 0 --x-initial unique --x-assign unique \
      --top-module "${top[$name]}" -Mdir "$sim/$name" lint/*.vlt \
      $extra_vflags ${args[$name]} >"$logs/build_$name.log" 2>&1
    echo $? >"$logs/build_$name.rc"
  ) &
done
wait

for name in "${builds[@]}"; do
  if [[ $(cat "$logs/build_$name.rc") != 0 ]]; then
    echo "FAIL        build $name  $logs/build_$name.log"
    grep -m 5 -E '%Error|error:' "$logs/build_$name.log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done

run_logs=()
for entry in "${runs[@]}"; do
  read -r where kind build test seed plusargs <<<"$entry"
  log=$logs/$(printf '%03d' $((${#run_logs[@]} + 1)))_${build}_${test}_$seed.log
  run_logs+=("$log")
  if [[ -z ${top[$build]+set} ]]; then
    echo "regress: $where names unknown build $build" >"$log"
    echo fail >"$log.verdict"
    continue
  fi
  wait_for_slot
  (
    if [[ $(cat "$logs/build_$build.rc") != 0 ]]; then
      echo "regress: build $build failed, see $logs/build_$build.log" >"$log"
      echo fail >"$log.verdict"
      exit
    fi
    # A coverage build writes one data file per run, beside the run's log.
    coverage_file=
    if [[ $extra_vflags == *--coverage* ]]; then
      coverage_file=+verilator+coverage+file+${log%.log}.dat
    fi
    # plusargs holds plain words, split on purpose
    timeout -k 10 "$run_timeout" "$sim/$build/V${top[$build]}" +TEST="$test" +SEED="$seed" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" $coverage_file $plusargs </dev/null >"$log" 2>&1
    status=$?
    verdict=fail
    if ((status == 124)); then
      echo "regress: killed after $run_timeout s of wall clock" >>"$log"
    elif ((status != 0)); then
      echo "regress: exit status $status" >>"$log"
    elif ! grep -q 'TEST PASSED' "$log"; then
      echo "regress: no TEST PASSED line" >>"$log"
    elif ! grep -q -E 'TEST FAILED|%Error|%Fatal' "$log"; then
      verdict=pass
    fi
    echo $verdict >"$log.verdict"
  ) &
done
wait

for index in "${!runs[@]}"; do
  read -r where kind build test seed plusargs <<<"${runs[$index]}"
  log=${run_logs[$index]}
  verdict=$(cat "$log.verdict")
  case $kind-$verdict in
    run-pass) label=PASS passed=$((passed + 1)) run_count=$((run_count + 1)) ;;
    run-fail) label=FAIL failed=$((failed + 1)) run_count=$((run_count + 1)) ;;
    known-pass) label=KNOWN-PASS known_pass=$((known_pass + 1)) ;;
    known-fail) label=KNOWN-FAIL known_fail=$((known_fail + 1)) ;;
  esac
  printf '%-11s %s %s %s  %s\n' "$label" "$build" "$test" "$seed" "$log"
  if [[ $label == FAIL ]]; then
    grep -m 5 -E 'TEST FAILED|%Error|%Fatal|^regress:' "$log" | sed 's/^/    /'
  fi
done

if ((known_fail + known_pass)); then
  echo "known: $known_fail still failing, $known_pass now passing (not counted below)"
fi
if ((run_count == 0)); then
  echo "regress: no run line of tests/cases/*.list matched"
  failed=$((failed + 1))
fi
echo "$passed passed, $failed failed"
((failed == 0))
