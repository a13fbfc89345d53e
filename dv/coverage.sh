#!/usr/bin/env bash
# Coverage merge and report
set -u
cd "$(dirname "$0")/.."

build=${1:-build}
only=${COVER_ONLY:-}
out=$build/coverage
list=${REGRESS_LIST:-dv/tests/regress.list}
mkdir -p "$out"

fail() {
  echo "coverage: FAIL: $1"
  exit 1
}

source dv/list_fields.sh

# Refuse a simulator built without coverage
check_sim() {
  local tb=$1
  [ -x "$tb/Vbry_tb_top" ] || fail "no simulator at $tb, run make test first"
  grep -q "^VM_COVERAGE = 1" "$tb/Vbry_tb_top_classes.mk" 2>/dev/null ||
    fail "$tb/Vbry_tb_top was built without coverage"
}

# Collect the data of every top-level test, each newer than its simulator
files=()
file_folders=()
folders=()
picked=()
missing=0
while read -r name kind seed flit_err byte_err fields; do
  case "$name" in '' | \#*) continue ;; esac
  # shellcheck disable=SC2086
  if [ -z "$byte_err" ] || ! list_fields $fields; then
    fail "unparsed line in $list: $name $kind $seed $flit_err $byte_err $fields"
  fi
  tb=$build/tb$line_config
  if [ -n "$only" ] && [[ " $only " != *" $name "* ]]; then
    continue
  fi
  picked+=("$name")
  if [ "$kind" = unit ]; then
    echo "coverage: $name builds its own testbenches without coverage, not counted"
    continue
  fi
  if [ "$kind" = check ]; then
    echo "coverage: $name checks sources and runs no simulation, not counted"
    continue
  fi
  if [[ " ${folders[*]} " != *" $tb "* ]]; then
    check_sim "$tb"
    folders+=("$tb")
  fi
  data=$tb/cases/$name.$seed/coverage.dat
  if [ ! -s "$data" ] || [ ! "$data" -nt "$tb/Vbry_tb_top" ]; then
    echo "coverage: missing or stale $data"
    missing=$((missing + 1))
    continue
  fi
  echo "coverage: $name seed $seed from $tb"
  files+=("$data")
  file_folders+=("$tb")
done < "$list"

# Every name of a partial merge must be in the list
for name in $only; do
  [[ " ${picked[*]} " == *" $name "* ]] || fail "$name is not in $list"
done
[ "$missing" -eq 0 ] || fail "$missing tests left no coverage data from the current simulator"
[ "${#files[@]}" -gt 0 ] || fail "no coverage data"

# Rename the parameter-set pages of the other simulators to the first one's, so that their
# branches merge with the same branches of the first build
reference=${files[0]}
rm -rf "$out/aligned"
mkdir -p "$out/aligned"
for index in "${!files[@]}"; do
  [ "${file_folders[$index]}" != "${file_folders[0]}" ] || continue
  aligned=$out/aligned/$index.dat
  python3 dv/coverage_report.py --align "$reference" "${files[$index]}" "$aligned" ||
    fail "cannot align ${files[$index]}"
  files[index]=$aligned
done

# Merge and report
echo "coverage: merging ${#files[@]} files from ${#folders[@]} simulators"
verilator_coverage --write "$out/merged.dat" "${files[@]}" || fail "merge failed"
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || fail "lcov export failed"
python3 dv/coverage_report.py "$out/merged.dat" "$out/merged.info" | tee "$out/report.txt"
status=${PIPESTATUS[0]}
if [ -n "$only" ]; then
  echo "coverage: partial merge of $only, not the regression's result" | tee -a "$out/report.txt"
fi
[ "$status" -eq 0 ] || fail "see $out/report.txt"
if [ -n "$only" ]; then
  echo "coverage: partial pass, not the regression's result"
else
  echo "coverage: pass"
fi
