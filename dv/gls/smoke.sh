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
# verilator inlines the cell instances at about twice the memory
python3 dv/gls/expand.py dv/gls/asap7_cells.v "$netlist" "$work/netlist.v" || exit 1

# The flags of the rtl top-level build, less the dataflow graph pass, which
# costs verilator time and memory on a flat netlist. Verilator exits before the
# C++ compile, so that its memory is free for the compiler. The C++ is compiled
# at -O0 by default to shorten the build, and GLS_OPT=-O1 gives the rtl build's
# level.
flags=(--cc --exe --main --timing --verilate-jobs "${VJOBS:-2}" --output-groups 0 --assert -Wno-fatal
       -Wno-lint -Wno-style -fno-dfg -LDFLAGS -lz --x-assign unique --x-initial unique)
make_flags=(-j "${VJOBS:-2}" "OPT_FAST=${GLS_OPT:--O0}" OPT_SLOW=-O0 OPT_GLOBAL=-O1)
if command -v ccache >/dev/null; then
  make_flags+=(OBJCACHE=ccache)
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "$work")/ccache}
fi

# the build is watched, because the machine is shared
rm -f "$work/obj/sim"
export work make_args="${make_flags[*]}"
dv/gls/watch.sh "$memory_limit_gb" "$build_limit_s" "$work/build.watch" \
  bash -c 'verilator "$@" && make -C "$work/obj" -f Vlbn_top_tb.mk $make_args' -- \
  "${flags[@]}" --top-module lbn_top_tb -Mdir "$work/obj" -o sim -f dv/gls/lbn_top_gls_tb.f "$work/netlist.v" \
  >"$work/build.log" 2>&1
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
