#!/bin/sh
# translate, build and check every protocol model, or the ones named
set -u

here=$(cd "$(dirname "$0")" && pwd)
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT INT TERM

default=$(for m in "$here"/*.m; do basename "$m" .m; done)
models=${*:-$default}
status=0

for name in $models; do
  log="$work/$name.log"

  if ! rumur --quiet --output "$work/$name.c" "$here/$name.m" > "$log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$work/$name" "$work/$name.c" -lpthread >> "$log" 2>&1; then
    echo "$name: FAIL, does not build"
    cat "$log"
    status=1
    continue
  fi

  start=$(date +%s)
  "$work/$name" > "$log" 2>&1
  result=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

  # the verifier exits non-zero on any error, deadlock or uncovered cover
  if [ "$result" -eq 0 ] && grep -q 'No error found' "$log" && ! grep -q 'not hit' "$log"; then
    echo "$name: PASS, ${states:-?} states, ${seconds} s"
  else
    echo "$name: FAIL, ${states:-?} states, ${seconds} s"
    grep -v 'states explored in' "$log" | grep -v ':Undefined$'
    status=1
  fi
done

exit $status
