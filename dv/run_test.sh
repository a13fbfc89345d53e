#!/bin/sh
# Run one top-level test
#
# Usage: dv/run_test.sh TEST SEED FLIT_ERR BYTE_ERR BUILD [CASE]

set -u

if [ $# -lt 5 ]; then
    echo "usage: $0 TEST SEED FLIT_ERR BYTE_ERR BUILD [CASE]" >&2
    exit 2
fi
test_name=$1
seed=$2
flit_err=$3
byte_err=$4
build=$5
root=$(cd "$(dirname "$0")/.." && pwd)

# The simulator sits in the build folder or in its tb folder
tb_dir=$build
if [ ! -x "$tb_dir/Vbry_tb_top" ] && [ -x "$build/tb/Vbry_tb_top" ]; then
    tb_dir=$build/tb
fi
sim=$tb_dir/Vbry_tb_top
case_dir=${6:-$tb_dir/cases/$test_name.$seed}

# Write the case folder
echo "run_test: $test_name seed $seed FLIT_ERR $flit_err BYTE_ERR $byte_err"
mkdir -p "$case_dir"
if ! "${PYTHON:-python3}" "$root/dv/model/bry_model.py" --test "$test_name" --seed "$seed" --out "$case_dir"; then
    echo "FAIL $test_name: model did not write the case"
    exit 1
fi

# Dump flits for the FEC and CRC check when FLIT_DUMP gives a count
dump_arg=
if [ -n "${FLIT_DUMP:-}" ]; then
    dump_arg=+FLIT_DUMP=$FLIT_DUMP
    rm -f "$case_dir"/flits_*.txt
fi

# replay_storm is compared with rd_stream at the same seed without errors
if [ "$test_name" = replay_storm ] && [ -z "${REF_RATE:-}" ]; then
    echo "run_test: error-free reference run of rd_stream seed $seed"
    mkdir -p "$tb_dir/cases"
    if ! "$0" rd_stream "$seed" 0 0 "$build" > "$tb_dir/cases/rd_stream.$seed.ref.log" 2>&1; then
        echo "FAIL $test_name: the error-free reference run failed, see $tb_dir/cases/rd_stream.$seed.ref.log"
        exit 1
    fi
    REF_RATE=$(sed -n 's/^MEASURE rd_stream: .* cycles \([0-9.]*\),.*/\1/p' \
        "$tb_dir/cases/rd_stream.$seed.ref.log")
    echo "run_test: error-free figure ${REF_RATE:-missing}"
fi
ref_arg=
if [ -n "${REF_RATE:-}" ]; then
    ref_arg=+REF_RATE=$REF_RATE
fi

# Run the simulator from random initial state
if [ ! -x "$sim" ]; then
    echo "FAIL $test_name: no simulator at $sim"
    exit 1
fi
log=$case_dir/sim.log
status=$case_dir/sim.status
rm -f "$case_dir/coverage.dat" "$status"
{
    "$sim" +TEST="$test_name" +SEED="$seed" +FLIT_ERR="$flit_err" +BYTE_ERR="$byte_err" \
        +CASE="$case_dir" $dump_arg $ref_arg ${SIM_ARGS:-} +verilator+rand+reset+2 +verilator+seed+"$seed" \
        +verilator+coverage+file+"$case_dir/coverage.dat" 2>&1
    echo $? > "$status"
} | tee "$log"

# Check the dumped flits with the FEC and CRC reference
if [ -n "$dump_arg" ]; then
    fec_python=${PYTHON:-$tb_dir/venv/bin/python}
    if ! "$fec_python" -c "import reedsolo, galois" 2>/dev/null; then
        fec_python=$tb_dir/venv/bin/python
        echo "run_test: installing reedsolo and galois into $tb_dir/venv"
        python3 -m venv "$tb_dir/venv" && "$fec_python" -m pip install -q reedsolo galois
    fi
    for dump in "$case_dir"/flits_ab.txt "$case_dir"/flits_ba.txt; do
        if ! "$fec_python" "$root/dv/model/bry_model.py" --check-flits "$dump"; then
            echo "FAIL $test_name: flit check of $dump"
            exit 1
        fi
    done
fi

# Pass only on the pass line of a clean exit with no assertion failure or simulator error.
# With a raised +verilator+error+limit an assertion failure does not stop the run, so the log
# is searched for it as well as the verdict.
failures=$(grep -c "Assertion failed" "$log")
errors=$(grep -E "%Error|%Fatal" "$log" | grep -c -v "Assertion failed")
exit_code=$(cat "$status" 2>/dev/null || echo missing)
if [ "$failures" -ne 0 ] || [ "$errors" -ne 0 ]; then
    echo "FAIL $test_name: $failures assertion failures and $errors simulator error lines in $log"
    exit 1
fi
if [ "$exit_code" != 0 ]; then
    echo "FAIL $test_name: simulator exit code $exit_code"
    exit 1
fi
if grep -q "^FAIL" "$log"; then
    exit 1
fi
if grep -q "^PASS $test_name\$" "$log"; then
    exit 0
fi
echo "FAIL $test_name: simulator stopped without a verdict, see $log"
exit 1
