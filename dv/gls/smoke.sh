#!/usr/bin/env bash
# top-level smoke test on the synthesized netlist, both dies one netlist module
set -uo pipefail
cd "$(dirname "$0")/../.."

netlist=${1:?usage: smoke.sh <netlist> <work folder>}
work=${2:?usage: smoke.sh <netlist> <work folder>}
test=${GLS_TEST:-smoke}
seed=${GLS_SEED:-1}
memory_limit_gb=${GLS_MEMORY_GB:-8}
build_limit_s=${GLS_BUILD_SECONDS:-14400}

[ -f "$netlist" ] || { echo "gls smoke: missing netlist $netlist"; exit 1; }
grep -q "^module lbn_d2d(" "$netlist" || { echo "gls smoke: $netlist has no module lbn_d2d"; exit 1; }
mkdir -p "$work"

# every standard cell written out as the statements of its model, because
# verilator inlines a million small module instances at several times the memory
python3 dv/gls/expand.py dv/gls/asap7_cells.v "$netlist" "$work/netlist.v" || exit 1

# the flags of the rtl top-level build, without the bound checkers
flags=(--binary --build-jobs "${VJOBS:-2}" --output-groups 0 --timing --assert -Wno-fatal -Wno-lint
       -Wno-style -LDFLAGS -lz -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
       -MAKEFLAGS OPT_GLOBAL=-O1 --x-assign unique --x-initial unique)
if command -v ccache >/dev/null; then
  flags+=(-MAKEFLAGS OBJCACHE=ccache)
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "$work")/ccache}
fi

# Verilator and the compiler are watched as one process group. The build is
# stopped when the group's resident memory passes the limit or the build runs
# past its time, because the machine is shared.
rm -f "$work/obj/sim" "$work/build.stopped"
start=$(date +%s)
setsid /usr/bin/time -v -o "$work/build.time" verilator "${flags[@]}" --top-module lbn_top_tb \
  -Mdir "$work/obj" -o sim -f dv/gls/lbn_top_gls_tb.f "$work/netlist.v" >"$work/build.log" 2>&1 &
builder=$!
peak=0
peak_step=verilator
while kill -0 "$builder" 2>/dev/null; do
  sleep 5
  used=$(ps -e -o pgid=,rss= | awk -v group="$builder" '$1 == group {s += $2} END {print s + 0}')
  step=verilator
  pgrep -g "$builder" cc1plus >/dev/null && step="c++ compile"
  pgrep -g "$builder" -x ld >/dev/null && step=link
  [ "$used" -gt "$peak" ] && peak=$used && peak_step=$step
  elapsed=$(($(date +%s) - start))
  reason=
  [ "$used" -gt $((memory_limit_gb * 1024 * 1024)) ] && reason="memory $((used / 1024)) MB over ${memory_limit_gb} GB"
  [ "$elapsed" -gt "$build_limit_s" ] && reason="build time over ${build_limit_s} s"
  if [ -n "$reason" ]; then
    kill -- -"$builder" 2>/dev/null
    echo "$reason, step $step, ${elapsed} s, peak $((peak / 1024)) MB" >"$work/build.stopped"
    echo "gls smoke: build stopped, $(cat "$work/build.stopped")"
    exit 1
  fi
done
wait "$builder"
rc=$?
elapsed=$(($(date +%s) - start))
echo "gls smoke: build rc $rc in ${elapsed} s, peak $((peak / 1024)) MB of the process group (step $peak_step)"
if [ $rc -ne 0 ] || [ ! -x "$work/obj/sim" ]; then
  tail -30 "$work/build.log"
  echo "gls smoke: build failed"
  exit 1
fi

# same arguments as the rtl run of the test
start=$(date +%s)
/usr/bin/time -v -o "$work/run.time" "$work/obj/sim" +verilator+rand+reset+2 +verilator+seed+7 \
  +test="$test" +seed="$seed" >"$work/$test.log" 2>&1
rc=$?
echo "gls smoke: $test seed $seed ran in $(($(date +%s) - start)) s, rc $rc"
if [ $rc -eq 0 ] && grep -q "^PASS" "$work/$test.log" && ! grep -q "^FAIL" "$work/$test.log"; then
  grep "^PASS" "$work/$test.log"
  exit 0
fi
tail -20 "$work/$test.log"
echo "gls smoke: FAIL"
exit 1
