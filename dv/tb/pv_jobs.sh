PV_JOBS_LIMIT=${JOBS:-2}
pv_jobs_fd=""
pv_jobs_own_free=1
declare -A pv_jobs_token=()

# Under make -jN every run past the first takes a token from make's jobserver,
# so that the lists, mutants and unit tests of one make call share N slots.
# Outside make the runs are limited by JOBS alone.
if [[ " ${MAKEFLAGS:-} " =~ [[:space:]]--jobserver-auth=fifo:([^[:space:]]+) ]] && [ -p "${BASH_REMATCH[1]}" ]; then
  exec {pv_jobs_fd}<>"${BASH_REMATCH[1]}"
fi

# Returns the slots of finished runs.
pv_jobs_reap() {
  local running pid
  running=" $(jobs -rp | tr '\n' ' ') "
  for pid in "${!pv_jobs_token[@]}"; do
    [[ $running == *" $pid "* ]] && continue
    wait "$pid" 2>/dev/null
    if [ "${pv_jobs_token[$pid]}" = own ]; then
      pv_jobs_own_free=1
    elif [ -n "$pv_jobs_fd" ]; then
      printf '%s' "${pv_jobs_token[$pid]}" >&"$pv_jobs_fd"
    fi
    unset "pv_jobs_token[$pid]"
  done
}

# pv_jobs_run COMMAND...: starts COMMAND in the background once a slot is free.
pv_jobs_run() {
  local token=""
  while :; do
    pv_jobs_reap
    if ((${#pv_jobs_token[@]} < PV_JOBS_LIMIT)); then
      if ((pv_jobs_own_free)); then
        pv_jobs_own_free=0
        token=own
        break
      fi
      if [ -z "$pv_jobs_fd" ]; then
        token=none
        break
      fi
      # A token read with a time-out, so that finished runs are still reaped
      if IFS= read -r -d '' -n 1 -t 0.2 -u "$pv_jobs_fd" token; then break; fi
    else
      sleep 0.2
    fi
  done
  "$@" &
  pv_jobs_token[$!]=$token
}

pv_jobs_wait() {
  while ((${#pv_jobs_token[@]} > 0)); do
    pv_jobs_reap
    ((${#pv_jobs_token[@]} > 0)) && sleep 0.2
  done
  return 0
}
