#!/usr/bin/env bash
# Regression runner
#
# Runs one test (first argument) or every line of dv/tests/regress.list.
# A line marked "known" is a listed known issue: it runs and its result is
# printed, but it does not count towards the failures.
set -u
cd "$(dirname "$0")/.."

only=${1:-}
seed_arg=${2:-1}
flit_err_arg=${3:-0}
byte_err_arg=${4:-0}
build=${BUILD:-build}
list=dv/tests/regress.list

passed=0
failed=0
known_failed=0
failures=()

run_one() {
  local name=$1 kind=$2 seed=$3 flit_err=$4 byte_err=$5
  local log="$build/logs/${name}_${seed}.log"
  mkdir -p "$build/logs"
  echo "regress: running $name seed $seed flit_err $flit_err byte_err $byte_err"
  local start=$SECONDS
  if [ "$kind" = unit ]; then
    bash "dv/unit/${name%_unit}/run.sh" "$build/unit/${name%_unit}" "$seed" > "$log" 2>&1
  else
    bash dv/run_test.sh "$name" "$seed" "$flit_err" "$byte_err" "$build" > "$log" 2>&1
  fi
  local rc=$?
  grep -E "^(PASS|FAIL|RESULT|MEASURE|  )" "$log" | tail -n 12
  echo "regress: $name exit $rc after $((SECONDS - start)) s"
  return $rc
}

if [ -n "$only" ]; then
  line=$(awk -v n="$only" '$1 == n {print; exit}' "$list")
  kind=$(echo "$line" | awk '{print $2}')
  [ -n "$kind" ] || kind=top
  if run_one "$only" "$kind" "$seed_arg" "$flit_err_arg" "$byte_err_arg"; then
    echo "1 passed, 0 failed"
    exit 0
  fi
  echo "0 passed, 1 failed"
  exit 1
fi

while read -r name kind seed flit_err byte_err status; do
  case "$name" in ''|\#*) continue ;; esac
  if run_one "$name" "$kind" "$seed" "$flit_err" "$byte_err"; then
    passed=$((passed + 1))
  elif [ "${status:-}" = known ]; then
    known_failed=$((known_failed + 1))
    echo "regress: $name failed as listed in the known issues"
  else
    failed=$((failed + 1))
    failures+=("$name")
  fi
done < "$list"

[ "$known_failed" -eq 0 ] || echo "regress: $known_failed known-issue tests failed as listed"
[ "$failed" -eq 0 ] || echo "regress: failed: ${failures[*]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
