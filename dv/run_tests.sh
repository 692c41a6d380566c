#!/usr/bin/env bash
# builds and runs the unit and top-level tests; known failures are listed, not fatal
set -uo pipefail
cd "$(dirname "$0")/.."

build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
mode=${1:-all}
only=${TESTS:-.}
known=dv/tests/cases/known_failures.txt
# -j would also fold the C++ of a build into one file per job, and the top-level
# testbench then compiles as a few files of tens of megabytes each, so every
# generated file is compiled on its own. Code that runs once is built without
# optimization.
flags=(--binary --build-jobs "${VJOBS:-4}" --output-groups 0 --timing --assert -Wno-fatal -Wno-lint
       -Wno-style -Irtl -LDFLAGS -lz -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
       -MAKEFLAGS OPT_GLOBAL=-O1 --x-assign unique --x-initial unique)
mkdir -p "$build/logs"

# a testbench named top@build is built against the defines of rtl/build.f
compile() {
  local name=$1 list=$2 top=${1%@*} defines=()
  if [ "$name" != "$top" ]; then
    mapfile -t defines < <(grep '^+define+' "rtl/${name#*@}.f")
  fi
  verilator "${flags[@]}" "${defines[@]}" --top-module "$top" -Mdir "$build/$name" -o sim \
    -f "$list" >"$build/logs/$name.build.log" 2>&1
}

run_case() {
  local bin=$1 log=$2
  shift 2
  # every test starts from random state
  timeout 1200 "$bin" +verilator+rand+reset+2 +verilator+seed+7 "$@" >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
    return 0
  fi
  return 1
}

is_known() { [ -f "$known" ] && grep -qE "^$1( |$)" "$known"; }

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
    fi
    cases+=("$label|dv/tb/lbn_top_tb.f|$tb|+test=$t +seed=$seed $rest")
  done < <(cat dv/tests/cases/top_tests*.txt)
fi

# TESTS selects cases by a regular expression on their labels
selected=()
for c in "${cases[@]}"; do
  [[ ${c%%|*} =~ $only ]] && selected+=("$c")
done
cases=("${selected[@]}")

# build every distinct testbench once, in parallel, the long top-level builds first
declare -A built
builds=()
for c in "${cases[@]}"; do
  IFS='|' read -r label list top args <<<"$c"
  [ -n "${built[$top]:-}" ] && continue
  built[$top]=1
  if [ "${top#lbn_top_tb}" != "$top" ]; then builds=("$top|$list" "${builds[@]}"); else builds+=("$top|$list"); fi
done
for b in "${builds[@]}"; do
  compile "${b%%|*}" "${b#*|}" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait

pass=0
fail=0
xfail=0
results=()
for c in "${cases[@]}"; do
  IFS='|' read -r label list top args <<<"$c"
  log="$build/logs/$label.log"
  if [ ! -x "$build/$top/sim" ]; then
    echo "build failed: $top" >"$log"
  else
    # shellcheck disable=SC2086
    run_case "$build/$top/sim" "$log" $args &
    results+=("$label $!")
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    continue
  fi
  if is_known "$label"; then echo "XFAIL $label (known issue)"; xfail=$((xfail + 1)); else
    echo "FAIL  $label: build failed, see $build/logs/$top.build.log"; fail=$((fail + 1)); fi
done
for r in "${results[@]}"; do
  label=${r% *}
  pid=${r##* }
  if wait "$pid"; then
    echo "PASS  $label"
    pass=$((pass + 1))
  elif is_known "$label"; then
    echo "XFAIL $label (known issue, see $build/logs/$label.log)"
    xfail=$((xfail + 1))
  else
    echo "FAIL  $label (see $build/logs/$label.log)"
    tail -5 "$build/logs/$label.log"
    fail=$((fail + 1))
  fi
done
grep -hE "^(THROUGHPUT|LATENCY|GOODPUT|STALL|PACKING)" "$build"/logs/*.log 2>/dev/null | sort -u
echo "$xfail known failures listed in $known"
echo "$pass passed, $fail failed"
[ $((pass + fail + xfail)) -gt 0 ] || { echo "no test ran"; exit 1; }
[ $fail -eq 0 ]
