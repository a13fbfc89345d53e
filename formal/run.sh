#!/usr/bin/env bash
# SymbiYosys proofs

set -u

proof="${1:-}"
build="${2:-build/formal}"
formal_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
all_proofs="axi_sub_handshake axi_mgr_handshake seq_order credit_bound resp_bound"

max_jobs="${FORMAL_JOBS:-3}"

mkdir -p "$build"
build="$(cd "$build" && pwd)"
export TMPDIR=/tmp

if [[ -z "$proof" ]]; then
  proofs="$all_proofs"
else
  proofs="$proof"
fi

# Print an option of one task from a .sby file
sby_option() {
  local file="$1" task="$2" key="$3"
  awk -v task="$task" -v key="$key" '
    /^\[/ { section = $0; next }
    section == "[options]" || section == "[engines]" {
      line = $0
      if (line ~ /^[a-z_]+:/) {
        split(line, part, ":")
        if (part[1] != task) next
        sub(/^[a-z_]+: */, "", line)
      }
      if (section == "[options]") {
        split(line, word, " ")
        if (word[1] == key) { print word[2]; exit }
      } else if (key == "engine" && line != "") {
        print line; exit
      }
    }' "$file"
}

# List the tasks of a .sby file
sby_tasks() {
  awk '/^\[/ { section = $0; next } section == "[tasks]" && NF { print $1 }' "$1"
}

# Describe what a passing task shows
describe() {
  local file="$1" task="$2" seconds="$3" mode engine depth
  mode="$(sby_option "$file" "$task" mode)"
  engine="$(sby_option "$file" "$task" engine)"
  depth="$(sby_option "$file" "$task" depth)"
  case "$mode" in
    prove)
      if [[ "$engine" == abc\ pdr* ]]; then
        echo "$task: unbounded, $engine, ${seconds} s"
      else
        echo "$task: unbounded (k-induction), $engine, ${seconds} s"
      fi
      ;;
    bmc) echo "$task: bounded, depth $depth, $engine, ${seconds} s" ;;
    cover) echo "$task: every cover reached within depth $depth, $engine, ${seconds} s" ;;
    *) echo "$task: $mode, ${seconds} s" ;;
  esac
}

# Report source files that do not exist yet
missing_units() {
  local file="$1"
  awk '/^\[/ { section = $0; next } section == "[files]" && NF { print $1 }' "$file" |
    while read -r source; do
      if [[ ! -f "$formal_dir/$source" ]]; then
        basename "$source" .sv
      fi
    done | paste -sd, - | sed 's/,/, /g'
}

failed=0
for name in $proofs; do
  # Mutant equivalence runs under eqy
  case "$name" in
    m[0-9]*_eq | m[0-9]*_control)
      bash "$formal_dir/mutant_eq/run.sh" "$name" "$build" || failed=1
      continue
      ;;
  esac

  file="$formal_dir/$name.sby"
  if [[ ! -f "$file" ]]; then
    echo "$name: ERROR (no such proof)"
    failed=1
    continue
  fi

  missing="$(missing_units "$file")"
  if [[ -n "$missing" ]]; then
    echo "$name: FAIL (missing unit $missing)"
    failed=1
    continue
  fi

  # Start the tasks of the proof, at most max_jobs at a time
  echo "$name: running $(sby_tasks "$file" | paste -sd' ' -)"
  for task in $(sby_tasks "$file"); do
    workdir="$build/${name}_$task"
    while (($(jobs -rp | wc -l) >= max_jobs)); do
      wait -n
    done
    echo "$name: starting $task"
    (
      start=$SECONDS
      cd "$formal_dir" && sby -f -d "$workdir" "$file" "$task" >"$build/${name}_$task.log" 2>&1
      echo $((SECONDS - start)) >"$build/${name}_$task.seconds"
      echo "$name: $task finished after $((SECONDS - start)) s, load average $(cut -d' ' -f1 /proc/loadavg)"
    ) &
  done
  wait

  # Collect task results
  verdict="PASS"
  details=()
  for task in $(sby_tasks "$file"); do
    workdir="$build/${name}_$task"
    status="ERROR"
    if [[ -f "$workdir/status" ]]; then
      status="$(awk '{ print $1; exit }' "$workdir/status")"
    fi
    seconds="$(cat "$build/${name}_$task.seconds" 2>/dev/null || echo 0)"
    if [[ "$status" == "PASS" ]]; then
      # Read the options that the task ran with, not the .sby as it is now
      details+=("$(describe "$workdir/config.sby" "$task" "$seconds")")
    else
      verdict="FAIL"
      details+=("$task: $status, see $build/${name}_$task.log")
    fi
  done

  summary="$(printf '%s; ' "${details[@]}")"
  echo "$name: $verdict (${summary%; })"
  if [[ "$verdict" != "PASS" ]]; then
    failed=1
  fi
done

exit $failed
