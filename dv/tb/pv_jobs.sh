PV_JOBS_LIMIT=${JOBS:-2}
pv_jobs_fd=""
pv_jobs_own_pid=""
pv_jobs_running=()
pv_jobs_dir=""  # one file per run that holds a token, named by its pid

# Under make -jN every run past the first takes a token from make's jobserver,
# so that the lists, mutants and unit tests of one make call share N slots.
# Outside make the runs are limited by JOBS alone.
if [[ " ${MAKEFLAGS:-} " =~ [[:space:]]--jobserver-auth=fifo:([^[:space:]]+) ]] && [ -p "${BASH_REMATCH[1]}" ]; then
  exec {pv_jobs_fd}<>"${BASH_REMATCH[1]}"
fi

# Keeps the runs that are still going.
pv_jobs_reap() {
  local running pid still=()
  running=" $(jobs -rp | tr '\n' ' ') "
  for pid in "${pv_jobs_running[@]}"; do
    if [[ $running == *" $pid "* ]]; then
      still+=("$pid")
    else
      wait "$pid" 2>/dev/null
      [ "$pid" = "$pv_jobs_own_pid" ] && pv_jobs_own_pid=""
    fi
  done
  pv_jobs_running=("${still[@]}")
}

# A token is taken with a blocking read once the jobserver shows one. A read
# with a time-out (read -t) can drop the byte it was reading when the time-out
# fires, which lost job tokens for the whole make run. Another client may win
# the token between the check and the read, so the read may wait. Each run
# gives its token back itself as it exits, unless pv_jobs_adopt has already
# returned it.
pv_jobs_take() {
  local token
  read -r -t 0 -u "$pv_jobs_fd" || return 1
  IFS= read -r -d '' -n 1 -u "$pv_jobs_fd" token || return 1
  pv_jobs_token=$token
}

# pv_jobs_run COMMAND...: starts COMMAND in the background once a slot is free.
pv_jobs_run() {
  local token=""
  while :; do
    pv_jobs_reap
    if ((${#pv_jobs_running[@]} < PV_JOBS_LIMIT)); then
      if [ -z "$pv_jobs_own_pid" ]; then
        token=own
        break
      fi
      if [ -z "$pv_jobs_fd" ]; then
        token=none
        break
      fi
      if pv_jobs_take; then
        token=$pv_jobs_token
        break
      fi
    fi
    sleep 0.2
  done
  if [ "$token" = own ] || [ "$token" = none ]; then
    "$@" &
  else
    [ -n "$pv_jobs_dir" ] || pv_jobs_dir=$(mktemp -d)
    (
      printf "%s" "$token" >"$pv_jobs_dir/$BASHPID"
      trap 'mv "$pv_jobs_dir/$BASHPID" "$pv_jobs_dir/$BASHPID.done" 2>/dev/null && printf "%s" "$token" >&"$pv_jobs_fd"' EXIT
      "$@"
    ) &
  fi
  pv_jobs_running+=("$!")
  [ "$token" = own ] && pv_jobs_own_pid=$!
  return 0
}

# Once nothing is left to start, a run that holds a token moves onto the
# caller's own slot when that slot is free, and its token goes back to make
# at once, so that the slot does not stand idle while the last runs finish.
# Whichever of the run's exit and this move renames its file first returns
# the token, so it is returned exactly once.
pv_jobs_adopt() {
  local pid
  [ -z "$pv_jobs_own_pid" ] && [ -n "$pv_jobs_dir" ] || return 0
  for pid in "${pv_jobs_running[@]}"; do
    if mv "$pv_jobs_dir/$pid" "$pv_jobs_dir/$pid.own" 2>/dev/null; then
      cat "$pv_jobs_dir/$pid.own" >&"$pv_jobs_fd"
      pv_jobs_own_pid=$pid
      return 0
    fi
  done
}

pv_jobs_wait() {
  while ((${#pv_jobs_running[@]} > 0)); do
    pv_jobs_reap
    pv_jobs_adopt
    ((${#pv_jobs_running[@]} > 0)) && sleep 0.2
  done
  [ -z "$pv_jobs_dir" ] || rm -rf "$pv_jobs_dir"
  pv_jobs_dir=""
  return 0
}
