#!/usr/bin/env bash
# merges the coverage data of every run, sums it per design file and lists the cover points
set -uo pipefail
cd "$(dirname "$0")/../.."

out=${1:-${BUILD:-build}/coverage}
goal=90
shopt -s nullglob
dats=("$out"/dat/*.dat)
[ ${#dats[@]} -gt 0 ] || { echo "coverage: no data in $out/dat"; exit 1; }
rm -rf "$out/merged" "$out/annotated"
mkdir -p "$out/merged/files"
sep=$'\x01'

# every data line is a header or a point with a file, a line and a count
for dat in "${dats[@]}"; do
  if ! awk -v sep="$sep" '
      NR == 1 && $0 == "# SystemC::Coverage-3" { next }
      /^C '\''.*'\'' [0-9]+$/ && index($0, sep "f\002") && index($0, sep "l\002") { points++; next }
      { printf "coverage: %s line %d cannot be parsed\n", FILENAME, NR; bad = 1; exit }
      END { if (!bad && !points) { printf "coverage: %s holds no point\n", FILENAME; bad = 1 } exit bad }' "$dat"; then
    exit 1
  fi
done

# Verilator keeps the hierarchy of a run and the parameter set of a module in
# the key, so the same source point reached from two testbenches, two
# instances or two specializations would count several times. Both are
# removed before the merge, so a point counts as hit when any run hit it.
for dat in "${dats[@]}"; do
  perl -pe "s/\x01h\x02[^']*'/'/; s/(\x01page\x02[^\x01']*?)__[^\x01']*/\$1/" "$dat" >"$out/merged/$(basename "$dat")"
done
if ! verilator_coverage --write "$out/merged/all.dat" "$out"/merged/*.dat >"$out/merged/write.log" 2>&1; then
  echo "coverage: verilator_coverage could not merge the data"; cat "$out/merged/write.log"; exit 1
fi

# the design files, without the bound checkers
design=()
for f in rtl/*.sv; do
  [ "${f%_chk.sv}" = "$f" ] && design+=("$f")
done
{ echo "# SystemC::Coverage-3"; for f in "${design[@]}"; do grep -F "${sep}f"$'\x02'"$f$sep" "$out/merged/all.dat"; done; } \
  >"$out/merged/design.dat"

# exclusions, a line range or a whole file, each with its reason
table=dv/coverage/exclusions.txt
[ -f "$table" ] || { echo "coverage: $table not found"; exit 1; }
if ! awk '/^#/ || /^[ \t]*$/ { next }
    NF < 3 || ($2 !~ /^[0-9]+-[0-9]+$/ && $2 != "file") || $1 !~ /^rtl\/[a-z0-9_]+\.sv$/ {
      print "coverage: bad exclusion line, expected file, range or \"file\", and reason: " $0; bad = 1 }
    END { exit bad }' "$table"; then
  exit 1
fi
mapfile -t whole < <(awk '!/^#/ && $2 == "file" { print $1 }' "$table")
if ! awk -v sep="$sep" -v dropfile="$out/merged/excluded.dat" '
    FILENAME == ARGV[1] {
      if ($0 ~ /^#/ || $0 ~ /^[ \t]*$/ || $2 == "file") next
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
    END { printf "%d points excluded\n", dropped > "/dev/stderr" }' \
    "$table" "$out/merged/design.dat" >"$out/merged/rtl.dat" 2>"$out/merged/exclude.log"; then
  cat "$out/merged/exclude.log"; exit 1
fi

# hit and total of one type from the summary of verilator_coverage, which must
# hold nothing but the lines below
summary() {
  awk -v type="$2" '
    /^Coverage Summary:$/ || /^Annotation Summary:$/ || /^See lines with / { next }
    /^  lines with all attached points covered *: *[0-9.]+% *\( *[0-9]+\/ *[0-9]+\)$/ { next }
    /^  [a-z_]+ *: *[0-9.]+% *\( *[0-9]+\/ *[0-9]+\)$/ {
      if ($1 == type) { pair = $0; sub(/^[^(]*\(/, "", pair); sub(/\).*$/, "", pair); gsub(/ /, "", pair)
        split(pair, n, "/"); print n[1], n[2]; found = 1 }
      next }
    { print "coverage: cannot parse verilator_coverage output: " $0 > "/dev/stderr"; bad = 1 }
    END { exit (bad || !found) }' "$1"
}

printf '%-22s %11s %11s %7s  %s\n' file lines branches percent testbenches
fail=0
hit_total=0
point_total=0
for f in "${design[@]}"; do
  name=$(basename "$f" .sv)
  users=$(grep -lx "$f" "$out"/lists/*.f 2>/dev/null | xargs -r -n1 basename | sed 's/\.f$//' | paste -sd, -)
  data="$out/merged/files/$name.dat"
  { echo "# SystemC::Coverage-3"; grep -F "${sep}f"$'\x02'"$f$sep" "$out/merged/rtl.dat"; } >"$data"
  points=$(grep -c "^C '" "$data")
  reason=""
  for w in "${whole[@]}"; do [ "$w" = "$f" ] && reason=excluded; done
  if [ -z "$users" ]; then
    printf '%-22s %11s %11s %7s  %s\n' "$name" - - - "FAIL, in no testbench that ran"
    fail=1
    continue
  fi
  if [ "$points" -eq 0 ]; then
    if [ -n "$reason" ]; then
      printf '%-22s %11s %11s %7s  %s\n' "$name" - - - "no point, excluded by $table"
    else
      printf '%-22s %11s %11s %7s  %s\n' "$name" 0/0 0/0 - "FAIL, no point in $users"
      fail=1
    fi
    continue
  fi
  if [ -n "$reason" ]; then
    printf '%-22s %11s %11s %7s  %s\n' "$name" - - - "FAIL, excluded as a file without points but has $points"
    fail=1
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
  percent=$(awk -v h=$hit -v a=$all 'BEGIN { printf "%.1f", 100 * h / a }')
  verdict=$users
  if awk -v h=$hit -v a=$all -v g=$goal 'BEGIN { exit !(100 * h < g * a) }'; then
    verdict="FAIL, below $goal%, $users"
    fail=1
  fi
  printf '%-22s %11s %11s %6s%%  %s\n' "$name" "$line_hit/$line_all" "$branch_hit/$branch_all" "$percent" "$verdict"
done
[ "$point_total" -gt 0 ] || { echo "coverage: no line or branch point in the design files"; exit 1; }
echo "design: $hit_total of $point_total line and branch points hit," \
  "$(awk -v h=$hit_total -v a=$point_total 'BEGIN { printf "%.1f", 100 * h / a }')%, $(cat "$out/merged/exclude.log") by $table"

# annotated design sources, from the merged data
if ! verilator_coverage --annotate-min 1 --annotate "$out/annotated" "$out/merged/rtl.dat" >"$out/merged/annotate.log" 2>&1; then
  echo "coverage: verilator_coverage could not annotate"; cat "$out/merged/annotate.log"; exit 1
fi
echo "annotated sources in $out/annotated (lines starting with % were never reached)"

# cover points of the checkers and the testbenches, by name, with the runs that reached them
echo
printf '%-28s %10s  %-34s %s\n' "cover point" count source runs
grep "page"$'\x02'"v_user/" "$out/merged/all.dat" | awk -v sep="$sep" '
    { match($0, sep "o\002[^" sep "\047]*"); name = substr($0, RSTART + 3, RLENGTH - 3)
      match($0, sep "f\002[^" sep "]*"); file = substr($0, RSTART + 3, RLENGTH - 3)
      match($0, sep "l\002[0-9]+"); line = substr($0, RSTART + 3, RLENGTH - 3)
      print name, file ":" line, $NF }' | sort >"$out/merged/covers.txt"
for dat in "$out"/merged/*.dat; do
  run=$(basename "$dat" .dat)
  case $run in all | design | rtl | excluded) continue ;; esac
  grep "page"$'\x02'"v_user/" "$dat" | awk -v sep="$sep" -v run="$run" '$NF > 0 {
      match($0, sep "o\002[^" sep "\047]*"); print substr($0, RSTART + 3, RLENGTH - 3), run }'
done | sort -u >"$out/merged/cover_runs.txt"
covers=0
covers_hit=0
while read -r name where count; do
  covers=$((covers + 1))
  runs=$(awk -v n="$name" '$1 == n { print $2 }' "$out/merged/cover_runs.txt" | paste -sd, -)
  if [ "$count" -gt 0 ]; then
    covers_hit=$((covers_hit + 1))
    printf '%-28s %10s  %-34s %s\n' "$name" "$count" "$where" "$runs"
  else
    printf '%-28s %10s  %-34s %s\n' "$name" "$count" "$where" "FAIL, never reached"
    fail=1
  fi
done <"$out/merged/covers.txt"
if [ "$(cut -d' ' -f1 "$out/merged/covers.txt" | sort | uniq -d | wc -l)" -gt 0 ]; then
  echo "coverage: cover point names used twice: $(cut -d' ' -f1 "$out/merged/covers.txt" | sort | uniq -d | paste -sd' ' -)"
  fail=1
fi
echo "cover points: $covers_hit of $covers reached"
[ "$covers" -gt 0 ] || { echo "goal NOT met: no cover point in the data"; fail=1; }

if [ $fail -ne 0 ]; then
  echo "goal NOT met, see the lines marked FAIL"
  exit 2
fi
echo "goal met: every design file at $goal% or more of its line and branch points, every cover point reached"
