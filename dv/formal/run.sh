#!/usr/bin/env bash
# file paths in a job are relative to the repository root
set -uo pipefail
cd "$(dirname "$0")/../.."

out=${BUILD:-build}/formal
limit=${TIMEOUT:-3600}
# processes one job may run at once, two on the shared runner
solvers=${FORMAL_JOBS:-2}
command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }

shopt -s nullglob
jobs=(dv/formal/*.sby)
[ ${#jobs[@]} -gt 0 ] || { echo "formal: no job in dv/formal"; exit 1; }
mkdir -p "$out"

pass=0
fail=0
for job in "${jobs[@]}"; do
  name=$(basename "$job" .sby)
  mapfile -t tasks < <(sby --dumpdefaults "$job" 2>/dev/null)

  # a job without tasks has one work directory, else one per task
  dirs=()
  if [ ${#tasks[@]} -eq 0 ]; then
    timeout "$limit" sby -f -j "$solvers" -d "$out/$name" "$job" >"$out/$name.log" 2>&1
    rc=$?
    dirs=("$out/$name")
  else
    timeout "$limit" sby -f -j "$solvers" --prefix "$out/$name" "$job" >"$out/$name.log" 2>&1
    rc=$?
    for task in "${tasks[@]}"; do dirs+=("$out/${name}_$task"); done
  fi

  # the status file holds the verdict; a missing one is an error
  for dir in "${dirs[@]}"; do
    label=${dir#"$out"/}
    status=$(awk 'NR == 1 { print $1 }' "$dir/status" 2>/dev/null)
    if [ "$rc" -eq 124 ]; then status="TIMEOUT after $limit s"; fi
    # A task named unreached holds covers that must never be reached. It passes only when the
    # engine finished and listed every one of them as unreached.
    if [ "${label##*_}" = unreached ]; then
      log=$dir/logfile.txt
      reached=$(grep -c 'summary: *reached cover statement' "$log" 2>/dev/null)
      unreached=$(sed -n '/summary: unreached cover statements:/,$p' "$log" 2>/dev/null \
        | grep -c 'summary: *[^ ].* at ')
      steps=$(grep -o 'Checking cover reachability in step [0-9]*' "$log" 2>/dev/null \
        | awk 'END { print $NF }')
      if [ "$status" = FAIL ] && [ "${reached:-0}" -eq 0 ] && [ "${unreached:-0}" -gt 0 ]; then
        echo "PASS  $label: $unreached covers unreached in steps 0 to ${steps:-?}"
        pass=$((pass + 1))
      elif [ "$status" = PASS ] || [ "${reached:-0}" -gt 0 ]; then
        echo "FAIL  $label: ${reached:-0} covers that must stay unreached were reached (see $log)"
        fail=$((fail + 1))
      else
        echo "FAIL  $label: undecided, ${status:-no status} (see $out/$name.log)"
        fail=$((fail + 1))
      fi
      continue
    fi
    if [ "$status" = PASS ]; then
      echo "PASS  $label"
      pass=$((pass + 1))
    else
      echo "FAIL  $label: ${status:-no status} (see $out/$name.log)"
      fail=$((fail + 1))
    fi
  done
done
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $pass -gt 0 ]
