#!/usr/bin/env bash
# Build and run the slot packer unit testbench
set -euo pipefail

build=${1:-build/pack}
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=$(realpath -m "${RTL_DIR:-$root/rtl}")
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Limit the build and each run on their own, so that a caller needs no limit around the script.
# A build or run stopped at its limit is not a failure of the unit, and the script then exits
# with 124 unless another run failed.
build_limit=1800
run_limit=900

echo "building in $build"
status=0
timeout -k 30 "$build_limit" verilator --binary --timing --assert --timescale 1ns/1ps -j 4 -Wall -Wno-UNUSEDPARAM \
  -x-initial unique -x-assign unique \
  --top-module bry_pack_tb -Mdir "$build/obj" -o bry_pack_tb \
  -CFLAGS -O1 "$root/dv/unit/pack/lint.vlt" \
  "$rtl/bry_pkg.sv" "$rtl"/if/*.sv "$rtl/bry_pack_pkg.sv" "$rtl/bry_pack_select.sv" \
  "$rtl/bry_pack_slice.sv" "$rtl/bry_pack.sv" \
  "$root/dv/sva/bry_pack_sva.sv" "$root/dv/unit/pack/bry_pack_tb.sv" \
  >"$build/build.log" 2>&1 || status=$?
if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  echo "build stopped at its limit of $build_limit s"
  exit 124
fi
[ "$status" -eq 0 ] || { tail -30 "$build/build.log"; exit 1; }

passed=0
failed=0
timed_out=0
run() {
  local test=$1 seed=$2 cycles=$3 status=0
  echo "running $test seed $seed"
  timeout -k 30 "$run_limit" "$build/obj/bry_pack_tb" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +test="$test" +seed="$seed" +cycles="$cycles" >"$build/$test.$seed.log" 2>&1 || status=$?
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    timed_out=$((timed_out + 1))
    echo "  stopped at its limit of $run_limit s"
    return
  fi
  if [ "$status" -eq 0 ] && grep -q "^PASS" "$build/$test.$seed.log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  grep -E "^(PASS|FAIL|window|R:|dense:|mix:|link|messages|peak|flits)|ERROR|Assertion|%Error" \
    "$build/$test.$seed.log" | head -20
}

run rstream 3 6000
run dense 5 6000
run mix 7 6000
run mix 8 6000
run mix 9 6000
run wstrobe 11 20000
run random 1 20000
run random 2 20000
run random 13 20000
run starve 17 20000
run clear 19 20000
run clear 23 20000

if [ "$timed_out" -gt 0 ]; then
  echo "$passed passed, $failed failed, $timed_out timed out"
else
  echo "$passed passed, $failed failed"
fi
[ "$failed" -eq 0 ] || exit 1
[ "$timed_out" -eq 0 ] || exit 124
