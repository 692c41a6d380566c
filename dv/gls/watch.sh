#!/usr/bin/env bash
# runs a command in its own process group and stops it past a memory or time limit
set -uo pipefail

limit_gb=${1:?usage: watch.sh <memory GB> <seconds> <report file> <command...>}
limit_s=${2:?usage: watch.sh <memory GB> <seconds> <report file> <command...>}
report=${3:?usage: watch.sh <memory GB> <seconds> <report file> <command...>}
shift 3

# the resident memory of the whole group is summed, because a build runs a
# compiler per job next to its driver
start=$(date +%s)
setsid "$@" &
group=$!
peak=0
peak_step=
while kill -0 "$group" 2>/dev/null; do
  sleep 5
  used=$(ps -e -o pgid=,rss= | awk -v group="$group" '$1 == group {s += $2} END {print s + 0}')
  step=$(ps -e -o pgid=,rss=,comm= --sort=-rss | awk -v group="$group" '$1 == group {print $3; exit}')
  if [ "$used" -gt "$peak" ]; then
    peak=$used
    peak_step=$step
  fi
  elapsed=$(($(date +%s) - start))
  reason=
  [ "$used" -gt $((limit_gb * 1024 * 1024)) ] && reason="memory $((used / 1024)) MB over the ${limit_gb} GB limit"
  [ "$elapsed" -gt "$limit_s" ] && reason="run time over the ${limit_s} s limit"
  if [ -n "$reason" ]; then
    kill -- -"$group" 2>/dev/null
    sleep 2
    kill -9 -- -"$group" 2>/dev/null
    echo "stopped: $reason, in $step, after ${elapsed} s, peak $((peak / 1024)) MB in $peak_step" | tee "$report"
    exit 124
  fi
done
wait "$group"
rc=$?
echo "rc $rc after $(($(date +%s) - start)) s, peak $((peak / 1024)) MB in $peak_step" | tee "$report"
exit $rc
