#!/usr/bin/env bash
# Seed sweep of top-level tests
#
# Usage: dv/sweep.sh TB_DIR JOB_LIST OUT_DIR
# A job line is "test seed flit_err byte_err [+PLUSARG ...] [FLIT_DUMP=N]".
set -u

if [ $# -ne 3 ]; then
  echo "usage: $0 TB_DIR JOB_LIST OUT_DIR" >&2
  exit 2
fi
mkdir -p "$3"
tb_dir=$(realpath "$1")
list=$(realpath "$2")
out=$(realpath "$3")
jobs=${SWEEP_JOBS:-2}
limit=${SWEEP_TIMEOUT:-5400}
python=${PYTHON:-python3}
results=$out/results.txt
cd "$(dirname "$0")/.."

if [ ! -x "$tb_dir/Vbry_tb_top" ]; then
  echo "sweep: no simulator at $tb_dir"
  exit 1
fi

# Run one job and append its result line
run_job() {
  local name=$1 seed=$2 flit_err=$3 byte_err=$4
  shift 4
  local args="$*"
  local plusargs="" dump="" arg
  for arg in "$@"; do
    case "$arg" in
      FLIT_DUMP=*) dump=${arg#FLIT_DUMP=} ;;
      *) plusargs="$plusargs $arg" ;;
    esac
  done
  local suffix=${args// /.}
  local tag="$name.$seed.${flit_err}_$byte_err${suffix:+.${suffix//[^A-Za-z0-9_.]/}}"
  local dir=$out/$tag
  local log=$out/$tag.log
  local start=$SECONDS
  local rc verdict measures
  rm -rf "$dir"
  mkdir -p "$dir"
  FLIT_DUMP=$dump PYTHON=$python SIM_ARGS="${plusargs# }" nice -n 19 timeout "$limit" \
    bash dv/run_test.sh "$name" "$seed" "$flit_err" "$byte_err" "$tb_dir" "$dir" > "$log" 2>&1
  rc=$?

  # Take the verdict from the log; a time-out, an assertion message or a missing verdict fails
  if [ "$rc" -eq 124 ]; then
    verdict="FAIL time-out: no verdict within $limit s"
  elif grep -qE "Assertion failed|%Error" "$log"; then
    verdict="FAIL $(grep -m1 -E "Assertion failed|%Error" "$log")"
  elif [ "$rc" -eq 0 ] && grep -q "^PASS $name\$" "$log"; then
    verdict=PASS
  elif grep -q "^FAIL $name" "$log"; then
    verdict=$(grep -m1 "^FAIL $name" "$log")
  else
    verdict="FAIL exit $rc without a verdict"
  fi
  measures=$(grep -E "^(MEASURE|flits: )" "$log" | sed 's/^MEASURE //' | tr '\n' '|')
  echo "$name seed $seed err $flit_err/$byte_err ${args:--} | $verdict | $((SECONDS - start)) s | $measures" \
    >> "$results"
  echo "sweep: $name seed $seed err $flit_err/$byte_err ${args:--}: ${verdict%%:*} after $((SECONDS - start)) s"
}

# Start every job, at most $jobs at a time
# The error-free reference run of replay_storm uses a case folder named by its seed, so two
# lines must not run replay_storm at the same seed at once.
total=$(grep -cvE '^\s*(#|$)' "$list")
count=0
running=0
while read -r line; do
  case "$line" in '' | \#*) continue ;; esac
  count=$((count + 1))
  echo "sweep: starting $count of $total: $line"
  # shellcheck disable=SC2086
  run_job $line &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done < "$list"
wait

# Summarize
passed=$(grep -c "| PASS |" "$results")
failed=$(grep -c "| FAIL" "$results")
echo "sweep: $passed passed, $failed failed, results in $results"

# Summarize the replay_storm shares of the error-free figure
storm_runs=$(grep -c "^replay_storm seed" "$results")
if [ "$storm_runs" -ne 0 ]; then
  fields='s/^replay_storm seed \([0-9]*\) .*R bytes per cycle \([0-9.]*\); lost \([0-9]*\), '
  fields+='duplicated \([0-9]*\), reordered \([0-9]*\)|.*error-free \([0-9.]*\),.*/\1 \2 \6 \3 \4 \5/p'
  sed -n "$fields" "$results" |
    awk '{ printf "%.4f %s %s %s %s\n", 100 * $2 / $3, $1, $4, $5, $6 }' | sort -n |
    awk -v runs="$storm_runs" '
      { share[NR] = $1; seed[NR] = $2; lost += $3; duplicated += $4; reordered += $5; below += $1 < 97 }
      END {
        if (NR == 0) { print "sweep: no replay_storm run gave a figure"; exit }
        median = NR % 2 ? share[(NR + 1) / 2] : (share[NR / 2] + share[NR / 2 + 1]) / 2
        printf "sweep: replay_storm figures from %d of %d runs: worst %.2f%% at seed %d, ", NR, runs,
          share[1], seed[1]
        printf "best %.2f%% at seed %d, median %.2f%%, %d below 97%%, ", share[NR], seed[NR], median, below
        printf "lost %d, duplicated %d, reordered %d\n", lost, duplicated, reordered
      }'
fi
[ "$failed" -eq 0 ]
