#!/bin/sh
# builds every unit bench and the top-level testbench, runs dv/tests/list.txt
# tests named in dv/tests/known_fail.txt are run and reported but do not fail the suite
set -u
BUILD=${BUILD:-build}
JOBS=${JOBS:-4}
VERILATOR=${VERILATOR:-verilator}
SIMFLAGS="--binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal
 -Irtl/include -Idv/tb -Idv/sva --build-jobs $JOBS -CFLAGS -O1"
pass=0
fail=0
xfail=0
failed=""
mkdir -p "$BUILD/test"

known() {
  [ -f dv/tests/known_fail.txt ] && grep -qx "$1" dv/tests/known_fail.txt
}

record() {
  name=$1
  log=$2
  if grep -q -e '^PASS$' -e '^TEST PASSED' "$log" &&
    ! grep -q -e '%Error' -e '%Fatal' -e '%Warning.*[Aa]ssert' "$log"; then
    pass=$((pass + 1))
    echo "PASS  $name"
  elif known "$name"; then
    xfail=$((xfail + 1))
    echo "XFAIL $name (known issue)"
  else
    fail=$((fail + 1))
    failed="$failed $name"
    echo "FAIL  $name (see $log)"
  fi
}

# unit benches
for dir in dv/unit/*/; do
  [ -f "$dir/files.f" ] || continue
  unit=$(basename "$dir")
  obj="$BUILD/test/unit_$unit"
  log="$BUILD/test/unit_$unit.log"
  if $VERILATOR $SIMFLAGS --top-module "tb_$unit" -f "$dir/files.f" --Mdir "$obj" -o sim \
      >"$obj.build.log" 2>&1; then
    timeout 600 "$obj/sim" +verilator+rand+reset+2 +verilator+seed+1 >"$log" 2>&1
  else
    echo "build failed" >"$log"
  fi
  record "unit_$unit" "$log"
done

# top-level tests
obj="$BUILD/test/top"
if $VERILATOR $SIMFLAGS --top-module tb_spw_l1d -f rtl/spw_l1d_train.f -f dv/tb/files.f \
    dv/model/*.c --Mdir "$obj" -o sim >"$obj.build.log" 2>&1; then
  built=1
else
  built=0
  echo "top-level testbench did not build (see $obj.build.log)"
fi
while read -r name args; do
  case "$name" in ''|'#'*) continue ;; esac
  log="$BUILD/test/$name.log"
  if [ $built = 1 ]; then
    # shellcheck disable=SC2086
    timeout 900 "$obj/sim" +verilator+rand+reset+2 $args >"$log" 2>&1
  else
    echo "build failed" >"$log"
  fi
  grep -h "^MEASURE" "$log" 2>/dev/null
  record "$name" "$log"
done <dv/tests/list.txt

echo "known failures: $xfail"
[ -n "$failed" ] && echo "failed:$failed"
echo "$pass passed, $fail failed"
[ $fail = 0 ]
