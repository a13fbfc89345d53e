#!/usr/bin/env bash
# Build and run the receive sequencing unit testbench
set -u

build=$(realpath -m "${1:-build/unit/reorder}")
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=$(realpath -m "${RTL_DIR:-$root/rtl}")
cd "$root"

fail() {
  echo "$1"
  echo "0 passed, 1 failed"
  exit 1
}

timed_out() {
  [ "$1" -eq 124 ] || [ "$1" -eq 137 ]
}

# Refuse to pass without the unit
if [ ! -f "$rtl/bry_reorder.sv" ]; then
  fail "error: $rtl/bry_reorder.sv does not exist, so bry_reorder has not been tested"
fi

sources=("$rtl/bry_pkg.sv" "$rtl"/if/*.sv "$rtl"/prim/*.sv "$rtl"/bry_reorder*.sv)
[ -f dv/sva/bry_reorder_sva.sv ] && sources+=(dv/sva/bry_reorder_sva.sv)
sources+=(dv/unit/reorder/bry_reorder_tb.sv)

mkdir -p "$build/logs"

# Build one testbench per size. The C++ is compiled without optimization because each
# run takes seconds and an optimized build of the 1,024-bit rows takes minutes.
# The 256-deep build sends within the product's window of 256 flits.
sizes=("full 10 128 0" "deep 10 256 256" "seq4 4 4 0" "seq5 5 4 0" "seq4d2 4 2 0")

# Share the regression's job pool, or make one of UNIT_JOBS slots
source dv/job_pool.sh
pool_open "${UNIT_JOBS:-4}"

# Limit each build and run from the time it holds its slot, so that the wait for slots does not
# count and a caller needs no limit around the script. A build or run stopped at its limit is not
# a failure of the unit, and the script then exits with 124 unless another run failed.
build_limit=1800
run_limit=900

# Build the sizes side by side
build_one() {
  local name=$1 seq_w=$2 depth=$3 window=$4
  timeout -k 30 "$build_limit" verilator --binary --timing --assert -Wno-fatal -x-initial unique \
    -x-assign unique --build-jobs 1 -CFLAGS -O0 --top-module bry_reorder_tb \
    -GSeqW="$seq_w" -GReorderDepth="$depth" -GSendWindow="$window" \
    -Mdir "$build/$name" -o Vbry_reorder_tb \
    "${sources[@]}" > "$build/$name.build.log" 2>&1
}

pids=()
for size in "${sizes[@]}"; do
  read -r name seq_w depth window <<< "$size"
  pool_run 1 build_one "$name" "$seq_w" "$depth" "$window"
  pids+=("$!")
  echo "building $name: SeqW $seq_w, ReorderDepth $depth"
done
build_failed=()
build_stopped=()
for index in "${!sizes[@]}"; do
  read -r name _ <<< "${sizes[$index]}"
  status=0
  wait "${pids[$index]}" || status=$?
  if timed_out "$status"; then
    build_stopped+=("$name")
  elif [ "$status" -ne 0 ]; then
    build_failed+=("$name")
  fi
done
for name in "${build_failed[@]}"; do
  tail -30 "$build/$name.build.log"
done
[ "${#build_failed[@]}" -eq 0 ] || fail "build of ${build_failed[*]} failed"
if [ "${#build_stopped[@]}" -gt 0 ]; then
  echo "build of ${build_stopped[*]} stopped at its limit of $build_limit s"
  echo "0 passed, 0 failed, 1 timed out"
  exit 124
fi

passed=0
failed=0
stopped=0
failures=()
runs=()

# Queue one run
run() {
  runs+=("$*")
}

# Run one queued entry into its log and keep its exit status
run_one() {
  local size=$1 test=$2 seed=$3
  shift 3
  local log="$build/logs/${size}_${test}_${seed}.log"
  timeout -k 30 "$run_limit" "$build/$size/Vbry_reorder_tb" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +test="$test" +seed="$seed" "$@" > "$log" 2>&1
  echo "$?" > "$log.status"
}

# Print one finished entry and count it
report() {
  local size=$1 test=$2 seed=$3
  local log="$build/logs/${size}_${test}_${seed}.log"
  local status
  status=$(cat "$log.status" 2> /dev/null || echo missing)
  echo "running $test seed $seed at size $size"
  grep -E "^(ERROR|state:|rate:|random: done|checked:|model:|clear:|reset:|%Error)" "$log" \
    | head -n 40 | sed 's/^/  /'
  if [ "$status" = 124 ] || [ "$status" = 137 ]; then
    stopped=$((stopped + 1))
    echo "  stopped at its limit of $run_limit s (log $log)"
  elif [ "$status" = 0 ] && grep -q "^PASS" "$log"; then
    passed=$((passed + 1))
    echo "  pass"
  else
    failed=$((failed + 1))
    failures+=("$size/$test/$seed")
    echo "  FAIL (exit $status, log $log)"
  fi
}

# Default sizes
run full single 1
run full range 1
run full wrap 1
run full dup 1
run full ahead 1
run full tail 1
run full fullrate 1
run full handshake 1
run full badhdr 1
run full clear 3
run full reset 5
for seed in 1 2 3; do run full random "$seed"; done
for seed in 4 5; do run full storm "$seed"; done
run full backtoback 6
for seed in 7 8 9; do run full chaos "$seed"; done
run full fillbehind 1
run full lagnak 1
run full backlog 1

# Depth 256, with a flit 200 ahead held
run deep far 1
run deep single 1
run deep range 1
run deep wrap 1
run deep fillbehind 1
run deep backlog 1
run deep clear 3
for seed in 21 22; do run deep random "$seed"; done
run deep storm 23
run deep chaos 24

# Small sizes, where wrap and the drop-ahead rule come quickly
for size in seq4 seq5; do
  run "$size" single 1
  run "$size" range 1
  run "$size" wrap 1
  run "$size" dup 1
  run "$size" ahead 1
  run "$size" tail 1
  run "$size" fullrate 1
  run "$size" handshake 1
  run "$size" clear 3
  run "$size" reset 5
  run "$size" badhdr 1
  for seed in 11 12 13; do run "$size" random "$seed"; done
  for seed in 14 15; do run "$size" storm "$seed"; done
  run "$size" backtoback 16
  for seed in 17 18 19 20; do run "$size" chaos "$seed"; done
  run "$size" fillbehind 1
  run "$size" backlog 1
done

# Depth 2, the formal harness's drop-path size. The directed tests whose hand-worked values
# assume four or more held flits (single, range, wrap, dup, tail, fillbehind) are not run here.
run seq4d2 ahead 1
run seq4d2 fullrate 1
run seq4d2 handshake 1
run seq4d2 badhdr 1
run seq4d2 clear 3
run seq4d2 reset 5
run seq4d2 backlog 1
for seed in 31 32 33; do run seq4d2 random "$seed"; done
for seed in 34 35; do run seq4d2 storm "$seed"; done
run seq4d2 backtoback 36
for seed in 37 38 39; do run seq4d2 chaos "$seed"; done

# Run the queue in the job pool, and report in queue order
rm -f "$build"/logs/*.status
for entry in "${runs[@]}"; do
  pool_run 1 run_one $entry
done
wait
for entry in "${runs[@]}"; do
  report $entry
done

[ "$failed" -eq 0 ] || echo "failed: ${failures[*]}"
if [ "$stopped" -gt 0 ]; then
  echo "$passed passed, $failed failed, $stopped timed out"
else
  echo "$passed passed, $failed failed"
fi
[ "$failed" -eq 0 ] || exit 1
[ "$stopped" -eq 0 ] || exit 124
