#!/usr/bin/env bash
# builds and runs the testbenches with line and user coverage, then reports
set -uo pipefail
cd "$(dirname "$0")/../.."

out=${BUILD:-build}/coverage
jobs=${JOBS:-$(nproc)}
only=${TESTS:-.}
limit=${COVER_TIMEOUT:-2400}
known=dv/tests/cases/known_failures.txt
# the options of the test runner, except -Og for the fast code: it halves the
# compile time of the top-level build against -O1 on a loaded machine
flags=(--binary --build-jobs "${VJOBS:-4}" --output-groups 0 --timing --assert -Wno-fatal -Wno-lint
       -Wno-style -Irtl -LDFLAGS -lz -MAKEFLAGS OPT_FAST=-Og -MAKEFLAGS OPT_SLOW=-O0
       -MAKEFLAGS OPT_GLOBAL=-O1 --x-assign unique --x-initial unique
       --coverage-line --coverage-user)
# the coverage builds share one ccache, kept apart from that of the tests
if command -v ccache >/dev/null; then
  flags+=(-MAKEFLAGS OBJCACHE=ccache)
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "$out")/ccache}
fi
# the top-level test sequences are compiled without optimization (build.mk)
flags+=(-MAKEFLAGS -f -MAKEFLAGS "$PWD/dv/coverage/build.mk")
for tool in verilator verilator_coverage; do
  command -v "$tool" >/dev/null || { echo "coverage: $tool not found"; exit 1; }
done

# old data must not leak into the merge, unless the runs are split on purpose
if [ "${COVER_KEEP:-0}" != 1 ]; then
  rm -rf "$out/dat" "$out/logs" "$out/lists"
fi
mkdir -p "$out/dat" "$out/logs" "$out/lists"

# Testbench and checker files get no line points, except those that hold a
# cover point. Their points are not in the figures, and without them the C++
# of the top-level build shrinks by about 7%.
for f in dv/tb/*.sv dv/tb/*.svh dv/unit/*.sv rtl/*_chk.sv; do
  grep -q "cover property" "$f" || echo "coverage_off -file \"*$f\""
done | { echo '`verilator_config'; cat; } >"$out/coverage_off.vlt"
flags+=("$out/coverage_off.vlt")

compile() {
  local name=$1 list=$2 top=${1%@*} defines=()
  if [ "$name" != "$top" ]; then
    mapfile -t defines < <(grep '^+define+' "rtl/${name#*@}.f")
  fi
  timed "$out/logs/$name.time" verilator "${flags[@]}" "${defines[@]}" --top-module "$top" -Mdir "$out/$name" -o sim \
    -f "$list" >"$out/logs/$name.build.log" 2>&1
}

# wall seconds, processor seconds and peak memory of each build
. dv/timed.sh

run_case() {
  local bin=$1 log=$2 dat=$3
  shift 3
  rm -f "$dat"
  timeout "$limit" "$bin" +verilator+rand+reset+2 +verilator+seed+7 "$@" \
    +verilator+coverage+file+"$dat" >"$log" 2>&1
  local rc=$?
  [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"
}

# the files of a list, with the lists it includes, for the report
expand() {
  local line
  while read -r line; do
    if [[ $line =~ ^-f\ +(.+)$ ]]; then expand "${BASH_REMATCH[1]}"; else echo "$line"; fi
  done <"$1"
}

is_known() { [ -f "$known" ] && grep -qE "^$1( |$)" "$known"; }

# the unit testbenches, and the top-level cases of the coverage list or of make test
cases=()
for f in dv/unit/*_tb.f; do
  [ -e "$f" ] || continue
  n=$(basename "$f" .f)
  cases+=("$n|$f|$n|")
done
case ${COVER_TOP:-0} in
  0) top_lists=() ;;
  1) top_lists=(dv/coverage/top_tests.txt) ;;
  all) top_lists=(dv/tests/cases/top_tests*.txt) ;;
  *) echo "coverage: COVER_TOP must be 0, 1 or all"; exit 1 ;;
esac
if [ ${#top_lists[@]} -gt 0 ]; then
  while read -r t seed rest; do
    [ -z "${t:-}" ] || [ "${t:0:1}" = "#" ] && continue
    tb=lbn_top_tb
    label=top_${t}_${seed}
    if [[ ${rest:-} =~ ^build=([a-z0-9_]+)\ *(.*)$ ]]; then
      tb=lbn_top_tb@${BASH_REMATCH[1]}
      label=${label}_${BASH_REMATCH[1]#lbn_d2d_}
      rest=${BASH_REMATCH[2]}
    fi
    cases+=("$label|dv/tb/lbn_top_tb.f|$tb|+test=$t +seed=$seed $rest")
  done < <(cat "${top_lists[@]}")
fi

selected=()
for c in "${cases[@]}"; do
  [[ ${c%%|*} =~ $only ]] && selected+=("$c")
done
cases=("${selected[@]}")
[ ${#cases[@]} -gt 0 ] || { echo "coverage: no testbench selected"; exit 1; }

# build each testbench once, the top-level builds first
declare -A built
builds=()
for c in "${cases[@]}"; do
  IFS='|' read -r label list top args <<<"$c"
  [ -n "${built[$top]:-}" ] && continue
  built[$top]=1
  expand "$list" >"$out/lists/$top.f"
  if [ "${top#lbn_top_tb}" != "$top" ]; then builds=("$top|$list" "${builds[@]}"); else builds+=("$top|$list"); fi
done
start=$SECONDS
for b in "${builds[@]}"; do
  compile "${b%%|*}" "${b#*|}" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait
echo "coverage: ${#builds[@]} builds took $((SECONDS - start)) s"
for b in "${builds[@]}"; do
  t="$out/logs/${b%%|*}.time"
  [ -s "$t" ] && awk -v n="${b%%|*}" 'END { printf "  %-34s %6.0f s wall, %6.0f s processor, %5.0f MB peak\n", n, $1, $2 + $3, $4 / 1024 }' "$t"
done

# a run that fails or writes no data fails the target, unless it is a known failure
start=$SECONDS
fail=0
results=()
for c in "${cases[@]}"; do
  IFS='|' read -r label list top args <<<"$c"
  if [ ! -x "$out/$top/sim" ]; then
    echo "FAIL  $label: build failed, see $out/logs/$top.build.log"
    fail=$((fail + 1))
    continue
  fi
  # shellcheck disable=SC2086
  run_case "$out/$top/sim" "$out/logs/$label.log" "$out/dat/$label.dat" $args &
  results+=("$label $!")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
for r in "${results[@]}"; do
  label=${r% *}
  if wait "${r##* }"; then
    if [ -s "$out/dat/$label.dat" ]; then
      echo "PASS  $label"
    else
      echo "FAIL  $label: passed but wrote no coverage data"
      fail=$((fail + 1))
    fi
  elif is_known "$label"; then
    echo "XFAIL $label (known issue, its coverage data is kept if written)"
  else
    echo "FAIL  $label (see $out/logs/$label.log)"
    fail=$((fail + 1))
  fi
done
echo "coverage: ${#results[@]} runs took $((SECONDS - start)) s"

if [ $fail -gt 0 ]; then
  echo "coverage: $fail builds or runs failed, no figure is reported"
  exit 1
fi
./dv/coverage/report.sh "$out"
