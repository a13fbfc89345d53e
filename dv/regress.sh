#!/usr/bin/env bash
# Regression runner
#
# Runs one test (first argument) or every line of dv/tests/regress.list, up
# to REGRESS_JOBS at a time. A line of kind "check" runs the source check
# dv/check_NAME.py instead of a simulation. A line marked "known" is a listed
# known issue: it runs and its result is printed, but it does not count
# towards the failures.
# A line with DEPTH=N, REORDER_DEPTH=N or MACROS=1 fields runs on the simulator that make
# builds with those settings, in its own folder under BUILD_ROOT. A line with
# FLIT_DUMP=N dumps N flits each way and checks them with the FEC and CRC
# reference.
set -u
cd "$(dirname "$0")/.."

only=${1:-}
seed_arg=${2:-1}
flit_err_arg=${3:-0}
byte_err_arg=${4:-0}
build=${BUILD:-build}
build_root=${BUILD_ROOT:-$build}
jobs=${REGRESS_JOBS:-4}
list=${REGRESS_LIST:-dv/tests/regress.list}
mkdir -p "$build/logs"

source dv/list_fields.sh

# Run one test into its own log and record its exit code
run_one() {
  local name=$1 kind=$2 seed=$3 flit_err=$4 byte_err=$5 build=${6:-$build} dump=${7-${FLIT_DUMP:-}}
  local log="$build/logs/${name}_${seed}.log"
  local start=$SECONDS
  mkdir -p "$build/logs"
  if [ "$kind" = unit ]; then
    bash "dv/unit/${name%_unit}/run.sh" "$build/unit/${name%_unit}" "$seed" > "$log" 2>&1
  elif [ "$kind" = check ]; then
    "${PYTHON:-python3}" "dv/check_$name.py" > "$log" 2>&1
  else
    FLIT_DUMP=$dump bash dv/run_test.sh "$name" "$seed" "$flit_err" "$byte_err" "$build" > "$log" 2>&1
  fi
  local rc=$?
  echo "$rc $((SECONDS - start))" > "$log.rc"
  return $rc
}

# Print the summary lines of one finished test
show() {
  local name=$1 seed=$2 where=
  [ "${3:-$build}" = "$build" ] || where=" in ${3}"
  local build=${3:-$build}
  local log="$build/logs/${name}_${seed}.log"
  grep -E "^(PASS|FAIL|MEASURE|STATS|[0-9]+ passed)|Assertion failed|%Error|%Fatal" "$log" | tail -n 14
  if ! read -r rc secs < "$log.rc"; then
    echo "regress: $name seed $seed$where left no exit code"
    return 1
  fi
  echo "regress: $name seed $seed$where exit $rc after $secs s"

  # An assertion failure fails the test, whatever the error limit and the exit code
  if [ "$rc" -eq 0 ] && grep -q -E "Assertion failed|%Error|%Fatal" "$log"; then
    echo "regress: $name seed $seed$where logged an assertion failure or simulator error, counted as failed"
    return 1
  fi
  return "$rc"
}

if [ -n "$only" ]; then
  kind=$(awk -v n="$only" '$1 == n {print $2; exit}' "$list")
  echo "regress: running $only seed $seed_arg flit_err $flit_err_arg byte_err $byte_err_arg"
  run_one "$only" "${kind:-top}" "$seed_arg" "$flit_err_arg" "$byte_err_arg"
  if show "$only" "$seed_arg"; then
    echo "1 passed, 0 failed"
    exit 0
  fi
  echo "0 passed, 1 failed"
  exit 1
fi

# Start every test of the list
entries=()
while read -r name kind seed flit_err byte_err fields; do
  case "$name" in ''|\#*) continue ;; esac
  # shellcheck disable=SC2086
  if [ -z "$byte_err" ] || ! list_fields $fields; then
    echo "regress: unparsed line in $list: $name $kind $seed $flit_err $byte_err $fields"
    exit 1
  fi
  line_build=$build
  [ -z "$line_config" ] || line_build=$build_root/tb$line_config
  if [ "$line_build" != "$build" ] && [ ! -x "$line_build/Vbry_tb_top" ]; then
    echo "regress: no simulator at $line_build for $name, run make test without TEST to build it"
    exit 1
  fi
  entries+=("$name $kind $seed $flit_err $byte_err ${line_status:--} $line_build ${line_dump:--}")
done < "$list"

# Run every entry in a slot of the job pool, which a unit testbench joins for its own runs
source dv/job_pool.sh
pool_open "$jobs"
for entry in "${entries[@]}"; do
  set -- $entry
  dump=${8#-}
  pool_run 1 run_one "$1" "$2" "$3" "$4" "$5" "$7" "$dump"
  echo "regress: started $1 seed $3${7:+ in $7}${dump:+, dumping $dump flits}"
done
wait

# Report in list order
passed=0
failed=0
known_failed=0
failures=()
for entry in "${entries[@]}"; do
  set -- $entry
  if show "$1" "$3" "$7"; then
    passed=$((passed + 1))
  elif [ "${6:-}" = known ]; then
    known_failed=$((known_failed + 1))
    echo "regress: $1 failed as listed in the known issues"
  else
    failed=$((failed + 1))
    if [ "$7" = "$build" ]; then failures+=("$1"); else failures+=("$1(${7##*/})"); fi
  fi
done

[ "$known_failed" -eq 0 ] || echo "regress: $known_failed known-issue tests failed as listed"
[ "$failed" -eq 0 ] || echo "regress: failed: ${failures[*]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
