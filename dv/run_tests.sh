#!/bin/sh
# builds every unit bench and both top-level testbenches, then runs the unit
# benches and the tests of dv/tests/list.txt and dv/tests/list_infer.txt.
# tests named in dv/tests/known_fail.txt are run and reported but do not
# fail the suite.
set -u
BUILD=${BUILD:-build}
JOBS=${JOBS:-4}
VERILATOR=${VERILATOR:-verilator}
SIMFLAGS="-f dv/sim.f --build-jobs 2"
out="$BUILD/test"
mkdir -p "$out"
export VERILATOR SIMFLAGS out

# one line per simulation: name, bench, file lists
: >"$out/builds.txt"
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ -f "$dir/files.f" ] && echo "unit_$unit tb_$unit -f $dir/files.f" >>"$out/builds.txt"
done
model=$(echo dv/model/*.c)
echo "top_train tb_spw_l1d -f rtl/spw_l1d_train.f -f dv/sva/train.f -f dv/tb/files.f $model" \
  >>"$out/builds.txt"
echo "top_infer tb_spw_l1d_infer -f rtl/spw_l1d_infer.f -f dv/sva/infer.f -f dv/tb/infer/files.f $model" \
  >>"$out/builds.txt"

# build in parallel
# shellcheck disable=SC2016
xargs -P "$JOBS" -L 1 sh -c '
  name=$0
  bench=$1
  shift
  if $VERILATOR $SIMFLAGS --top-module "$bench" "$@" --Mdir "$out/$name" -o sim \
      >"$out/$name.build.log" 2>&1; then
    echo "built $name"
  else
    echo "BUILD FAILED $name (see $out/$name.build.log)"
  fi' <"$out/builds.txt"

# one line per run: test name, simulation, plusargs
: >"$out/runs.txt"
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ -f "$dir/files.f" ] && echo "unit_$unit unit_$unit +verilator+seed+1" >>"$out/runs.txt"
done
for triple in "top_train dv/tests/list.txt train" "top_infer dv/tests/list_infer.txt infer"; do
  set -- $triple
  if [ -f "$2" ]; then
    grep -v '^#' "$2" | grep . | while read -r name args; do
      echo "${3}_$name $1 $args" >>"$out/runs.txt"
    done
  else
    echo "missing_list_$1 none" >>"$out/runs.txt"
  fi
done

# run in parallel, each with random initial state
# shellcheck disable=SC2016
xargs -P "$JOBS" -L 1 sh -c '
  name=$0
  sim=$1
  shift
  if [ -x "$out/$sim/sim" ]; then
    timeout 900 "$out/$sim/sim" +verilator+rand+reset+2 "$@" >"$out/$name.log" 2>&1
  else
    echo "not built" >"$out/$name.log"
  fi' <"$out/runs.txt"

# verdicts in list order
pass=0
fail=0
xfail=0
failed=""
while read -r name sim args; do
  log="$out/$name.log"
  grep -h "^MEASURE" "$log" 2>/dev/null
  if grep -q -e '^PASS$' -e '^TEST PASSED' "$log" &&
    ! grep -q -e '%Error' -e '%Fatal' -e 'Assertion failed' "$log"; then
    pass=$((pass + 1))
    echo "PASS  $name"
  elif [ -f dv/tests/known_fail.txt ] && grep -qx "$name" dv/tests/known_fail.txt; then
    xfail=$((xfail + 1))
    echo "XFAIL $name (known issue, see $log)"
  else
    fail=$((fail + 1))
    failed="$failed $name"
    echo "FAIL  $name (see $log)"
  fi
done <"$out/runs.txt"

echo "known failures: $xfail"
[ -n "$failed" ] && echo "failed:$failed"
echo "$pass passed, $fail failed"
[ $fail = 0 ]
