#!/usr/bin/env bash
# make mutants: plants each one-line RTL fault of the tables tests/mutants/*.tsv
# (one per block) in its own copy of the repository
# (build/mutants/<table>/<id>/), runs the test named for it there, and prints
# one verdict per mutant; the unmutated copy (build/mutants/<table>/base/) must
# pass the same tests. The builds and runs of all tables share MUTANTS_JOBS
# (nproc) job slots, or those of the make -j that started the script.
# Arguments: the tables to run (default: all); "draw TABLE" redraws that
# table's lines. A table names its units in a header line "# units: <files>"
# and the lines that count as data in "# data: <awk regex>", matched against
# "<file>:<line text>".
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD

work=${MUTANTS_WORK:-build/mutants}
slots=${MUTANTS_JOBS:-$(nproc)}
minimum=30
waiver_limit=2
per_kind=15
# A mutant's model: one Verilation thread, and the model's C++ in few files;
# -O0 builds the benches about three times faster, and their runs are short.
vflags='--build-jobs 1 --verilate-jobs 1 -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0'
# All copies share one compiler cache: a mutant's build compiles only the files
# of the model that its fault changes (all of them if it changes the model's
# declarations), once the unmutated copy's build of the bench has filled it.
cache=$root/build/ccache

# header <table> <key>: the value of the table's "# key: value" line.
header() {
  sed -n "s/^# $2: //p" "$1" | head -1
}

# Candidate lines: a line of a unit that holds logic (an assignment, a
# condition, a case, a loop header or a return), not a comment, a blank, a
# declaration, a line of an assertion macro or of a simulation-only block,
# the generate loop of assertion checks, or a case selector opened on the
# line before its operands. Kind: data where "<file>:<text>" matches the
# table's data pattern (the solver's: the datapath and the byte paths of the
# other units), control elsewhere. Prints file, line, kind and text.
# Arguments: the data pattern, then the units.
candidates() {
  local data=$1
  shift
  awk -v data="$data" '
    FNR == 1 { in_macro = 0; in_sim = 0 }
    {
      text = $0
      sub(/\/\/.*/, "", text)
      if (text ~ /^[ \t]*`ifndef SYNTHESIS/) { in_sim = 1; next }
      if (in_sim) { if (text ~ /^[ \t]*`endif/) in_sim = 0; next }
      if (!in_macro && text ~ /^[ \t]*`GLINT_/) { in_macro = 1; depth = 0 }
      if (in_macro) {
        depth += gsub(/\(/, "(", text) - gsub(/\)/, ")", text)
        if (depth <= 0) in_macro = 0
        next
      }
      if (text ~ /^[ \t]*$/ || text ~ /genvar|\(\{[ \t]*$/) next
      if (text ~ /^[ \t]*(localparam|parameter|typedef|input|output|module|package|import|function)[ \t]/) next
      if (text ~ /^[ \t]*[A-Za-z_][A-Za-z0-9_:]*([ \t]*\[[^]]*\])*[ \t]+[A-Za-z_][A-Za-z0-9_]*([ \t]*\[[^]]*\])*[ \t]*;[ \t]*$/) next
      if (text !~ /=|\?|(^|[^A-Za-z_])(if|case|for|return)[ \t]*\(|return /) next
      kind = ((FILENAME ":" text) ~ data) ? "data" : "control"
      gsub(/^[ \t]+|[ \t]+$/, "", $0)
      printf "%s\t%d\t%s\t%s\n", FILENAME, FNR, kind, $0
    }' "$@"
}

# A fixed pseudo-random stream (AES-CTR keystream of a fixed pass phrase, one
# per table), as the coreutils manual suggests for a repeatable shuf.
random_source() {
  openssl enc -aes-256-ctr -md sha256 -pass "pass:$1" -nosalt </dev/zero 2>/dev/null
}
# The solver's table keeps the pass phrase of its original draw.
phrase() {
  local stem
  stem=$(basename "$1" .tsv)
  [[ $stem == mutants ]] && echo glint-solver-mutants || echo "glint-$stem-mutants"
}

if [[ ${1:-} == draw ]]; then
  table=${2:?usage: mutants.sh draw TABLE}
  read -r -a units <<<"$(header "$table" units)"
  data=$(header "$table" data)
  ((${#units[@]})) && [[ -n $data ]] || { echo "$table: no units or data header" >&2; exit 1; }
  for kind in control data; do
    candidates "$data" "${units[@]}" | awk -F'\t' -v kind="$kind" '$3 == kind' |
      shuf -n "$per_kind" --random-source=<(random_source "$(phrase "$table")")
  done
  exit
fi

tables=("$@")
((${#tables[@]})) || tables=(tests/mutants/*.tsv)

# Rows: id file line kind old new build test expect reason, tab-separated. A
# mutant's key is <table>/<id>.
keys=() errors=0
declare -A row_file row_line row_kind row_old row_new row_build row_test row_expect row_reason row_eqy
declare -A base_tests
bad_row() {
  echo "ERROR       $1"
  errors=$((errors + 1))
}
for table in "${tables[@]}"; do
  stem=$(basename "$table" .tsv)
  read -r -a units <<<"$(header "$table" units)"
  if [[ ! -f $table || $table != tests/mutants/*.tsv ]] || ((${#units[@]} == 0)) ||
    [[ -z $(header "$table" data) ]]; then
    bad_row "$table: not a table of tests/mutants with units and data headers"
    continue
  fi
  count=0 control_rows=0 waived_rows=0
  while IFS=$'\t' read -r id file line kind old new build test expect reason extra; do
    [[ -z $id || $id == \#* ]] && continue
    key=$stem/$id
    if [[ -n ${extra:-} || -z ${reason:-} || ! $id =~ ^m[0-9]+$ || -n ${row_file[$key]+set} ||
      " ${units[*]} " != *" $file "* || ! $line =~ ^[1-9][0-9]*$ || ! $kind =~ ^(control|data)$ ||
      ! $expect =~ ^(killed|equivalent|waived)$ || -z $old || $old == "$new" ]]; then
      bad_row "$table: cannot parse the row of $id"
      continue
    fi
    row_eqy[$key]=tests/mutants/${stem}_$id.eqy
    if [[ $expect == waived && $reason == - ]]; then bad_row "$table: $id is waived without a reason"; fi
    if [[ $expect == equivalent && ! -f ${row_eqy[$key]} ]]; then bad_row "$table: $id has no ${row_eqy[$key]}"; fi
    keys+=("$key")
    count=$((count + 1))
    [[ $kind == control ]] && control_rows=$((control_rows + 1))
    [[ $expect == waived ]] && waived_rows=$((waived_rows + 1))
    row_file[$key]=$file row_line[$key]=$line row_kind[$key]=$kind row_old[$key]=$old row_new[$key]=$new
    row_build[$key]=$build row_test[$key]=$test row_expect[$key]=$expect row_reason[$key]=$reason
    if [[ $expect != equivalent ]]; then base_tests[$stem/$build]+="${base_tests[$stem/$build]:+|}$test"; fi
  done <"$table"
  if ((count < minimum)); then bad_row "$table: $count mutants, fewer than $minimum"; fi
  if ((control_rows * 2 != count)); then bad_row "$table: control mutants are not half of them"; fi
  if ((waived_rows > waiver_limit)); then bad_row "$table: more than $waiver_limit waived"; fi
done
table_errors=$errors

# Copies the sources the runner needs into $1; plants the fault of key $2 if given.
make_copy() {
  local dir=$1 id=${2:-} text
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl tests lint "$dir/"
  [[ -z $id ]] && return 0
  cp -r rtl "$dir/gold"
  text=$(sed -n "${row_line[$id]}p" "${row_file[$id]}")
  if [[ $text != *"${row_old[$id]}"* || ${text#*"${row_old[$id]}"} == *"${row_old[$id]}"* ]]; then
    echo "old text is not on ${row_file[$id]}:${row_line[$id]} exactly once"
    return 1
  fi
  NEW_LINE=${text/"${row_old[$id]}"/"${row_new[$id]}"} LINE_NO=${row_line[$id]} \
    awk 'FNR == ENVIRON["LINE_NO"] { print ENVIRON["NEW_LINE"]; next } { print }' \
    "${row_file[$id]}" >"$dir/${row_file[$id]}"
}

# Runs tests $3 of build $2 in copy $1, and prints its verdict: passed,
# killed (a run failed by a check or a bench watchdog), or error. The logs
# stay; the model build goes, since thirty of them fill gigabytes. The
# runner works in the one job slot that its caller holds: a jobserver of one
# token of its own (nproc obeys OMP_NUM_THREADS), one build or run at a time.
run_tests() {
  local dir=$1 build=$2 tests=$3 sim=$1/sim/$2 log=$1/regress_$2.log status
  (cd "$dir" && MAKEFLAGS= OMP_NUM_THREADS=1 REGRESS_CCACHE=$cache REGRESS_SIM=sim/$build \
    REGRESS_TESTS=$tests REGRESS_VFLAGS=$vflags bash tests/regress.sh "$build") >"$log" 2>&1
  status=$?
  rm -rf "${sim:?}/$build"
  if grep -q -E '^FAIL +(build|cannot parse)|no run line' "$log"; then
    echo "error: no run or no build, see $log"
  elif grep -q 'regress: killed after' "$sim/logs/"*.log; then
    echo "error: wall-clock time-out, see $log"
  elif ((status == 0)); then
    echo passed
  elif grep -q -E 'TEST FAILED|%Error' "$sim/logs/"[0-9]*.log; then
    echo "killed: $(grep -h -E 'ERROR|%Error' "$sim/logs/"[0-9]*.log | head -1 | cut -c1-120)"
  else
    echo "error: failed without a check, see $log"
  fi
}

# One mutant: a killed mutant fails its test; an equivalent one passes eqy.
run_mutant() {
  local id=$1 dir=$work/$1 result
  if ! result=$(make_copy "$dir" "$id"); then
    echo "error: $result"
  elif [[ ${row_expect[$id]} == equivalent ]]; then
    if (cd "$dir" && TMPDIR=/tmp eqy -f "$root/${row_eqy[$id]}" -d eqy) >"$dir/eqy.log" 2>&1; then
      echo equivalent
    else
      echo "error: eqy found no proof, see $dir/eqy.log"
    fi
  else
    run_tests "$dir" "${row_build[$id]}" "${row_test[$id]}"
  fi
}

# Job slots: every unmutated copy's tests, mutant and eqy proof holds one
# token of a make jobserver while it runs. The jobserver is that of the
# make -j that started this script, which lends its own slot while it runs,
# else a fifo of MUTANTS_JOBS tokens made here.
jobserver=$(sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p' <<<"${MAKEFLAGS:-}")
if [[ -n $jobserver && -p $jobserver ]]; then
  lend=1 own_jobserver=0
else
  jobserver=$(mktemp -u "${TMPDIR:-/tmp}/mutants_jobs.XXXXXX")
  mkfifo -m 600 "$jobserver"
  trap 'rm -f "$jobserver"' EXIT
  lend=$slots own_jobserver=1
fi
exec {tokens}<>"$jobserver"
for ((slot = 0; slot < lend; slot++)); do printf + >&"$tokens"; done

# start <file> <command...>: runs the command in the background in a slot of
# its own, its output to the file.
start() {
  local token
  read -r -N 1 -u "$tokens" token
  (
    "${@:2}" >"$1"
    printf %s "${token:-+}" >&"$tokens"
  ) &
}

# True once the build of the unmutated copy that the mutant $1 runs on has
# ended, or its tests without one, or if it needs none, so that the mutant's
# own build finds the bench's unchanged objects in the cache.
base_built() {
  local id=$1 base=$work/${1%/*}/base
  [[ ${row_expect[$id]} == equivalent || -f $base/sim/${row_build[$id]}/logs/build_${row_build[$id]}.rc ||
    -s $base/verdict_${row_build[$id]} ]]
}

mkdir -p "$work"
if ((table_errors == 0)); then
  for stem in $(printf '%s\n' "${!base_tests[@]}" | cut -d/ -f1 | sort -u); do
    make_copy "$work/$stem/base"
  done
  for entry in "${!base_tests[@]}"; do
    stem=${entry%%/*} build=${entry#*/}
    start "$work/$stem/base/verdict_$build" run_tests "$work/$stem/base" "$build" "${base_tests[$entry]}"
  done
  # The mutants start in table order as their bases' builds end; the
  # equivalent ones need no build.
  waiting=("${keys[@]}")
  while ((${#waiting[@]})); do
    still=()
    for id in "${waiting[@]}"; do
      if base_built "$id"; then
        mkdir -p "$work/${id%/*}"
        start "$work/$id.verdict" run_mutant "$id"
      else
        still+=("$id")
      fi
    done
    # None could start: a base is still building.
    ((${#still[@]} < ${#waiting[@]})) || sleep 1
    waiting=("${still[@]}")
  done
  wait
fi
# The lent slot goes back to make.
if ((!own_jobserver)); then
  for ((slot = 0; slot < lend; slot++)); do read -r -N 1 -u "$tokens" token; done
fi

killed=0 survived=0 equivalent=0 waived=0
declare -A base_failed
for entry in "${!base_tests[@]}"; do
  stem=${entry%%/*} build=${entry#*/}
  verdict=$(cat "$work/$stem/base/verdict_$build" 2>/dev/null)
  if [[ $verdict != passed ]]; then
    bad_row "unmutated copy of $stem, build $build (${base_tests[$entry]}): ${verdict:-no verdict}"
    base_failed[$entry]=1
  fi
done
for id in "${keys[@]}"; do
  ((table_errors == 0)) || break
  verdict=$(cat "$work/$id.verdict" 2>/dev/null)
  where="${row_file[$id]}:${row_line[$id]} ${row_build[$id]} ${row_test[$id]}"
  # A test that fails without the fault kills nothing.
  if [[ -n ${base_failed[${id%/*}/${row_build[$id]}]+set} ]]; then verdict="error: the unmutated copy fails"; fi
  case ${row_expect[$id]}-${verdict%%:*} in
    killed-killed | waived-killed) label=KILLED killed=$((killed + 1)) ;;
    equivalent-equivalent) label=EQUIVALENT equivalent=$((equivalent + 1)) ;;
    waived-passed) label=WAIVED waived=$((waived + 1)) ;;
    *-passed) label=SURVIVED survived=$((survived + 1)) ;;
    *) label=ERROR errors=$((errors + 1)) ;;
  esac
  printf '%-11s %s %s  %s\n' "$label" "$id" "$where" "${verdict#*: }"
done
echo "$killed killed, $survived survived, $equivalent equivalent, $waived waived, $errors errors"
((survived == 0 && errors == 0 && ${#keys[@]} > 0))
