# Shared job pool

# The pool is a named pipe that holds one byte for each free job slot. A
# simulation holds one slot and a build one slot per compile job. A script
# started with BRY_POOL set was given one slot by its caller. It hands that
# slot back while its own jobs run and takes one again before it returns,
# so that a script waiting for its jobs never holds a slot they need.

# Join the pool in BRY_POOL, or make one of $1 slots, and close it on exit
pool_open() {
  local size=$1
  if [ -n "${BRY_POOL:-}" ] && [ -p "$BRY_POOL" ]; then
    exec {pool_fd}<> "$BRY_POOL"
    pool_dir=
    pool_give 1
  else
    pool_dir=$(mktemp -d /tmp/bry_pool.XXXXXX)
    mkfifo "$pool_dir/pool"
    export BRY_POOL=$pool_dir/pool
    export BRY_POOL_SIZE=$size
    exec {pool_fd}<> "$BRY_POOL"
    pool_give "$size"
  fi
  trap pool_close EXIT
}

# Take back the caller's slot, or remove the pool that this script made
pool_close() {
  if [ -n "$pool_dir" ]; then
    rm -rf "$pool_dir"
  else
    pool_take 1
  fi
}

# Take $1 slots, at most the whole pool. Several are taken under a lock, so
# that two builds cannot each hold part of what they need while waiting for
# the rest.
pool_take() {
  local count=${1:-1} lock_fd= slot
  [ "$count" -le "${BRY_POOL_SIZE:-$count}" ] || count=$BRY_POOL_SIZE
  if [ "$count" -gt 1 ]; then
    exec {lock_fd}> "$BRY_POOL.lock"
    flock "$lock_fd"
  fi
  while [ "$count" -gt 0 ]; do
    if ! read -r -N 1 -u "$pool_fd" slot; then
      echo "job pool: cannot read $BRY_POOL" >&2
      exit 1
    fi
    count=$((count - 1))
  done
  if [ -n "$lock_fd" ]; then
    exec {lock_fd}>&-
  fi
}

# Give back $1 slots, at most the whole pool as pool_take does
pool_give() {
  local count=${1:-1}
  [ "$count" -le "${BRY_POOL_SIZE:-$count}" ] || count=$BRY_POOL_SIZE
  while [ "$count" -gt 0 ]; do
    printf + >&"$pool_fd"
    count=$((count - 1))
  done
}

# Run a command in the background in $1 slots, and give them back when it ends
pool_run() {
  local count=$1
  shift
  pool_take "$count"
  (
    trap - EXIT
    status=0
    "$@" || status=$?
    pool_give "$count"
    exit "$status"
  ) &
}
