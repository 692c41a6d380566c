# timed FILE CMD...: runs CMD and writes its wall seconds, processor seconds
# (user, system) and peak memory in KB to FILE
timed() {
  local file=$1
  shift
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -o "$file" -f "%e %U %S %M" "$@"
  else
    local start=$SECONDS rc=0
    "$@" || rc=$?
    echo "$((SECONDS - start)) - - -" >"$file"
    return $rc
  fi
}
