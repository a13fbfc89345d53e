#!/usr/bin/env bash
# Coverage merge and report
set -u
cd "$(dirname "$0")/.."

build=${1:-build}
tb=$build/tb
sim=$tb/Vbry_tb_top
out=$build/coverage
list=dv/tests/regress.list
mkdir -p "$out"

fail() {
  echo "coverage: FAIL: $1"
  exit 1
}

# Refuse a simulator built without coverage
[ -x "$sim" ] || fail "no simulator at $sim, run make test first"
grep -q "^VM_COVERAGE = 1" "$tb/Vbry_tb_top_classes.mk" 2>/dev/null ||
  fail "$sim was built without coverage"

# Collect the data of every top-level test, each newer than the simulator
files=()
missing=0
while read -r name kind seed _; do
  case "$name" in '' | \#*) continue ;; esac
  if [ "$kind" = unit ]; then
    echo "coverage: $name builds its own testbench without coverage, not counted"
    continue
  fi
  data=$tb/cases/$name.$seed/coverage.dat
  if [ ! -s "$data" ] || [ ! "$data" -nt "$sim" ]; then
    echo "coverage: missing or stale $data"
    missing=$((missing + 1))
    continue
  fi
  echo "coverage: $name seed $seed"
  files+=("$data")
done < "$list"
[ "$missing" -eq 0 ] || fail "$missing tests left no coverage data from the current simulator"
[ "${#files[@]}" -gt 0 ] || fail "no coverage data"

# Merge and report
echo "coverage: merging ${#files[@]} files"
verilator_coverage --write "$out/merged.dat" "${files[@]}" || fail "merge failed"
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || fail "lcov export failed"
python3 dv/coverage_report.py "$out/merged.dat" "$out/merged.info" | tee "$out/report.txt"
status=${PIPESTATUS[0]}
[ "$status" -eq 0 ] || fail "see $out/report.txt"
echo "coverage: pass"
