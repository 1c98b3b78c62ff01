#!/bin/bash
# usage: dv/formal/run.sh [name ...]   (from the repository root)
set -u
BUILD=${BUILD:-build}
JOBS=${JOBS:-2}
TIMEOUT=${TIMEOUT:-1800}

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; exit 1; }
done
mkdir -p "$BUILD/formal"
OUT=$(cd "$BUILD/formal" && pwd)
rm -f "$OUT"/*.log "$OUT"/*.time
export OUT TIMEOUT

if [ $# -gt 0 ]; then
  names="$*"
else
  names=$(cd dv/formal && ls ./*.sby | sed -e 's#^\./##' -e 's/\.sby$//')
fi
[ -n "$names" ] || { echo "formal: no proofs in dv/formal"; exit 1; }

# the .sby files name their sources relative to dv/formal
start=$(date +%s)
# shellcheck disable=SC2016
printf '%s\n' $names | (cd dv/formal && xargs -P "$JOBS" -I{} sh -c '
  begin=$(date +%s)
  rm -rf "$OUT/{}"
  timeout -k 30 "$TIMEOUT" sby -f -d "$OUT/{}" {}.sby >"$OUT/{}.log" 2>&1
  echo $? $(($(date +%s) - begin)) >"$OUT/{}.time"')

pass=0
fail=0
for name in $names; do
  status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$OUT/$name.log" | tail -n 1)
  read -r rc seconds 2>/dev/null <"$OUT/$name.time" || rc=none
  mode=$(awk '$1 == "mode" { print $2 }' "dv/formal/$name.sby")
  depth=$(awk '$1 == "depth" { print $2 }' "dv/formal/$name.sby")
  case "$mode" in
    bmc) scope="bounded, depth ${depth:-20}" ;;
    cover) scope="every cover reached within depth ${depth:-20}" ;;
    *) scope="unbounded" ;;
  esac
  [ "$rc" = 124 ] || [ "$rc" = 137 ] && status="time-out after $TIMEOUT s"
  if [ "$status" = PASS ]; then
    pass=$((pass + 1))
    echo "PASS  $name ($scope, ${seconds} s)"
  else
    fail=$((fail + 1))
    echo "FAIL  $name: ${status:-no verdict, time-out or crash} (see $OUT/$name.log)"
  fi
done
echo "run time $(($(date +%s) - start)) s at JOBS=$JOBS"
echo "$pass passed, $fail failed"
[ $fail = 0 ]
