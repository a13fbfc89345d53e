#!/bin/sh
# Run the Murphi models
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/model}
threads=${THREADS:-$(nproc)}
limit=${LIMIT:-300}
mkdir -p "$out"
fail=0

# run NAME SOURCE DEADLOCK [SED...]: generate, compile and check one model
run() {
  name=$1
  src=$2
  deadlock=$3
  shift 3
  cp "$src" "$out/$name.m"
  for edit in "$@"; do
    sed -i "$edit" "$out/$name.m"
  done
  echo "== $name"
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
  start=$(date +%s)
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1
  rc=$?
  secs=$(($(date +%s) - start))
  states=$(grep -A2 'State Space Explored' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//')
  if [ "$rc" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
    echo "$name: PASS in ${secs} s, $states"
  else
    echo "$name: FAIL (exit $rc after ${secs} s), see $out/$name.log"
    grep -A2 'error trace for' "$out/$name.log" | tail -1
    grep 'not hit' "$out/$name.log"
    fail=1
  fi
}

link=$root/model/bry_link.m
pipe=$root/model/bry_pipe.m

# loss, NAK, SACK, holdoff, timeout and retrain with unbounded traffic
run link_loss "$link" stuck

# handshake and peer reset, a few flits per session
run link_reset "$link" stuck \
  's/^\(  PEER_RESET:\) [a-z]*;/\1 true;/' \
  's/^\(  SESSION_FLITS:\) [0-9]*;/\1 3;/' \
  's/^\(  NORMALIZE:\) [a-z]*;/\1 false;/'

# four entries, so that the window limit binds; safety only
run link_window "$link" stuck \
  's/^\(  REPLAY_N:\) [0-9]*;/\1 4;/' \
  's/^\(  RETRAIN:\) [a-z]*;/\1 false;/' \
  's/^\(  CHECK_DRAIN:\) [a-z]*;/\1 false;/'

# replay and reorder pipelines, cycle by cycle
run pipe "$pipe" off

exit $fail
