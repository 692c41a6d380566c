#!/bin/sh
# translate, build and check every protocol model, or the ones named
# (a name may carry one constant override, as in quiesce:LIVE_TRAFFIC=true,
# and a constant set to false also drops the lines tagged "-- needs CONSTANT")
set -u

here=$(cd "$(dirname "$0")" && pwd)
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT INT TERM

models=${*:-"replay quiesce quiesce:LIVE_TRAFFIC=true quiesce:HOT_RESET=false"}
status=0
count=0

for entry in $models; do
  count=$((count + 1))
  name=${entry%%:*}
  base="$work/model$count"
  log="$base.log"

  if [ "$entry" = "$name" ]; then
    cp "$here/$name.m" "$base.m"
  else
    override=${entry#*:}
    constant=${override%%=*}
    value=${override#*=}
    sed "s/^\([[:space:]]*$constant:\).*;/\1 $value;/" "$here/$name.m" > "$base.m"
    if ! grep -q "^[[:space:]]*$constant: $value;" "$base.m"; then
      echo "$entry: FAIL, no constant $constant"
      status=1
      continue
    fi

    # covers that the switched-off feature alone reaches
    if [ "$value" = false ]; then
      sed -i "/-- needs $constant\$/d" "$base.m"
    fi
  fi

  if ! rumur --quiet --output "$base.c" "$base.m" > "$log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$base" "$base.c" -lpthread >> "$log" 2>&1; then
    echo "$entry: FAIL, does not build"
    cat "$log"
    status=1
    continue
  fi

  start=$(date +%s)
  "$base" > "$log" 2>&1
  result=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

  # the verifier exits non-zero on any error, deadlock or uncovered cover
  if [ "$result" -eq 0 ] && grep -q 'No error found' "$log" && ! grep -q 'not hit' "$log"; then
    echo "$entry: PASS, ${states:-?} states, ${seconds} s"
  else
    echo "$entry: FAIL, ${states:-?} states, ${seconds} s"
    grep -v -e 'states explored in' -e 'further liveness' -e ':Undefined$' "$log"
    status=1
  fi
done

exit $status
