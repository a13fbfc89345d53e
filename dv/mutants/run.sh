#!/usr/bin/env bash
# Mutation runner
set -u
cd "$(dirname "$0")/../.."
build=$(realpath -m "${BUILD:-build}")
out=$build/mutants
table=dv/mutants/mutants.tsv
known=dv/mutants/known.list
jobs=${MUTANT_JOBS:-4}
build_jobs=${MUTANT_BUILD_JOBS:-2}
build_limit=${MUTANT_BUILD_LIMIT:-1800}
test_limit=${MUTANT_TEST_LIMIT:-2700}
export PYTHON=${PYTHON:-$build/venv/bin/python3}
[ -x "$PYTHON" ] || PYTHON=python3

# Compile the C++ at -O0 because the build, not the test, takes most of a row's time. The test
# limit stays above the time the testbench watchdog needs at -O0, about 25 minutes for the rows that hang
# while other rows build beside them.
vflags=(--binary --timing --assert -Wno-fatal -x-initial unique -x-assign unique
  --build-jobs "$build_jobs" -O2 -CFLAGS -O0)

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

# Build the two-instance testbench from the copy in $1
build_tb() {
  local dir=$1
  sed -e "s#^rtl/#$dir/rtl/#" rtl/bry.f > "$dir/bry.f"
  timeout -k 30 "$build_limit" verilator "${vflags[@]}" -f "$dir/bry.f" -f dv/sva/bry_sva.f \
    -f dv/tb/bry_tb.f --top-module bry_tb_top -Mdir "$dir/tb" -o Vbry_tb_top > "$dir/build.log" 2>&1
}

# Tell a wall-clock limit from a failure
timed_out() {
  [ "$1" -eq 124 ] || [ "$1" -eq 137 ]
}

# Run one test against the copy in $1 and print its outcome
run_against() {
  local dir=$1 test=$2 log=$1/test.log
  local name seed settings flit_err byte_err status
  read -r name seed <<< "$test"
  case "$name" in
    *_unit)
      seed=$(awk -v n="$name" '$1 == n {print $3; exit}' dv/tests/regress.list)
      RTL_DIR=$dir/rtl timeout -k 30 "$test_limit" bash "dv/unit/${name%_unit}/run.sh" \
        "$dir/unit" "${seed:-1}" > "$log" 2>&1
      status=$?
      timed_out "$status" && { echo timeout; return; }
      grep -q "^running" "$log" || { echo "no build"; return; }
      ;;
    *)
      if [ ! -x "$dir/tb/Vbry_tb_top" ]; then
        build_tb "$dir"
        status=$?
        timed_out "$status" && { echo timeout; return; }
        [ "$status" -eq 0 ] || { echo "no build"; return; }
      fi
      settings=$(awk -v n="$name" -v s="$seed" \
        '$1 == n && (s == "" || $3 == s) {print $3, $4, $5; exit}' dv/tests/regress.list)
      read -r seed flit_err byte_err <<< "${settings:-${seed:-1} 0 0}"
      timeout -k 30 "$test_limit" bash dv/run_test.sh "$name" "$seed" "$flit_err" "$byte_err" \
        "$dir" > "$log" 2>&1
      status=$?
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
  if [ -z "$test" ] || [ "$outcome" = "line gone" ]; then
    echo "$id: $outcome"
  else
    echo "$id $test: $outcome$note"
  fi
}

# Run every test on an unmodified copy first, so that a kill is the mutant's doing
base_one() {
  local test=$1 dir=$out/base/${1// /_} outcome
  mkdir -p "$dir"
  ln -sfn "$out/base/rtl" "$dir/rtl"
  [ -d "$out/base/tb" ] && ln -sfn "$out/base/tb" "$dir/tb"
  outcome=$(run_against "$dir" "$test")
  echo "$outcome" > "$dir/outcome"
  case "$outcome" in
    survived) echo "mutants: baseline $test: pass" ;;
    killed) echo "mutants: baseline $test: fail" ;;
    *) echo "mutants: baseline $test: $outcome" ;;
  esac
}
echo "mutants: baseline on an unmodified copy"
mapfile -t tests < <(for id in "${ids[@]}"; do row "$id" | cut -f 8; done | sed '/^$/d' | sort -u)
rm -rf "$out/base"
mkdir -p "$out/base"
cp -r rtl "$out/base/rtl"
top=0
for test in "${tests[@]}"; do
  if [[ "$test" == *_unit ]]; then
    base_one "$test" &
  else
    top=1
  fi
done
if [ "$top" = 1 ]; then
  echo "mutants: building the baseline testbench"
  if ! build_tb "$out/base"; then
    tail -20 "$out/base/build.log"
    echo "mutants: the unmodified design does not build"
    wait
    exit 1
  fi
  for test in "${tests[@]}"; do
    [[ "$test" == *_unit ]] || base_one "$test" &
  done
fi
wait
base_failed=()
for test in "${tests[@]}"; do
  [ "$(cat "$out/base/${test// /_}/outcome" 2>/dev/null)" = survived ] || base_failed+=("$test")
done
if [ "${#base_failed[@]}" -gt 0 ]; then
  echo "mutants: the unmodified design fails ${base_failed[*]}, so no kill would mean anything"
  exit 1
fi

# Run the rows, up to $jobs at a time
echo "mutants: running ${#ids[@]} rows, $jobs at a time"
running=0
for id in "${ids[@]}"; do
  mutate "$id" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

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
