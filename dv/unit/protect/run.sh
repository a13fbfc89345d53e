#!/usr/bin/env bash
# bry_protect unit test
set -u

build=$(realpath -m "${1:-build/protect}")
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl_dir=$(realpath -m "${RTL_DIR:-$root/rtl}")
venv="$build/venv"
cases="$build/cases"
seed="${2:-${SEED:-1}}"

# Limit the lint, the build and the run on their own, so that a caller needs no limit around the script.
# A build or run stopped at its limit is not a failure of the unit, and the script then exits
# with 124.
build_limit=1800
run_limit=900

rtl=(
  "$rtl_dir"/bry_pkg.sv
  "$rtl_dir"/bry_fec_pkg.sv
  "$rtl_dir"/if/bry_flit_if.sv
  "$rtl_dir"/if/bry_wire_if.sv
  "$rtl_dir"/if/bry_event_if.sv
  "$rtl_dir"/bry_crc32.sv
  "$rtl_dir"/bry_rs_parity.sv
  "$rtl_dir"/bry_rs_syndrome.sv
  "$rtl_dir"/bry_rs_locate.sv
  "$rtl_dir"/bry_protect_tx.sv
  "$rtl_dir"/bry_protect_rx_syndrome.sv
  "$rtl_dir"/bry_protect_rx_correct.sv
  "$rtl_dir"/bry_protect_rx_check.sv
  "$rtl_dir"/bry_protect_rx.sv
  "$rtl_dir"/bry_protect.sv
)

fail() {
  echo "$1"
  echo "0 passed, 1 failed"
  exit 1
}

stopped() {
  echo "$1 stopped at its limit of $2 s"
  echo "0 passed, 0 failed, 1 timed out"
  exit 124
}

timed_out() {
  [ "$1" -eq 124 ] || [ "$1" -eq 137 ]
}

cd "$root"
mkdir -p "$build"

# Use the project's Python or install the flit model's packages
python="${PYTHON:-}"
if [ -z "$python" ] || ! "$python" -c "import reedsolo, galois" 2>/dev/null; then
  python="$venv/bin/python"
  if [ ! -x "$python" ]; then
    echo "creating $venv"
    python3 -m venv "$venv" || fail "venv failed"
  fi
  "$python" -c "import reedsolo, galois" 2>/dev/null \
    || "$venv/bin/pip" install --quiet reedsolo galois || fail "pip install failed"
fi

# Check that the committed matrices match their generator
echo "checking $rtl_dir/bry_fec_pkg.sv against its generator"
python3 "$rtl_dir/gen/gen_fec_pkg.py" "$build/bry_fec_pkg.sv" > /dev/null || fail "generator failed"
cmp -s "$build/bry_fec_pkg.sv" "$rtl_dir/bry_fec_pkg.sv" || fail "bry_fec_pkg.sv is stale"

# Write the flit files
echo "writing flits with seed $seed"
"$python" dv/model/bry_fec.py "$cases" --seed "$seed" || fail "flit model failed"

# Lint the unit
echo "linting bry_protect"
status=0
timeout -k 30 "$build_limit" verilator --lint-only -Wall -Wno-UNUSEDPARAM --top-module bry_protect \
  dv/unit/protect/lint.vlt "${rtl[@]}" || status=$?
timed_out "$status" && stopped lint "$build_limit"
[ "$status" -eq 0 ] || fail "lint failed"

# Build the testbench
echo "building testbench"
timeout -k 30 "$build_limit" verilator --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
  --top-module bry_protect_tb -Mdir "$build/obj" -o Vbry_protect_tb \
  "${rtl[@]}" dv/sva/bry_protect_sva.sv dv/sva/bry_protect_rx_sva.sv dv/unit/protect/bry_protect_tb.sv \
  > "$build/build.log" 2>&1 || status=$?
timed_out "$status" && stopped build "$build_limit"
[ "$status" -eq 0 ] || { tail -30 "$build/build.log"; fail "build failed"; }

# Run
echo "running"
timeout -k 30 "$run_limit" "$build/obj/Vbry_protect_tb" +verilator+quiet "+cases=$cases" \
  > "$build/sim.log" 2>&1 &
sim=$!
tail -n +1 -f --pid=$sim "$build/sim.log" | grep -v -E '^[0-9]+ passed, [0-9]+ failed$|^- .*Verilog \$finish'
wait $sim
status=$?
timed_out "$status" && stopped simulation "$run_limit"
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log" | tail -n 1)
if [ -z "$summary" ]; then
  echo "simulation ended without a result (exit $status)"
  echo "0 passed, 1 failed"
  exit 1
fi
if [ "$status" -ne 0 ]; then
  echo "simulation exited with $status"
  echo "${summary%% failed}" | awk -F'[ ,]+' '{print $1 " passed, " $3 + 1 " failed"}'
  exit 1
fi
echo "$summary"
[[ "$summary" =~ \ 0\ failed$ ]]
