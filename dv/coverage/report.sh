#!/usr/bin/env bash
# merges the coverage data of every run and sums it per design file
set -uo pipefail
cd "$(dirname "$0")/../.."

out=${1:-${BUILD:-build}/coverage}
goal=90
shopt -s nullglob
dats=("$out"/dat/*.dat)
[ ${#dats[@]} -gt 0 ] || { echo "coverage: no data in $out/dat"; exit 1; }
rm -rf "$out/merged" "$out/annotated"
mkdir -p "$out/merged/files"

# Verilator keeps the hierarchy of a run and the parameter set of a module in
# the key, so the same source point reached from two testbenches, or by two
# specializations of a module, would count twice. Both are removed before the
# merge, so a point counts as hit when any run hit it.
sep=$'\x01'
for dat in "${dats[@]}"; do
  grep -q "^C '" "$dat" || { echo "coverage: $dat holds no point"; exit 1; }
  perl -pe "s/\x01h\x02[^']*'/'/; s/(\x01page\x02[^\x01']*?)__[^\x01']*/\$1/" "$dat" >"$out/merged/$(basename "$dat")"
done
if ! verilator_coverage --write "$out/merged/all.dat" "$out"/merged/*.dat >"$out/merged/write.log" 2>&1; then
  echo "coverage: verilator_coverage could not merge the data"; cat "$out/merged/write.log"; exit 1
fi

# the design files, without the checker modules
design=()
for f in rtl/*.sv; do
  [ "${f%_chk.sv}" = "$f" ] && design+=("$f")
done
{ echo "# SystemC::Coverage-3"; for f in "${design[@]}"; do grep -F "${sep}f"$'\x02'"$f$sep" "$out/merged/all.dat"; done; } \
  >"$out/merged/design.dat"

# excluded line ranges, each with its reason
table=dv/coverage/exclusions.txt
[ -f "$table" ] || { echo "coverage: $table not found"; exit 1; }
if ! awk -v sep="$sep" -v dropfile="$out/merged/excluded.dat" '
    FILENAME == ARGV[1] {
      if ($0 ~ /^#/ || $0 ~ /^[ \t]*$/) next
      if (NF < 3 || $2 !~ /^[0-9]+-[0-9]+$/) { print "coverage: bad exclusion line: " $0 > "/dev/stderr"; bad = 1; next }
      split($2, range, "-"); file[++rows] = $1; low[rows] = range[1]; high[rows] = range[2]
      next
    }
    /^C / {
      match($0, sep "f\002[^" sep "]*"); name = substr($0, RSTART + 3, RLENGTH - 3)
      match($0, sep "l\002[0-9]+"); line = substr($0, RSTART + 3, RLENGTH - 3) + 0
      for (r = 1; r <= rows; r++)
        if (name == file[r] && line >= low[r] && line <= high[r]) { print > dropfile; dropped++; next }
    }
    { print }
    END { printf "%d points excluded\n", dropped > "/dev/stderr"; exit bad }' \
    "$table" "$out/merged/design.dat" >"$out/merged/rtl.dat" 2>"$out/merged/exclude.log"; then
  cat "$out/merged/exclude.log"; exit 1
fi

# counts hit and total for one type from the summary of verilator_coverage
summary() {
  awk -v type="$2" '$1 == type && $2 == ":" && match($0, /\([ 0-9]+\/[ 0-9]+\)/) {
      pair = substr($0, RSTART + 1, RLENGTH - 2); gsub(/ /, "", pair); split(pair, n, "/"); print n[1], n[2]; found = 1 }
    END { if (!found) exit 1 }' "$1"
}

printf '%-28s %15s %15s %8s  %s\n' file lines branches percent testbenches
hit_total=0
point_total=0
unmeasured=()
for f in "${design[@]}"; do
  name=$(basename "$f" .sv)
  users=$(grep -lx "$f" "$out"/lists/*.f 2>/dev/null | xargs -r -n1 basename | sed 's/\.f$//' | paste -sd, -)
  data="$out/merged/files/$name.dat"
  { echo "# SystemC::Coverage-3"; grep -F "${sep}f"$'\x02'"$f$sep" "$out/merged/rtl.dat"; } >"$data"
  if [ "$(grep -c "^C '" "$data")" -eq 0 ]; then
    if [ -z "$users" ]; then
      printf '%-28s %15s %15s %8s  %s\n' "$name" - - - "not measured, in no testbench that ran"
      unmeasured+=("$name")
    else
      printf '%-28s %15s %15s %8s  %s\n' "$name" 0/0 0/0 - "$users"
    fi
    continue
  fi
  if ! verilator_coverage --annotate-min 1 --annotate "$out/merged/files/$name" "$data" >"$data.log" 2>&1 \
    || ! lines=$(summary "$data.log" line) || ! branches=$(summary "$data.log" branch); then
    echo "coverage: no summary from verilator_coverage for $f"; cat "$data.log"; exit 1
  fi
  read -r line_hit line_all <<<"$lines"
  read -r branch_hit branch_all <<<"$branches"
  hit=$((line_hit + branch_hit))
  all=$((line_all + branch_all))
  hit_total=$((hit_total + hit))
  point_total=$((point_total + all))
  printf '%-28s %15s %15s %7s%%  %s\n' "$name" "$line_hit/$line_all" "$branch_hit/$branch_all" \
    "$(awk -v h=$hit -v a=$all 'BEGIN { printf "%.1f", a ? 100 * h / a : 0 }')" "$users"
done
[ "$point_total" -gt 0 ] || { echo "coverage: no line or branch point in the design files"; exit 1; }
percent=$(awk -v h=$hit_total -v a=$point_total 'BEGIN { printf "%.1f", 100 * h / a }')
echo "total lines and branches: $hit_total of $point_total points hit, $percent%, over the measured design files"
echo "$(cat "$out/merged/exclude.log") by $table"

# annotated design sources, from the merged data
if ! verilator_coverage --annotate-min 1 --annotate "$out/annotated" "$out/merged/rtl.dat" >"$out/merged/annotate.log" 2>&1; then
  echo "coverage: verilator_coverage could not annotate"; cat "$out/merged/annotate.log"; exit 1
fi
echo "annotated sources in $out/annotated (lines starting with % were never reached)"

# cover points count wherever they are written, checkers and testbenches included
covers=$(grep -c "page"$'\x02'"v_user/" "$out/merged/all.dat")
covers_hit=$(grep "page"$'\x02'"v_user/" "$out/merged/all.dat" | grep -vc "' 0$")
echo "cover points in the design, checkers and testbenches: $covers_hit of $covers hit"

# the verdict
met=1
if awk -v p="$percent" -v g=$goal 'BEGIN { exit !(p < g) }'; then
  echo "goal NOT met: lines and branches at $percent%, below $goal%"; met=0
fi
if [ ${#unmeasured[@]} -gt 0 ]; then
  echo "goal NOT met: not measured by any run: ${unmeasured[*]}"; met=0
fi
if [ "$covers" -eq 0 ]; then
  echo "goal NOT met: there is no cover point, so the test plan's cover points are not measured"; met=0
elif [ "$covers_hit" -lt "$covers" ]; then
  echo "goal NOT met: $((covers - covers_hit)) cover points never hit"; met=0
fi
[ $met -eq 1 ] && echo "goal met: lines and branches at $percent%, every cover point hit"
[ $met -eq 1 ] || exit 2
