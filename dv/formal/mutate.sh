#!/usr/bin/env bash
# each faulty copy of the tracker must fail the tracker job
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/formal/trk_mutants.tsv
job=dv/formal/trk_exactly_once.sby
out=${BUILD:-build}/formal/mutants
limit=${TIMEOUT:-3600}
command -v sby >/dev/null || { echo "mutate: sby not found"; exit 1; }
[ -f "$table" ] || { echo "mutate: no $table"; exit 1; }
mkdir -p "$out"

caught=0
missed=0
while IFS=$'\t' read -r id fault task old new; do
  [ "$id" = id ] && continue
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"

  # the fault text must match exactly once, so a changed tracker stops the run
  if ! python3 - "$old" "$new" rtl/lbn_trk_host.sv "$dir/lbn_trk_host.sv" <<'PY'
import sys
old, new, src, dst = sys.argv[1:5]
old = old.replace("\\n", "\n")
new = new.replace("\\n", "\n")
text = open(src).read()
if text.count(old) != 1:
    sys.exit("found %d times" % text.count(old))
open(dst, "w").write(text.replace(old, new))
PY
  then
    echo "FAIL  mutant $id: fault text not found once in rtl/lbn_trk_host.sv"
    missed=$((missed + 1))
    continue
  fi
  # a counterexample is not written out, since its trace takes longer than the search
  sed -e "s#^rtl/lbn_trk_host.sv\$#$dir/lbn_trk_host.sv#" -e '/^multiclock off$/a vcd off' "$job" \
    >"$dir/job.sby"

  # only the task that must catch the fault is run, to keep the time down
  timeout "$limit" sby -f --prefix "$dir/run" "$dir/job.sby" "$task" >"$dir/run.log" 2>&1
  verdicts=$(cat "$dir/run_$task/status" 2>/dev/null | awk '{ print $1 }' | sort -u | tr '\n' ' ')
  if grep -qw FAIL <<<"$verdicts"; then
    echo "PASS  mutant $id caught by $task ($fault)"
    caught=$((caught + 1))
  else
    echo "FAIL  mutant $id missed ($fault): ${verdicts:-no status}"
    missed=$((missed + 1))
  fi
done <"$table"
echo "$caught caught, $missed missed"
[ $missed -eq 0 ] && [ $caught -gt 0 ]
