#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
out=${BUILD:-build}/mutants/equiv
depth=${DEPTH:-20}

[ $# -eq 1 ] || { echo "usage: dv/mutants/equiv.sh ID" >&2; exit 2; }
id=$1
row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
[ -n "$row" ] || { echo "equiv.sh: no mutant $id in $table" >&2; exit 2; }
IFS=$'\t' read -r _ file line _ old new _ _ above below <<<"$row"
top=$(basename "$file" .sv)

work=$out/$id
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r rtl "$work/gold/"
cp -r rtl "$work/gate/"
if ! python3 dv/mutants/mutate.py apply --root "$work/gate" --file "$file" --line "$line" \
  --old="$old" --new="$new" --above="$above" --below="$below"; then
  echo "equiv.sh: mutant $id no longer applies"
  exit 1
fi

# every unit and package, elaborated at the unit's default parameters
sources=$(grep -v '^rtl/lbn_d2d.sv$' rtl/lbn_d2d.f | tr '\n' ' ')

# RAM wrappers stay black boxes unless the fault is in one, because mapping
# the stores' arrays to flops exhausts memory
boxes=""
for ram in lbn_ram_1r1w lbn_ram_1rw; do
  [ "$ram" = "$top" ] || boxes="$boxes --blackboxed-module $ram"
done
gold=$(for f in $sources; do printf '%s ' "$(realpath "$work/gold/$f")"; done)
gate=$(for f in $sources; do printf '%s ' "$(realpath "$work/gate/$f")"; done)

cat >"$work/mutant.eqy" <<EOF
[gold]
read_slang $gold --top $top$boxes
prep -top $top
memory_map

[gate]
read_slang $gate --top $top$boxes
prep -top $top
memory_map

[strategy sby]
use sby
depth $depth
engine smtbmc bitwuzla
EOF

if (cd "$work" && ulimit -v $((8 * 1024 * 1024)) && timeout "${TIMEOUT:-1800}" eqy -j "${JOBS:-$(nproc)}" -f mutant.eqy \
  >eqy.log 2>&1); then
  echo "mutant $id: equivalent to the original $top (depth $depth)"
else
  echo "mutant $id: not shown equivalent, see $work/eqy.log"
  exit 1
fi
