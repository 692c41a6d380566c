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
run_limit_s=${GLS_RUN_SECONDS:-14400}

[ -f "$netlist" ] || { echo "gls smoke: missing netlist $netlist"; exit 1; }
grep -q "^module lbn_d2d(" "$netlist" || { echo "gls smoke: $netlist has no module lbn_d2d"; exit 1; }
mkdir -p "$work"

# every standard cell written out as the statements of its model, because
# verilator inlines a million small module instances at several times the memory
python3 dv/gls/expand.py dv/gls/asap7_cells.v "$netlist" "$work/netlist.v" || exit 1

# The flags of the rtl top-level build, less the dataflow graph pass, which
# costs verilator time and memory on a flat netlist. The C++ is compiled at -O0
# by default to shorten the build, and GLS_OPT=-O1 gives the rtl build's level.
flags=(--binary --build-jobs "${VJOBS:-2}" --verilate-jobs "${VJOBS:-2}" --output-groups 0 --timing
       --assert -Wno-fatal -Wno-lint -Wno-style -fno-dfg -LDFLAGS -lz -MAKEFLAGS "OPT_FAST=${GLS_OPT:--O0}"
       -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 --x-assign unique --x-initial unique)
if command -v ccache >/dev/null; then
  flags+=(-MAKEFLAGS OBJCACHE=ccache)
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "$work")/ccache}
fi

# the build is watched, because the machine is shared
rm -f "$work/obj/sim"
dv/gls/watch.sh "$memory_limit_gb" "$build_limit_s" "$work/build.watch" \
  /usr/bin/time -v -o "$work/build.time" verilator "${flags[@]}" --top-module lbn_top_tb \
  -Mdir "$work/obj" -o sim -f dv/gls/lbn_top_gls_tb.f "$work/netlist.v" >"$work/build.log" 2>&1
rc=$?
echo "gls smoke: build $(cat "$work/build.watch")"
if [ $rc -ne 0 ] || [ ! -x "$work/obj/sim" ]; then
  tail -30 "$work/build.log"
  echo "gls smoke: build failed"
  exit 1
fi

# same arguments as the rtl run of the test
dv/gls/watch.sh "$memory_limit_gb" "$run_limit_s" "$work/run.watch" \
  "$work/obj/sim" +verilator+rand+reset+2 +verilator+seed+7 +test="$test" +seed="$seed" >"$work/$test.log" 2>&1
rc=$?
echo "gls smoke: $test seed $seed $(cat "$work/run.watch")"
if [ $rc -eq 0 ] && grep -q "^PASS" "$work/$test.log" && ! grep -q "^FAIL" "$work/$test.log"; then
  grep "^PASS" "$work/$test.log"
  exit 0
fi
tail -20 "$work/$test.log"
echo "gls smoke: FAIL"
exit 1
