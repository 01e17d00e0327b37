#!/usr/bin/env bash
# Regression runner: builds every build of tests/cases/*.list with Verilator,
# runs every run and known line on it, and prints one verdict per run.
# Usage: regress.sh [BUILD ...] limits the run to the named builds;
# REGRESS_TESTS (a regex on test names), REGRESS_SIM (build folder) and
# REGRESS_VFLAGS (extra Verilator flags, e.g. coverage) serve make coverage
# and make mutants; REGRESS_CCACHE is the compiler cache (build/ccache).
# Builds and runs share one pool of job slots, with no wait between the
# builds and the runs; logs/durations.txt has the seconds and the start of
# every build and run.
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
# Verilator 5.052's gate dedupe pass takes two minutes of the lockstep
# benches' Verilation and changes no generated file of any build of the lists.
vflags='--binary --timing --assert -j 0 --x-initial unique --x-assign unique -fno-dedup'

# ccache keeps the objects of the runtime library, which every build compiles
# alike, and of every model file a mutant leaves as it was. The cache lives
# in the build folder, never in a home folder.
if command -v ccache >/dev/null; then
  cache=${REGRESS_CCACHE:-build/ccache}
  mkdir -p "$cache"
  CCACHE_DIR=$(cd "$cache" && pwd)
  export CCACHE_DIR OBJCACHE=ccache
else
  echo "regress: ccache is not on PATH, every build compiles from scratch" >&2
  export OBJCACHE=
fi

# Job slots: one token of make's jobserver per running build or run, so that
# a build's compiler processes (Verilator's make joins the jobserver it finds
# in MAKEFLAGS) and the runs share the machine. The jobserver is that of the
# make -j that started this script, else a fifo of nproc tokens of its own.
# A make recipe holds one slot, which the runner lends to its jobs while it
# runs.
jobserver=$(sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p' <<<"${MAKEFLAGS:-}")
own_jobserver=0
if [[ -n $jobserver && -p $jobserver ]]; then
  lend=1
else
  own_jobserver=1
  jobserver=$(mktemp -u "${TMPDIR:-/tmp}/regress_jobs.XXXXXX")
  mkfifo -m 600 "$jobserver"
  trap 'rm -f "$jobserver"' EXIT
  lend=$slots
  export MAKEFLAGS="-j$slots --jobserver-auth=fifo:$jobserver"
fi
exec {tokens}<>"$jobserver"
for ((slot = 0; slot < lend; slot++)); do printf + >&"$tokens"; done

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
begun=$EPOCHREALTIME

# take_token: waits for a free slot; the token goes back when the job ends.
take_token() {
  read -r -N 1 -u "$tokens" token
  token=${token:-+}
}

# Seconds from $1 to $2 (EPOCHREALTIME values; $2 defaults to now), for
# logs/durations.txt: each job's duration and start.
since() {
  local end=${2:-$EPOCHREALTIME}
  local micros=$((${end//[!0-9]/} - ${1//[!0-9]/}))
  printf '%d.%01d' $((micros / 1000000)) $((micros / 100000 % 10))
}

start_build() {
  local name=$1
  (
    started=$EPOCHREALTIME
    rm -f "$sim/$name/V${top[$name]}"
    # args and extra_vflags hold plain words, split on purpose. Each bench's
    # file list starts with the file lists of the blocks it instantiates.
    verilator $vflags --top-module "${top[$name]}" -Mdir "$sim/$name" lint/*.vlt \
      $extra_vflags ${args[$name]} >"$logs/build_$name.log" 2>&1
    echo $? >"$logs/build_$name.rc.part"
    echo "build $name $(since "$started") from $(since "$begun" "$started")" >>"$logs/durations.txt"
    mv "$logs/build_$name.rc.part" "$logs/build_$name.rc"
    printf %s "$token" >&"$tokens"
  ) &
}

start_run() {
  local log=${run_logs[$1]} where kind build test seed plusargs
  read -r where kind build test seed plusargs <<<"${runs[$1]}"
  (
    started=$EPOCHREALTIME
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
    echo "run ${log##*/} $(since "$started") from $(since "$begun" "$started")" >>"$logs/durations.txt"
    echo $verdict >"$log.verdict"
    printf %s "$token" >&"$tokens"
  ) &
}

# The runs of each build wait in runs_of until the build has ended.
run_logs=()
declare -A runs_of=()
for index in "${!runs[@]}"; do
  read -r where kind build test seed plusargs <<<"${runs[$index]}"
  log=$logs/$(printf '%03d' $((index + 1)))_${build}_${test}_$seed.log
  run_logs+=("$log")
  # A run of an unknown build never starts and has no verdict.
  if [[ -z ${top[$build]+set} ]]; then
    echo "regress: $where names unknown build $build" >"$log"
  else
    runs_of[$build]+=" $index"
  fi
done

# collect: queues the runs of every build that has ended; a failed build
# fails its runs.
ready=() next_run=0
declare -A building=()
collect() {
  local name index
  for name in "${!building[@]}"; do
    [[ -f $logs/build_$name.rc ]] || continue
    unset "building[$name]"
    for index in ${runs_of[$name]:-}; do
      if [[ $(cat "$logs/build_$name.rc") == 0 ]]; then
        ready+=("$index")
      else
        echo "regress: build $name failed, see $logs/build_$name.log" >"${run_logs[$index]}"
        echo fail >"${run_logs[$index]}.verdict"
      fi
    done
  done
}

# Every build starts before any run, in the order of the lists, so that the
# runs of the last build can start as early as possible; the runs start in the
# order their builds end.
next_build=0
while ((next_build < ${#builds[@]} || next_run < ${#ready[@]} || ${#building[@]})); do
  collect
  if ((next_build < ${#builds[@]} || next_run < ${#ready[@]})); then
    take_token
    collect
    if ((next_build < ${#builds[@]})); then
      building[${builds[next_build]}]=1
      start_build "${builds[next_build]}"
      next_build=$((next_build + 1))
    else
      start_run "${ready[next_run]}"
      next_run=$((next_run + 1))
    fi
  elif ! wait -n && ! jobs -rp | grep -q .; then
    # No job is left, yet a build never wrote its status: it was killed.
    for name in "${!building[@]}"; do echo killed >"$logs/build_$name.rc"; done
  fi
done
wait
# The lent slot goes back to make.
if ((!own_jobserver)); then
  for ((slot = 0; slot < lend; slot++)); do read -r -N 1 -u "$tokens" token; done
fi

for name in "${builds[@]}"; do
  status=$(cat "$logs/build_$name.rc" 2>/dev/null)
  if [[ $status != 0 ]]; then
    echo "FAIL        build $name  $logs/build_$name.log"
    # killed, or no .rc at all: the build ended without an exit status
    [[ $status =~ ^[0-9]+$ ]] || echo "    regress: no verdict"
    grep -m 5 -E '%Error|error:' "$logs/build_$name.log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done

# Every selected run gets one label and one count here, so the verdicts
# counted equal the runs. A run with no verdict, or a garbled one, was
# killed, died before its verdict or never started: it fails, known or not.
for index in "${!runs[@]}"; do
  read -r where kind build test seed plusargs <<<"${runs[$index]}"
  log=${run_logs[$index]}
  verdict=$(cat "$log.verdict" 2>/dev/null)
  case $kind-$verdict in
    run-pass) label=PASS passed=$((passed + 1)) run_count=$((run_count + 1)) ;;
    run-fail) label=FAIL failed=$((failed + 1)) run_count=$((run_count + 1)) ;;
    known-pass) label=KNOWN-PASS known_pass=$((known_pass + 1)) ;;
    known-fail) label=KNOWN-FAIL known_fail=$((known_fail + 1)) ;;
    *)
      label=FAIL failed=$((failed + 1))
      [[ $kind == known ]] || run_count=$((run_count + 1))
      echo "regress: no verdict" >>"$log"
      ;;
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
