#!/usr/bin/env bash
# Build and run the slot packer unit testbench
set -euo pipefail

build=${1:-build/pack}
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=$(realpath -m "${RTL_DIR:-$root/rtl}")
mkdir -p "$build"
build=$(cd "$build" && pwd)

echo "building in $build"
verilator --binary --timing --assert --timescale 1ns/1ps -j 4 -Wall -Wno-UNUSEDPARAM \
  -x-initial unique -x-assign unique \
  --top-module bry_pack_tb -Mdir "$build/obj" -o bry_pack_tb \
  -CFLAGS -O1 "$root/dv/unit/pack/lint.vlt" \
  "$rtl/bry_pkg.sv" "$rtl"/if/*.sv "$rtl/bry_pack.sv" \
  "$root/dv/sva/bry_pack_sva.sv" "$root/dv/unit/pack/bry_pack_tb.sv" \
  >"$build/build.log" 2>&1 || { tail -30 "$build/build.log"; exit 1; }

passed=0
failed=0
run() {
  local test=$1 seed=$2 cycles=$3
  echo "running $test seed $seed"
  if "$build/obj/bry_pack_tb" +verilator+seed+"$seed" +verilator+rand+reset+2 +test="$test" +seed="$seed" \
    +cycles="$cycles" >"$build/$test.$seed.log" 2>&1 &&
    grep -q "^PASS" "$build/$test.$seed.log"; then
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

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
