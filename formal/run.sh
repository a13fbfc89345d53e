#!/usr/bin/env bash
# SymbiYosys proofs

set -u

selection="${1:-}"
build="${2:-build/formal}"
formal_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "$formal_dir/.." && pwd)"
all_proofs="axi_sub_handshake axi_mgr_handshake seq_order credit_bound resp_bound"

max_jobs="${FORMAL_JOBS:-3}"
longest_limit=1800

mkdir -p "$build"
build="$(cd "$build" && pwd)"
export TMPDIR=/tmp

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
  local file="$1" task="$2" time="$3" full_depth="$4" mode engine depth
  mode="$(sby_option "$file" "$task" mode)"
  engine="$(sby_option "$file" "$task" engine)"
  depth="$(sby_option "$file" "$task" depth)"
  if [[ -n "$full_depth" ]]; then
    depth="$depth ($full_depth in the full proof)"
  fi
  case "$mode" in
    prove)
      if [[ "$engine" == abc\ pdr* ]]; then
        echo "$task: unbounded, $engine, $time"
      else
        echo "$task: unbounded (k-induction), $engine, $time"
      fi
      ;;
    bmc) echo "$task: bounded, depth $depth, $engine, $time" ;;
    cover) echo "$task: every cover reached within depth $depth, $engine, $time" ;;
    *) echo "$task: $mode, $time" ;;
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

# Report the programs that the tasks of a proof call and that are not installed
missing_tools() {
  local file="$1" task engine word solver
  {
    echo sby
    echo yosys
    for task in $(sby_tasks "$file"); do
      engine="$(sby_option "$file" "$task" engine)"
      read -r -a word <<<"$engine"
      case "${word[0]:-}" in
        abc) echo yosys-abc ;;
        btor) echo btormc ;;
        smtbmc)
          echo yosys-smtbmc
          solver=yices
          for item in "${word[@]:1}"; do
            if [[ "$item" != -* ]]; then
              solver="$item"
              break
            fi
          done
          case "$solver" in
            yices) echo yices-smt2 ;;
            *) echo "$solver" ;;
          esac
          ;;
        *) echo "unknown-engine-${word[0]:-none}" ;;
      esac
    done
  } | sort -u | while read -r tool; do
    if ! command -v "$tool" >/dev/null 2>&1; then
      echo "$tool"
    fi
  done | paste -sd, - | sed 's/,/, /g'
}

# Read the proofs to run from a list file. A line names a proof, optionally
# followed by TASK=DEPTH for a bounded task that runs shallower than in its
# .sby file. A line "skip NAME REASON" leaves a proof out and says why.
declare -A lowered_depth
declare -A skip_reason
skipped=()
proofs=()
list_error=0
read_list() {
  local list="$1" line name item task depth
  local -a word
  while IFS= read -r line || [[ -n "$line" ]]; do
    line="${line%%#*}"
    read -r -a word <<<"$line"
    [[ ${#word[@]} -eq 0 ]] && continue
    if [[ "${word[0]}" == skip ]]; then
      name="${word[1]:-}"
      if [[ -z "$name" || ${#word[@]} -lt 3 ]]; then
        echo "$list: a skip line needs a proof and a reason: $line"
        list_error=1
        continue
      fi
      skip_reason[$name]="${word[*]:2}"
      skipped+=("$name")
      continue
    fi
    name="${word[0]}"
    proofs+=("$name")
    for item in "${word[@]:1}"; do
      if [[ ! "$item" =~ ^([a-z_0-9]+)=([0-9]+)$ ]]; then
        echo "$list: cannot read '$item' in the line of $name"
        list_error=1
        continue
      fi
      task="${BASH_REMATCH[1]}"
      depth="${BASH_REMATCH[2]}"
      lowered_depth[$name $task]="$depth"
    done
  done <"$list"

  # Check that every proof is either run or left out with its reason
  for name in $all_proofs; do
    if [[ " ${proofs[*]} " == *" $name "* ]]; then
      if [[ -n "${skip_reason[$name]:-}" ]]; then
        echo "$list: $name is both run and left out"
        list_error=1
      fi
    elif [[ -z "${skip_reason[$name]:-}" ]]; then
      echo "$list: $name is neither run nor left out"
      list_error=1
    fi
  done
}

# Write a copy of a .sby file with the lowered depths of the list. Only the
# depth of a bounded task may change, and only downwards.
lower_depths() {
  local name="$1" file="$2" copy="$3" key task depth full mode status=0
  cp "$file" "$copy"
  for key in "${!lowered_depth[@]}"; do
    [[ "${key%% *}" == "$name" ]] || continue
    task="${key#* }"
    depth="${lowered_depth[$key]}"
    mode="$(sby_option "$file" "$task" mode)"
    full="$(sby_option "$file" "$task" depth)"
    if [[ "$mode" != bmc || -z "$full" ]]; then
      echo "$name: $task is not a bounded task with a depth, so its depth cannot be lowered"
      status=1
      continue
    fi
    if ((depth >= full)); then
      echo "$name: depth $depth of $task is not below its depth $full"
      status=1
      continue
    fi
    awk -v task="$task" -v depth="$depth" '
      /^\[/ { section = $0 }
      section == "[options]" && $1 == task ":" && $2 == "depth" { $0 = task ": depth " depth }
      { print }' "$copy" >"$copy.new" && mv "$copy.new" "$copy"
    if [[ "$(sby_option "$copy" "$task" depth)" != "$depth" ]]; then
      echo "$name: could not set the depth of $task to $depth"
      status=1
    fi
  done
  return $status
}

# Pick the proofs
list=""
if [[ -z "$selection" ]]; then
  read -r -a proofs <<<"$all_proofs"
elif [[ "$selection" == *.list ]]; then
  list="$selection"
  [[ -f "$list" ]] || list="$root/$selection"
  if [[ ! -f "$list" ]]; then
    echo "formal: ERROR (no list $selection)"
    exit 1
  fi
  read_list "$list"
  if ((list_error)); then
    echo "formal: FAIL (list $selection not read, no proof run)"
    exit 1
  fi
  for name in "${skipped[@]}"; do
    echo "$name: not run (${skip_reason[$name]})"
  done
else
  read -r -a proofs <<<"$selection"
fi

# Join the shared job pool, if there is one, so that each task holds a slot
in_pool=0
if [[ -n "${BRY_POOL:-}" && -p "${BRY_POOL}" ]]; then
  source "$root/dv/job_pool.sh"
  pool_open 1
  in_pool=1
fi

failed=0
queue=()
declare -A proof_file
for name in "${proofs[@]}"; do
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

  missing="$(missing_tools "$file")"
  if [[ -n "$missing" ]]; then
    echo "$name: FAIL (missing tool $missing)"
    failed=1
    continue
  fi

  # Run a list's lowered depths from a copy in the build folder
  copy="$build/$name.sby"
  if ! lower_depths "$name" "$file" "$copy"; then
    echo "$name: FAIL (depths of the list not applied)"
    failed=1
    continue
  fi
  # Check that every task has its own time limit within the longest allowed
  bad_limit=""
  for task in $(sby_tasks "$copy"); do
    limit="$(sby_option "$copy" "$task" timeout)"
    if [[ ! "$limit" =~ ^[0-9]+$ ]] || ((limit < 1 || limit > longest_limit)); then
      bad_limit+=" $task"
    fi
  done
  if [[ -n "$bad_limit" ]]; then
    echo "$name: FAIL (no time limit between 1 and $longest_limit s for${bad_limit})"
    failed=1
    continue
  fi
  proof_file[$name]="$copy"

  echo "$name: tasks $(sby_tasks "$copy" | paste -sd' ' -)"
  for task in $(sby_tasks "$copy"); do
    queue+=("$name $task")
  done
done

# Run the tasks of every proof, at most max_jobs at a time
for entry in "${queue[@]}"; do
  read -r name task <<<"$entry"
  workdir="$build/${name}_$task"
  rm -rf "$workdir" "$workdir.seconds" "$workdir.cpu"
  while (($(jobs -rp | wc -l) >= max_jobs)); do
    wait -n
  done
  (
    trap - EXIT
    ((in_pool)) && pool_take 1
    limit="$(sby_option "${proof_file[$name]}" "$task" timeout)"
    echo "$name: starting $task, limit $limit s"
    cd "$formal_dir" || exit 1
    start=$SECONDS

    # Time sby with every program it starts, solvers included
    TIMEFORMAT='%U %S'
    { time sby -f -d "$workdir" "${proof_file[$name]}" "$task" >"$workdir.log" 2>&1; } 2>"$workdir.cpu.raw"
    echo $((SECONDS - start)) >"$workdir.seconds"
    awk '{ printf "%d\n", $1 + $2 + 0.5 }' "$workdir.cpu.raw" >"$workdir.cpu"
    rm -f "$workdir.cpu.raw"
    echo "$name: $task finished after $((SECONDS - start)) s, CPU $(cat "$workdir.cpu") s, load average $(cut -d' ' -f1 /proc/loadavg)"
    ((in_pool)) && pool_give 1
  ) &
done
wait

# Collect task results
longest=0
longest_task=""
for name in "${proofs[@]}"; do
  [[ -n "${proof_file[$name]:-}" ]] || continue
  verdict="PASS"
  details=()
  for task in $(sby_tasks "${proof_file[$name]}"); do
    workdir="$build/${name}_$task"
    status="ERROR"
    if [[ -f "$workdir/status" ]]; then
      status="$(awk '{ print $1; exit }' "$workdir/status")"
    fi
    seconds="$(cat "$workdir.seconds" 2>/dev/null || echo 0)"
    cpu="$(cat "$workdir.cpu" 2>/dev/null || echo unknown)"
    limit="$(sby_option "${proof_file[$name]}" "$task" timeout)"
    if ((seconds > longest)); then
      longest=$seconds
      longest_task="$name $task, limit $limit s"
    fi
    if [[ "$status" == "PASS" ]]; then
      # Read the options that the task ran with, not the .sby as it is now
      full_depth=""
      if [[ -n "${lowered_depth[$name $task]:-}" ]]; then
        full_depth="$(sby_option "$formal_dir/$name.sby" "$task" depth)"
      fi
      details+=("$(describe "$workdir/config.sby" "$task" "$seconds s, CPU $cpu s" "$full_depth")")
    else
      verdict="FAIL"
      details+=("$task: $status after $seconds s, CPU $cpu s, limit $limit s, see $workdir.log")
    fi
  done

  summary="$(printf '%s; ' "${details[@]}")"
  echo "$name: $verdict (${summary%; })"
  if [[ "$verdict" != "PASS" ]]; then
    failed=1
  fi
done

if [[ -n "$longest_task" ]]; then
  echo "formal: longest task $longest s ($longest_task)"
fi
exit $failed
