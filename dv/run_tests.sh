#!/usr/bin/env bash
# builds and runs the unit and top-level tests; known failures are listed, not fatal
set -uo pipefail
cd "$(dirname "$0")/.."

build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
mode=${1:-all}
only=${TESTS:-.}
known=dv/tests/cases/known_failures.txt
durations=dv/tests/durations.txt
# -j would also fold the C++ of a build into one file per job, and the top-level
# testbench then compiles as a few files of tens of megabytes each, so every
# generated file is compiled on its own. Code that runs once is built without
# optimization.
flags=(--binary --build-jobs "${VJOBS:-4}" --output-groups 0 --timing --assert -Wno-fatal -Wno-lint
       -Wno-style -Irtl -LDFLAGS -lz -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
       -MAKEFLAGS OPT_GLOBAL=-O1 --x-assign unique --x-initial unique)
# the top-level build sets the length of the run, so it gets a compile job per runner slot
top_vjobs=${TOP_VJOBS:-$jobs}
started=$(date +%s)
mkdir -p "$build/logs"
: >"$build/logs/durations.txt"
: >"$build/logs/results.txt"
: >"$build/logs/builds.txt"

# COVERAGE=1 builds every testbench with line and user coverage and keeps one
# coverage file per case in $build/coverage
coverage=${COVERAGE:-0}
if [ "$coverage" = 1 ]; then
  flags+=(--coverage-line --coverage-user)
  mkdir -p "$build/coverage"
fi

# every build compiles the same verilator runtime, which ccache keeps once
if command -v ccache >/dev/null; then
  flags+=(-MAKEFLAGS OBJCACHE=ccache)
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "$build")/ccache}
fi

# a testbench named top@build is built against the defines of rtl/build.f
compile() {
  local name=$1 list=$2 top=${1%@*} defines=() vjobs=()
  if [ "$name" != "$top" ]; then
    mapfile -t defines < <(grep '^+define+' "rtl/${name#*@}.f")
  fi
  [ "$name" = lbn_top_tb ] && vjobs=(--build-jobs "$top_vjobs")
  rm -f "$build/$name/sim"
  timed "$build/logs/$name.time" verilator "${flags[@]}" "${vjobs[@]}" "${defines[@]}" --top-module "$top" \
    -Mdir "$build/$name" -o sim -f "$list" >"$build/logs/$name.build.log" 2>&1
}

# wall and processor seconds of each build, for the summary at the end
. dv/timed.sh

run_case() {
  local bin=$1 log=$2 label=$3 start=$SECONDS
  shift 3
  [ "$coverage" = 1 ] && set -- "$@" +verilator+coverage+file+"$build/coverage/$label.dat"
  # every test starts from random state
  timeout 1200 "$bin" +verilator+rand+reset+2 +verilator+seed+7 "$@" >"$log" 2>&1
  local rc=$?
  echo "$label $((SECONDS - start))" >>"$build/logs/durations.txt"
  if [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
    return 0
  fi
  return 1
}

is_known() { [ -f "$known" ] && grep -qE "^$1( |$)" "$known"; }

# expected seconds of the long cases, so that they start first
declare -A expect=()
if [ -f "$durations" ]; then
  while read -r label seconds; do
    [ -z "${label:-}" ] || [ "${label:0:1}" = "#" ] && continue
    expect[$label]=$seconds
  done <"$durations"
fi

cases=()
if [ "$mode" != "--perf" ]; then
  for f in dv/unit/*_tb.f; do
    [ -e "$f" ] || continue
    n=$(basename "$f" .f)
    cases+=("$n|$f|$n|")
  done
fi
if [ -f dv/tb/lbn_top_tb.f ]; then
  while read -r t seed rest; do
    [ -z "${t:-}" ] || [ "${t:0:1}" = "#" ] && continue
    if [ "$mode" = "--perf" ] && [ "${t#perf}" = "$t" ]; then continue; fi
    tb=lbn_top_tb
    label=top_${t}_${seed}
    if [[ ${rest:-} =~ ^build=([a-z0-9_]+)\ *(.*)$ ]]; then
      tb=lbn_top_tb@${BASH_REMATCH[1]}
      label=${label}_${BASH_REMATCH[1]#lbn_d2d_}
      rest=${BASH_REMATCH[2]}
      if [ ! -f "rtl/${BASH_REMATCH[1]}.f" ]; then
        cases+=("$label|rtl/${BASH_REMATCH[1]}.f|missing|")
        continue
      fi
    fi
    cases+=("$label|dv/tb/lbn_top_tb.f|$tb|+test=$t +seed=$seed $rest")
  done < <(cat dv/tests/cases/top_tests*.txt)
fi

# TESTS selects cases by a regular expression on their labels
selected=()
for c in "${cases[@]}"; do
  [[ ${c%%|*} =~ $only ]] && selected+=("$c")
done

# longest expected first, the rest in list order
mapfile -t cases < <(for i in "${!selected[@]}"; do
  echo "${expect[${selected[$i]%%|*}]:-0} $i ${selected[$i]}"
done | sort -k1,1nr -k2,2n | cut -d' ' -f3-)

# the default top-level build first, then the others in the order of their cases
builds=()
declare -A state=()
for c in "${cases[@]}"; do
  IFS='|' read -r label list top args <<<"$c"
  [ -n "${state[$top]:-}" ] && continue
  state[$top]=queued
  [ "$top" = missing ] && state[$top]=failed && continue
  if [ "$top" = lbn_top_tb ]; then builds=("$top|$list" "${builds[@]}"); else builds+=("$top|$list"); fi
done

# a case starts as soon as its own testbench is built
pass=0
fail=0
xfail=0
declare -A running=()
waiting=("${cases[@]}")
report() {
  local label=$1 ok=$2 why=$3
  [ "$ok" = 1 ] && echo "$label PASS" >>"$build/logs/results.txt"
  if [ "$ok" = 1 ]; then
    echo "PASS  $label"
    pass=$((pass + 1))
  elif is_known "$label"; then
    echo "XFAIL $label (known issue, $why)"
    xfail=$((xfail + 1))
  else
    echo "FAIL  $label ($why)"
    [ -f "$build/logs/$label.log" ] && tail -5 "$build/logs/$label.log"
    fail=$((fail + 1))
  fi
}
while [ ${#builds[@]} -gt 0 ] || [ ${#waiting[@]} -gt 0 ] || [ ${#running[@]} -gt 0 ]; do
  while [ ${#running[@]} -lt "$jobs" ] && [ ${#builds[@]} -gt 0 ]; do
    IFS='|' read -r top list <<<"${builds[0]}"
    builds=("${builds[@]:1}")
    compile "$top" "$list" &
    running[$!]="build|$top"
    state[$top]=building
  done
  rest=()
  for c in "${waiting[@]}"; do
    IFS='|' read -r label list top args <<<"$c"
    if [ "$top" = missing ]; then
      echo "no option build $list" >"$build/logs/$label.log"
      report "$label" 0 "no option build $list"
    elif [ "${state[$top]}" = failed ]; then
      echo "build failed: $top" >"$build/logs/$label.log"
      report "$label" 0 "build failed, see $build/logs/$top.build.log"
    elif [ "${state[$top]}" = built ] && [ ${#running[@]} -lt "$jobs" ]; then
      # shellcheck disable=SC2086
      run_case "$build/$top/sim" "$build/logs/$label.log" "$label" $args &
      running[$!]="case|$label"
    else
      rest+=("$c")
    fi
  done
  waiting=("${rest[@]}")
  [ ${#running[@]} -gt 0 ] || continue
  wait -n -p done_pid
  rc=$?
  IFS='|' read -r kind name <<<"${running[$done_pid]}"
  unset "running[$done_pid]"
  if [ "$kind" = build ]; then
    if [ $rc -eq 0 ] && [ -x "$build/$name/sim" ]; then state[$name]=built; else state[$name]=failed; fi
    # a failed command puts its exit status on a line of its own above the times
    read -r wall user system memory < <(tail -1 "$build/logs/$name.time" 2>/dev/null) || wall=-
    echo "$name ${wall:--} ${user:--} ${system:--} ${memory:--}" >>"$build/logs/builds.txt"
  else
    report "$name" $((rc == 0)) "see $build/logs/$name.log"
  fi
done

# dated to the start, so that make mutants sees any source changed during the run
touch -d "@$started" "$build/logs/results.txt"
grep -hE "^(THROUGHPUT|LATENCY|GOODPUT|STALL|PACKING)" "$build"/logs/*.log 2>/dev/null | sort -u
# top-level builds and the sums over all builds and cases
awk '$1 ~ /^lbn_top_tb/ { printf "build %s: %s s wall, %s s user, %s s system, %d MB\n", $1, $2, $3, $4, $5 / 1024 }
  $3 != "-" { user += $3; sys += $4 } END { printf "builds: %d s user, %d s system\n", user, sys }' \
  "$build/logs/builds.txt"
awk '{ total += $2 } END { printf "cases: %d s of wall time in all\n", total }' "$build/logs/durations.txt"
echo "$xfail known failures listed in $known"
echo "$pass passed, $fail failed"
[ $((pass + fail + xfail)) -gt 0 ] || { echo "no test ran"; exit 1; }
[ $fail -eq 0 ]
