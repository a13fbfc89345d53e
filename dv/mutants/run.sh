#!/usr/bin/env bash
# Mutation runner
set -u
cd "$(dirname "$0")/../.."
build=$(realpath -m "${BUILD:-build}")
out=$build/mutants
table=dv/mutants/mutants.tsv
known=dv/mutants/known.list
jobs=${MUTANT_JOBS:-4}
# Build with two compile jobs only where the shared pool has four slots or more. A build that holds
# one slot of a two-slot pool while it waits for the second leaves a core idle until the other job ends.
# A one-job build gets twice the time.
pool_size=${BRY_POOL_SIZE:-$jobs}
build_jobs=${MUTANT_BUILD_JOBS:-$((pool_size >= 4 ? 2 : 1))}
build_limit=${MUTANT_BUILD_LIMIT:-$((3600 / build_jobs))}
test_limit=${MUTANT_TEST_LIMIT:-2700}
export PYTHON=${PYTHON:-$build/venv/bin/python3}
[ -x "$PYTHON" ] || PYTHON=python3

# Keep a one-line change to as few C++ files as possible, so that the compiler cache supplies
# the rest from the baseline build. The DFG optimizer is off because it numbers its temporaries
# across the whole design, and one change renamed them in every file. Files are not grouped,
# because one changed file would rebuild its whole group. The evaluation code is compiled at
# -Og, which ran rand_traffic about four times as fast as -O0, so that a row that hangs reaches
# the testbench watchdog sooner.
vflags=(--binary --timing --assert -Wno-fatal -x-initial unique -x-assign unique
  -O2 -fno-dfg --output-groups 0 -MAKEFLAGS OPT_FAST=-Og)

# Pick the rows
if [ $# -gt 0 ]; then
  ids=("$@")
elif [ "${ALL:-0}" = 1 ]; then
  mapfile -t ids < <(awk -F'\t' '!/^#/ && $1 != "id" {print $1}' "$table")
else
  mapfile -t ids < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/mutants/ci.list)
fi
[ "${#ids[@]}" -gt 0 ] || { echo "mutants: no rows selected"; exit 1; }

# Refuse more than two waivers
waivers=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$known" 2>/dev/null | wc -l)
if [ "$waivers" -gt 2 ]; then
  echo "mutants: $known lists $waivers waivers, at most 2 are allowed"
  exit 1
fi

row() {
  awk -F'\t' -v id="$1" '$1 == id' "$table"
}

source dv/list_fields.sh

# Build the two-instance testbench from the copy in $1 with $2 compile jobs, into $1/tb$3 with the
# Verilator arguments $4 of that setting from list_fields
build_tb() {
  local dir=$1 config=${3:-} args=()
  read -r -a args <<< "${4:-}"
  sed -e "s#^rtl/#$dir/rtl/#" rtl/bry.f > "$dir/bry.f"
  timeout -k 30 "$build_limit" verilator "${vflags[@]}" "${args[@]}" --build-jobs "$2" -f "$dir/bry.f" \
    -f dv/sva/bry_sva.f -f dv/tb/bry_tb.f --top-module bry_tb_top -Mdir "$dir/tb$config" \
    -o Vbry_tb_top > "$dir/build$config.log" 2>&1
}

# Read the seed, the error rates and the simulator settings of a top-level row test, NAME SEED and
# any DEPTH=N, REORDER_DEPTH=N or MACROS=1 fields, from its regression list line: the line of that
# name and seed whose fields give the same simulator. A test with no line runs at seed 1 without
# channel errors.
test_settings() {
  local name seed fields want line_name kind line_seed flit_err byte_err line_fields
  read -r name seed fields <<< "$1"
  # shellcheck disable=SC2086
  list_fields $fields || return 1
  want=$line_config
  while read -r line_name kind line_seed flit_err byte_err line_fields; do
    [ "$line_name" = "$name" ] || continue
    [ -z "$seed" ] || [ "$line_seed" = "$seed" ] || continue
    # shellcheck disable=SC2086
    list_fields $line_fields || return 1
    [ "$line_config" = "$want" ] || continue
    test_seed=$line_seed
    test_flit_err=$flit_err
    test_byte_err=$byte_err
    return 0
  done < dv/tests/regress.list
  # shellcheck disable=SC2086
  list_fields $fields
  test_seed=${seed:-1}
  test_flit_err=0
  test_byte_err=0
}

# Tell a wall-clock limit from a failure
timed_out() {
  [ "$1" -eq 124 ] || [ "$1" -eq 137 ]
}

# Run one test against the copy in $1 and print its outcome
run_against() {
  local dir=$1 test=$2 log=$1/test.log
  local name seed status
  read -r name seed _ <<< "$test"
  case "$name" in
    *_unit)
      seed=$(awk -v n="$name" '$1 == n {print $3; exit}' dv/tests/regress.list)
      # Run a unit script without a limit around it. The script limits each of its builds and
      # runs on its own, and exits with 124 when one of them ran out of time and nothing failed.
      # An outer limit would also count the time that a script in the job pool waits for slots.
      pool_take 1
      RTL_DIR=$dir/rtl bash "dv/unit/${name%_unit}/run.sh" "$dir/unit" "${seed:-1}" > "$log" 2>&1
      status=$?
      pool_give 1
      timed_out "$status" && { echo timeout; return; }
      grep -q "^running" "$log" || { echo "no build"; return; }
      ;;
    *)
      test_settings "$test" || { echo "no build"; return; }
      if [ ! -x "$dir/tb$line_config/Vbry_tb_top" ]; then
        pool_take "$build_jobs"
        build_tb "$dir" "$build_jobs" "$line_config" "$line_args"
        status=$?
        pool_give "$build_jobs"
        timed_out "$status" && { echo timeout; return; }
        [ "$status" -eq 0 ] || { echo "no build"; return; }
      fi
      pool_take 1
      timeout -k 30 "$test_limit" bash dv/run_test.sh "$name" "$test_seed" "$test_flit_err" \
        "$test_byte_err" "$dir/tb$line_config" > "$log" 2>&1
      status=$?
      pool_give 1
      timed_out "$status" && { echo timeout; return; }
      ;;
  esac
  if [ "$status" -eq 0 ]; then echo survived; else echo killed; fi
}

# Show why a test failed
reason() {
  grep -m 1 -E "^(FAIL|ERROR)|Assertion failed|%Error|  FAIL|[0-9]+ passed, [1-9]" "$1/test.log" 2>/dev/null |
    cut -c 1-140
}

# Copy rtl/, apply one row and run its test
mutate() {
  local id=$1 id_ tag file line kind old new test dir outcome note=
  IFS=$'\t' read -r id_ tag file line kind old new test <<< "$(row "$id")"
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  # Check the line, then swap it keeping its indentation
  local copy=$dir/$file
  local current
  current=$(sed -n "${line}p" "$copy" 2>/dev/null | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
  if [ -z "$id_" ]; then
    outcome="not in the table"
  elif [ "$current" != "$old" ]; then
    outcome="line gone"
  elif [ -z "$test" ]; then
    outcome="no test"
  else
    NEW=$new awk -v n="$line" 'NR == n {match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]} {print}' \
      "$copy" > "$copy.new" && mv "$copy.new" "$copy"
    outcome=$(run_against "$dir" "$test")
    [ "$outcome" = killed ] && note=" ($(reason "$dir"))"
  fi
  echo "$outcome" > "$dir/outcome"
  # Keep the logs and the outcome, not the copy and its build, so that the rows fit on a small disk
  [ "${MUTANT_KEEP:-0}" = 1 ] || rm -rf "$dir/rtl" "$dir"/tb* "$dir/unit"
  if [ -z "$test" ] || [ "$outcome" = "line gone" ]; then
    echo "$id: $outcome"
  else
    echo "$id $test: $outcome$note"
  fi
}

# Run a test on an unmodified copy, so that a kill is the mutant's doing
base_one() {
  local test=$1 dir=$out/base/${1// /_} outcome tb
  mkdir -p "$dir"
  ln -sfn "$out/base/rtl" "$dir/rtl"
  for tb in "$out"/base/tb*; do
    [ -d "$tb" ] && ln -sfn "$tb" "$dir/${tb##*/}"
  done
  outcome=$(run_against "$dir" "$test")
  echo "$outcome" > "$dir/outcome"
  case "$outcome" in
    survived) echo "mutants: baseline $test: pass" ;;
    killed) echo "mutants: baseline $test: fail" ;;
    *) echo "mutants: baseline $test: $outcome" ;;
  esac
}

# Run the baseline tests and the rows in one job pool. The rows run beside the baseline, and
# no kill counts unless every baseline test passes.
source dv/job_pool.sh
pool_open "$jobs"
echo "mutants: baseline on an unmodified copy"
mapfile -t tests < <(for id in "${ids[@]}"; do row "$id" | cut -f 8; done | sed '/^$/d' | sort -u)
rm -rf "$out/base"
mkdir -p "$out/base"
cp -r rtl "$out/base/rtl"

# Give each top-level test the simulator folder suffix of its settings, keep the Verilator
# arguments of each suffix, and list the suffixes with the default one first
declare -A test_config config_args
configs=()
for test in "${tests[@]}"; do
  [[ "$test" == *_unit ]] && continue
  if ! test_settings "$test"; then
    echo "mutants: unparsed simulator setting in the row test $test"
    exit 1
  fi
  test_config[$test]=${line_config:--}
  config_args[${line_config:--}]=$line_args
done
[ "${#test_config[@]}" -eq 0 ] || mapfile -t configs < <(printf '%s\n' "${test_config[@]}" | LC_ALL=C sort -u)

# Take the first baseline build's slots before anything else, because the top-level rows wait for
# the baseline build of their settings. The rows then find every file that their change leaves
# alone in the compiler cache. The tiled build found almost none of the default build's files in
# the cache in a trial run, so the baselines of the settings build side by side.
[ "${#test_config[@]}" -eq 0 ] || pool_take "$build_jobs"

# Start the unit tests and their rows, which build their own testbenches, and the rows that name no
# test, which build nothing
unit_ids=()
for id in "${ids[@]}"; do
  test=$(row "$id" | cut -f 8)
  if [[ "$test" == *_unit ]] || [ -z "$test" ]; then
    unit_ids+=("$id")
    mutate "$id" &
  fi
done
for test in "${tests[@]}"; do
  if [[ "$test" == *_unit ]]; then
    base_one "$test" &
  fi
done

# Build the baseline testbench of one setting ($1, - for the default) in slots already taken when $2
# is 1, then run the top-level rows and tests that use it
base_setting() {
  local config=${1#-} test id status
  [ "$2" = 1 ] || pool_take "$build_jobs"
  echo "mutants: building the baseline testbench${config:+ for $config}"
  build_tb "$out/base" "$build_jobs" "$config" "${config_args[$1]}"
  status=$?
  pool_give "$build_jobs"
  if [ "$status" -ne 0 ]; then
    tail -20 "$out/base/build$config.log"
    echo "mutants: the unmodified design does not build${config:+ for $config}"
    touch "$out/base/failed$config"
    return 1
  fi
  for id in "${ids[@]}"; do
    test=$(row "$id" | cut -f 8)
    if [[ " ${unit_ids[*]} " != *" $id "* ]] && [ "${test_config[$test]}" = "$1" ]; then
      mutate "$id" &
    fi
  done
  for test in "${!test_config[@]}"; do
    if [ "${test_config[$test]}" = "$1" ]; then
      base_one "$test" &
    fi
  done
  wait
}

# Build the baseline of every setting side by side
first=1
for config in "${configs[@]}"; do
  base_setting "$config" "$first" &
  first=0
done
echo "mutants: running ${#ids[@]} rows"
wait
if compgen -G "$out/base/failed*" > /dev/null; then
  echo "mutants: a baseline testbench did not build, so no row counts"
  exit 1
fi

base_failed=()
for test in "${tests[@]}"; do
  [ "$(cat "$out/base/${test// /_}/outcome" 2>/dev/null)" = survived ] || base_failed+=("$test")
done
if [ "${#base_failed[@]}" -gt 0 ]; then
  echo "mutants: the unmodified design fails ${base_failed[*]}, so no kill would mean anything"
  exit 1
fi

# Count the outcomes and the unwaived ones
killed=0
survived=0
other=0
unwaived=()
for id in "${ids[@]}"; do
  outcome=$(cat "$out/$id/outcome" 2>/dev/null || echo missing)
  case "$outcome" in
    killed) killed=$((killed + 1)); continue ;;
    survived) survived=$((survived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
  grep -q "^$id[[:space:]]" "$known" 2>/dev/null || unwaived+=("$id ($outcome)")
done
echo "$killed killed, $survived survived, $other other"
if [ "${#unwaived[@]}" -gt 0 ]; then
  echo "mutants: not killed and not waived: ${unwaived[*]}"
  exit 1
fi
