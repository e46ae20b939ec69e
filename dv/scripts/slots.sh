# ============================================================================
# slots.sh : job slots shared by every CI phase
# ============================================================================
# Sourced by bash scripts run from the top of the tree. The pool is a FIFO
# that holds one byte per free core, opened on descriptor GSB_SLOTS_FD, which
# child scripts inherit, so builds, runs, proofs and mutants started anywhere
# below one .ci/run share the same cores.

# Open a pool of <count> slots, unless one was inherited
slots_open() {
  local fifo
  if [[ -n ${GSB_SLOTS_FD:-} ]] && { true >&"$GSB_SLOTS_FD"; } 2>/dev/null; then
    return
  fi
  mkdir -p build
  fifo=$(mktemp -u "$PWD/build/slots.XXXXXX")
  mkfifo "$fifo" || return 1
  exec {GSB_SLOTS_FD}<>"$fifo"
  rm -f "$fifo"
  GSB_SLOTS_LOCK=$PWD/build/slots.lock
  export GSB_SLOTS_FD GSB_SLOTS_LOCK
  slots_give "$1"
}

# Take <count> slots, waiting until they are free. The lock makes the take
# atomic, because two jobs that each hold part of what they need would wait
# on each other for ever.
slots_take() {
  local count=$1 byte
  {
    flock 8
    while ((count > 0)); do
      read -r -n 1 -u "$GSB_SLOTS_FD" byte || return 1
      count=$((count - 1))
    done
  } 8>>"$GSB_SLOTS_LOCK"
}

slots_give() {
  local count=$1
  while ((count > 0)); do
    printf x >&"$GSB_SLOTS_FD"
    count=$((count - 1))
  done
}

# Run a command in <count> slots: slots_run <count> <command...>
slots_run() {
  local count=$1 rc
  shift
  slots_take "$count" || return 1
  "$@"
  rc=$?
  slots_give "$count"
  return "$rc"
}
