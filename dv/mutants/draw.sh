#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
work=${BUILD:-build}/mutants/draw
seed_base=lambarene-d2d-mutants
per_kind=15
add=0
only=""
files=()
since=""

usage() {
  echo "usage: dv/mutants/draw.sh [--add N [--kind control|data] [--file F ...] [--since REV]]" >&2
  exit 2
}

while [ $# -gt 0 ]; do
  case $1 in
    --add)
      [ $# -ge 2 ] && [[ $2 =~ ^[1-9][0-9]*$ ]] || usage
      add=$2
      shift 2
      ;;
    --kind)
      [ $# -ge 2 ] && [[ $2 =~ ^(control|data)$ ]] || usage
      only=$2
      shift 2
      ;;
    --file)
      [ $# -ge 2 ] && [ -f "$2" ] || usage
      files+=("$2")
      shift 2
      ;;
    --since)
      [ $# -ge 2 ] && git rev-parse -q --verify "$2^{commit}" >/dev/null || usage
      since=$2
      shift 2
      ;;
    *) usage ;;
  esac
done

# lines are drawn once
if [ -e "$table" ] && [ "$add" -eq 0 ]; then
  echo "draw.sh: $table exists and its lines stay drawn; use --add N to append rows" >&2
  exit 1
fi
if { [ -n "$only" ] || [ ${#files[@]} -gt 0 ] || [ -n "$since" ]; } && [ "$add" -eq 0 ]; then
  usage
fi
if [ ! -e "$table" ] && [ "$add" -gt 0 ]; then
  echo "draw.sh: no $table to append to" >&2
  exit 1
fi

if [ "$add" -eq 0 ]; then
  control=$per_kind
  data=$per_kind
  first=1
else
  control=$(((add + 1) / 2))
  data=$((add / 2))
  # a replacement takes the kind of the row it replaces
  if [ "$only" = control ]; then control=$add data=0; fi
  if [ "$only" = data ]; then control=0 data=$add; fi
  first=$(($(awk -F'\t' 'NR > 1 && $1 + 0 > max { max = $1 + 0 } END { print max + 0 }' "$table") + 1))
fi

rm -rf "$work"
mkdir -p "$work"
python3 dv/mutants/mutate.py list >"$work/candidates.tsv"

# a draw for new logic keeps to the given files and to the lines added since REV
if [ ${#files[@]} -gt 0 ]; then
  printf '%s\n' "${files[@]}" >"$work/files.txt"
  awk -F'\t' 'NR == FNR { keep[$1] = 1; next } $2 in keep' "$work/files.txt" "$work/candidates.tsv" \
    >"$work/kept.tsv"
  mv "$work/kept.tsv" "$work/candidates.tsv"
fi
if [ -n "$since" ]; then
  git diff --no-color -U0 "$since" -- rtl | awk '
    /^\+\+\+ / { file = substr($2, 3) }
    /^@@ / {
      split(substr($3, 2), range, ",")
      count = (2 in range) ? range[2] : 1
      for (n = range[1]; n < range[1] + count; n++) print file "\t" n
    }' >"$work/added.tsv"
  awk -F'\t' 'NR == FNR { keep[$1 "\t" $2] = 1; next } ($2 "\t" $3) in keep' "$work/added.tsv" \
    "$work/candidates.tsv" >"$work/kept.tsv"
  mv "$work/kept.tsv" "$work/candidates.tsv"
fi

# each draw has its own seed, named by its first id
random_source() {
  python3 -c 'import random, sys
random.seed(sys.argv[1])
sys.stdout.buffer.write(random.randbytes(1 << 22))' "$1" >"$2"
}

rows="$work/rows.tsv"
: >"$rows"
id=$first
for kind in control data; do
  count=$control
  [ "$kind" = data ] && count=$data
  [ "$count" -gt 0 ] || continue
  random_source "$seed_base-$first-$kind" "$work/random.$kind"
  awk -F'\t' -v kind="$kind" '$1 == kind' "$work/candidates.tsv" |
    shuf --random-source="$work/random.$kind" >"$work/shuffled.$kind"
  python3 dv/mutants/mutate.py pick --count "$count" --first-id "$id" --table "$table" \
    <"$work/shuffled.$kind" >>"$rows"
  id=$((first + $(wc -l <"$rows")))
done

if [ "$add" -eq 0 ]; then
  printf 'id\tfile\tline\tkind\told\tnew\ttest\tstatus\n' >"$work/table.tsv"
  cat "$rows" >>"$work/table.tsv"
  mv "$work/table.tsv" "$table"
else
  cat "$rows" >>"$table"
fi
echo "draw.sh: $(wc -l <"$rows") rows from id $first written to $table"
