#!/usr/bin/env bash
# Mutant equivalence proofs

set -u

proof="${1:-}"
build="${2:-build/formal}"
eq_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "$eq_dir/../.." && pwd)"
limit="${EQY_LIMIT:-1800}"
jobs="${EQY_JOBS:-2}"

export TMPDIR=/tmp

fail() {
  echo "$proof: FAIL ($1)"
  exit 1
}

# Pick the row and the verdict it needs
case "$proof" in
  m[0-9]*_eq)
    id="M${proof%%_*}"
    id="M${id#Mm}"
    table="$root/dv/mutants/mutants.tsv"
    expect=PASS
    ;;
  m[0-9]*_control)
    id="C${proof%%_*}"
    id="C${id#Cm}"
    table="$eq_dir/controls.tsv"
    expect=FAIL
    ;;
  *)
    echo "usage: run.sh m<NN>_eq|m<NN>_control [build]"
    exit 1
    ;;
esac
config="$eq_dir/${proof%_*}_eq.eqy"
[[ -f "$config" ]] || fail "no eqy file $config"
for tool in eqy sby yosys; do
  command -v "$tool" > /dev/null || fail "$tool is not installed"
done

IFS=$'\t' read -r row_id _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ "${row_id:-}" == "$id" ]] || fail "no row $id in $table"

# Copy the row's file and apply the new text, keeping the indentation
mkdir -p "$build"
work="$(cd "$build" && pwd)/$proof"
rm -rf "$work"
mkdir -p "$work/gate"
ln -s "$root/rtl" "$work/rtl"
ln -s "$root/syn" "$work/syn"
gate="$work/gate/$(basename "$file")"
current="$(sed -n "${line}p" "$root/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')"
[[ "$current" == "$old" ]] || fail "$file line $line reads '$current', not '$old'"
NEW="$new" awk -v n="$line" 'NR == n {match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]} {print}' \
  "$root/$file" > "$gate"
changed="$(diff "$root/$file" "$gate" | grep -c '^[<>]')"
[[ "$changed" -eq 2 ]] || fail "the copy differs from $file in $changed lines, not one"
echo "$proof: $id applied to a copy of $file line $line: '$old' -> '$new'"

# Run eqy
echo "$proof: running eqy, $jobs jobs, limit $limit s"
start=$SECONDS
(cd "$work" && timeout -k 30 "$limit" eqy -f -j "$jobs" -d eqy "$config" > eqy.log 2>&1)
code=$?
seconds=$((SECONDS - start))
status=
for name in PASS FAIL UNKNOWN ERROR TIMEOUT; do
  [[ -f "$work/eqy/$name" ]] && status=$name
done
if [[ "$code" -eq 124 || "$code" -eq 137 ]]; then
  status=TIMEOUT
fi
status="${status:-ERROR}"

# Count partitions and the induction depth that closed each one
partitions="$(grep -cs . "$work/eqy/partition.list")"
partitions="${partitions:-0}"
proved="$(grep -cs 'Successfully proved equivalence of partition' "$work/eqy/logfile.txt")"
proved="${proved:-0}"
by_depth="$(awk '/^\[strategy/ { name = $2; sub(/\]$/, "", name) } $1 == "depth" { print name, $2 }' "$config" |
  while read -r strategy depth; do
    count="$(cat "$work"/eqy/strategies/*/"$strategy"/status 2> /dev/null | grep -cx PASS)"
    echo "$count at depth $depth"
  done | paste -sd, - | sed 's/,/, /g')"
echo "$proof: eqy $status after $seconds s, $proved of $partitions partitions proved ($by_depth)"

# List the partitions left unproved and their counterexamples
traces=0
while read -r line; do
  partition="${line##* }"
  echo "  $line"
  while read -r trace; do
    echo "    trace $trace"
    traces=$((traces + 1))
  done < <(find "$work/eqy/strategies/$partition" -name trace.vcd 2> /dev/null)
done < <(grep -so 'Failed to prove equivalence of partition .*' "$work/eqy/logfile.txt" | sort -u)

# A pass needs every partition proved, and a control needs a counterexample, not an open proof
[[ "$status" == PASS && ("$partitions" -eq 0 || "$proved" -ne "$partitions") ]] && status=ERROR
[[ "$status" == FAIL && "$traces" -eq 0 ]] && status=UNDECIDED

case "$expect:$status" in
  PASS:PASS)
    echo "$proof: PASS ($id equivalent, k-induction, $partitions partitions: $by_depth, $seconds s)"
    ;;
  FAIL:FAIL)
    echo "$proof: PASS (control $id found not equivalent, $seconds s)"
    ;;
  *)
    echo "$proof: FAIL (expected eqy $expect, got $status, see $work/eqy.log)"
    exit 1
    ;;
esac
