#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
out=${BUILD:-build}/mutants
jobs=${JOBS:-$(nproc)}
limit=${TIMEOUT:-1200}
passed=${BUILD:-build}/logs/results.txt
record=0
wanted=()

usage() {
  echo "usage: dv/mutants/run.sh [--record] [id ...]" >&2
  exit 2
}

for arg in "$@"; do
  case $arg in
    --record) record=1 ;;
    [0-9]*) wanted+=("$arg") ;;
    *) usage ;;
  esac
done

[ -f "$table" ] || { echo "run.sh: no $table, run dv/mutants/draw.sh first"; exit 1; }

# same build flags and plusargs as the regular test run, fewer compile jobs per build
VJOBS=${VJOBS:-2}
flags=()
eval "$(sed -n '/^flags=(/,/)$/p' dv/run_tests.sh)"
plusargs=$(sed -n 's/.*timeout [0-9]* "\$bin" \(.*\) "\$@".*/\1/p' dv/run_tests.sh)
if [ ${#flags[@]} -eq 0 ] || [ -z "$plusargs" ]; then
  echo "run.sh: cannot read the build flags and plusargs from dv/run_tests.sh"
  exit 1
fi

# the verilator runtime objects come from the cache of make test
if command -v ccache >/dev/null; then
  flags+=(-MAKEFLAGS OBJCACHE=ccache)
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "${BUILD:-build}")/ccache}
fi

# at most two waivers, each with a reason
declare -A waived=()
if [ -f "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    [ "$id" = id ] || [ -z "$id" ] && continue
    if [ -z "${reason// /}" ]; then
      echo "run.sh: waiver for mutant $id has no reason"
      exit 1
    fi
    waived[$id]=$reason
  done <"$waivers"
fi
if [ ${#waived[@]} -gt 2 ]; then
  echo "run.sh: ${#waived[@]} waivers, at most two are allowed"
  exit 1
fi

# test label to file list, top module and plusargs
resolve() {
  local label=$1 name seed rest
  if [ -f "dv/unit/$label.f" ]; then
    echo "dv/unit/$label.f|$label|"
    return 0
  fi
  while read -r name seed rest; do
    [ -z "${name:-}" ] || [ "${name:0:1}" = "#" ] && continue
    if [ "top_${name}_${seed}" = "$label" ]; then
      echo "dv/tb/lbn_top_tb.f|lbn_top_tb|+test=$name +seed=$seed $rest"
      return 0
    fi
  done < <(cat dv/tests/cases/top_tests*.txt)
  return 1
}

# pass, fail or time-out of one simulation, judged as dv/run_tests.sh does
simulate() {
  local dir=$1 log=$2 extra=$3
  # shellcheck disable=SC2086
  (cd "$dir" && timeout "$limit" obj/sim $plusargs $extra) >"$log" 2>&1
  local rc=$?
  [ $rc -eq 124 ] && return 2
  if [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
    return 0
  fi
  return 1
}

build() {
  local dir=$1 list=$2 top=$3 log=$4
  (cd "$dir" && verilator "${flags[@]}" --top-module "$top" -Mdir obj -o sim -f "$list") \
    >"$log" 2>&1
}

baseline() {
  local label=$1 list top extra dir
  # a pass of make test on these same sources stands for the baseline
  if [ -f "$passed" ] && grep -qx "$label PASS" "$passed" && [ -z "$(find rtl dv -newer "$passed" | head -1)" ]; then
    echo PASS >"$out/results/base.$label"
    return 0
  fi
  IFS='|' read -r list top extra <<<"$(resolve "$label")"
  dir=$out/base/$label
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$out/tree/rtl" "$out/tree/dv" "$dir"/
  if ! build "$dir" "$list" "$top" "$out/logs/base.$label.build.log"; then
    echo NO-BUILD >"$out/results/base.$label"
  else
    simulate "$dir" "$out/logs/base.$label.log" "$extra"
    case $? in
      0) echo PASS >"$out/results/base.$label" ;;
      2) echo TIMEOUT >"$out/results/base.$label" ;;
      *) echo FAIL >"$out/results/base.$label" ;;
    esac
  fi
  rm -rf "$dir"
}

mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 label=$6 above=$7 below=$8 list top extra dir status
  IFS='|' read -r list top extra <<<"$(resolve "$label")"
  dir=$out/work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$out/tree/rtl" "$out/tree/dv" "$dir"/
  python3 dv/mutants/mutate.py apply --root "$dir" --file "$file" --line "$line" \
    --old="$old" --new="$new" --above="$above" --below="$below" 2>"$out/logs/$id.apply.log"
  case $? in
    0)
      if ! build "$dir" "$list" "$top" "$out/logs/$id.build.log"; then
        status=NO-BUILD
      else
        simulate "$dir" "$out/logs/$id.log" "$extra"
        case $? in
          0) status=SURVIVED ;;
          2) status=TIMEOUT ;;
          *) status=KILLED ;;
        esac
      fi
      ;;
    3) status=LINE-GONE ;;
    4) status=AMBIGUOUS ;;
    *) status=ERROR ;;
  esac
  echo "$status" >"$out/results/$id"
  rm -rf "$dir"
}

rm -rf "$out/results" "$out/logs" "$out/work" "$out/base" "$out/tree"
mkdir -p "$out/results" "$out/logs" "$out/work" "$out/tree"

# one snapshot of the sources serves the baselines and every mutant
cp -r rtl dv "$out/tree"/

rows=()
retired_rows=()
declare -A labels=()
while IFS=$'\t' read -r id file line kind old new test status above below; do
  [ "$id" = id ] && continue
  [ -z "$id" ] && continue
  if [ ${#wanted[@]} -gt 0 ] && [[ ! " ${wanted[*]} " =~ \ $id\  ]]; then
    continue
  fi
  if [ "$status" = retired ]; then
    retired_rows+=("$id $file:$line")
    continue
  fi
  if [ -z "${above:-}" ] || [ -z "${below:-}" ]; then
    echo "run.sh: mutant $id has no recorded neighbours"
    exit 1
  fi
  if ! resolve "$test" >/dev/null; then
    echo "run.sh: mutant $id names an unknown test $test"
    exit 1
  fi
  rows+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test"$'\t'"$above"$'\t'"$below")
  labels[$test]=1
done <"$table"
[ ${#rows[@]} -gt 0 ] || { echo "run.sh: no mutant selected"; exit 1; }

# every row is placed before anything is built, so a lost line shows at once
misplaced=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new test above below <<<"$row"
  if ! note=$(python3 dv/mutants/mutate.py apply --dry-run --root "$out/tree" --file "$file" \
    --line "$line" --old="$old" --new="$new" --above="$above" --below="$below" 2>&1); then
    echo "run.sh: mutant $id cannot be placed: $note"
    misplaced=$((misplaced + 1))
  fi
done
[ $misplaced -eq 0 ] || echo "run.sh: $misplaced rows cannot be placed, the other rows still run"

# every test must also pass unmutated, or its kills mean nothing
for label in "${!labels[@]}"; do
  baseline "$label" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done

for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new test above below <<<"$row"
  mutant "$id" "$file" "$line" "$old" "$new" "$test" "$above" "$below" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait

killed=0
survived=0
retired=0
broken=0
declare -A result=()
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line old new test _ <<<"$row"
  base=$(cat "$out/results/base.$test" 2>/dev/null || echo MISSING)
  status=$(cat "$out/results/$id" 2>/dev/null || echo ERROR)
  if [ "$base" != PASS ] && [ "$status" != LINE-GONE ] && [ "$status" != AMBIGUOUS ] && [ "$status" != NO-BUILD ]; then
    status="UNCHECKED"
  fi
  note=$(cat "$out/logs/$id.apply.log" 2>/dev/null)
  case $status in
    KILLED) killed=$((killed + 1)) ;;
    SURVIVED | TIMEOUT)
      survived=$((survived + 1))
      if [ -n "${waived[$id]:-}" ]; then note="$note waived: ${waived[$id]}"; else broken=$((broken + 1)); fi
      ;;
    LINE-GONE | AMBIGUOUS | NO-BUILD) retired=$((retired + 1)) ;;
    UNCHECKED)
      note="$note $test is $base without a mutant"
      broken=$((broken + 1))
      ;;
    *) broken=$((broken + 1)) ;;
  esac
  result[$id]=$status
  printf '%-4s %-9s %-18s %s:%s %s\n' "$id" "$status" "$test" "$file" "$line" "$note"
done

if [ $record -eq 1 ]; then
  awk -F'\t' -v OFS='\t' -v list="$(for id in "${!result[@]}"; do printf '%s=%s ' "$id" "${result[$id]}"; done)" '
    BEGIN { n = split(list, items, " "); for (i = 1; i <= n; i++) { split(items[i], kv, "="); s[kv[1]] = tolower(kv[2]) } }
    NR > 1 && ($1 in s) { $8 = s[$1] }
    { print }' "$table" >"$out/table.tsv" && mv "$out/table.tsv" "$table"
fi

for row in "${retired_rows[@]}"; do
  printf '%-4s %-9s %s\n' "${row%% *}" RETIRED "${row#* }"
done
[ $retired -eq 0 ] || echo "line gone, ambiguous or no build: $retired, retire these rows and draw replacements"
echo "$killed killed, $survived survived, ${#retired_rows[@]} retired rows not run"
rm -rf "$out/tree"
[ $broken -eq 0 ] && [ $retired -eq 0 ]
