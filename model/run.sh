#!/usr/bin/env bash
# Run the Murphi models
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/model}
threads=${THREADS:-$(nproc)}
longest_limit=300
mkdir -p "$out"
fail=0

# run NAME LIMIT SOURCE DEADLOCK [SED...]: generate, compile and check one model
run() {
  local name=$1 limit=${2:-} src=${3:-} deadlock=${4:-} edit before rc start secs cpu load states
  shift $(($# < 4 ? $# : 4))

  # Refuse a model without its own time limit
  if [[ ! "$limit" =~ ^[0-9]+$ ]] || ((limit < 1 || limit > longest_limit)); then
    echo "$name: FAIL (no time limit between 1 and $longest_limit s)"
    fail=1
    return
  fi

  # Fail an option edit that matches no line, so a renamed option never
  # leaves the model at its default
  cp "$src" "$out/$name.m"
  for edit in "$@"; do
    before=$(cksum < "$out/$name.m")
    sed -i "$edit" "$out/$name.m"
    if [ "$(cksum < "$out/$name.m")" = "$before" ]; then
      echo "$name: FAIL (option edit matched nothing: $edit)"
      fail=1
      return
    fi
  done
  echo "== $name, limit $limit s"
  if ! rumur --deadlock-detection "$deadlock" --colour off --pack-state off --threads "$threads" \
      --output "$out/$name.c" "$out/$name.m"; then
    echo "$name: FAIL (rumur)"
    fail=1
    return
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "$name: FAIL (cc)"
    fail=1
    return
  fi

  # Time the verifier with all of its threads
  start=$SECONDS
  TIMEFORMAT='%U %S'
  { time timeout -k 30 "$limit" "$out/$name" > "$out/$name.log" 2>&1; } 2> "$out/$name.cpu"
  rc=$?
  secs=$((SECONDS - start))
  cpu=$(awk '{ printf "%d", $1 + $2 + 0.5 }' "$out/$name.cpu")
  load=$(cut -d' ' -f1 /proc/loadavg)
  states=$(grep -A2 'State Space Explored' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//')
  if [ "$rc" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
    echo "$name: PASS in $secs s, CPU $cpu s, load average $load, limit $limit s, $states"
  elif [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    echo "$name: FAIL (stopped at its limit of $limit s, CPU $cpu s, load average $load), see $out/$name.log"
    fail=1
  else
    echo "$name: FAIL (exit $rc after $secs s, CPU $cpu s, load average $load, limit $limit s), see $out/$name.log"
    grep -A2 'error trace for' "$out/$name.log" | tail -1
    grep 'not hit' "$out/$name.log"
    fail=1
  fi
}

link=$root/model/bry_link.m
pipe=$root/model/bry_pipe.m

# loss, NAK, SACK, holdoff, timeout and retrain with unbounded traffic
run link_loss 300 "$link" stuck

# handshake and peer reset, a few flits per session
run link_reset 300 "$link" stuck \
  's/^\(  PEER_RESET:\) [a-z]*;/\1 true;/' \
  's/^\(  SESSION_FLITS:\) [0-9]*;/\1 3;/' \
  's/^\(  NORMALIZE:\) [a-z]*;/\1 false;/'

# four entries, so that the window limit binds; safety only
run link_window 300 "$link" stuck \
  's/^\(  REPLAY_N:\) [0-9]*;/\1 4;/' \
  's/^\(  RETRAIN:\) [a-z]*;/\1 false;/' \
  's/^\(  CHECK_DRAIN:\) [a-z]*;/\1 false;/'

# replay and reorder pipelines, cycle by cycle
run pipe 300 "$pipe" off

exit $fail
