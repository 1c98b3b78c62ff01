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

# top-level tests, one simulation per build
run_list() {
  bench=$1
  top=$2
  files=$3
  list=$4
  checkers=$5
  obj="$BUILD/test/$top"
  if [ ! -f "$list" ]; then
    fail=$((fail + 1))
    failed="$failed $list"
    echo "FAIL  $list is missing"
    return 0
  fi
  if $VERILATOR $SIMFLAGS --top-module "$bench" -f "rtl/$top.f" -f "$checkers" -f "$files" \
      dv/model/*.c --Mdir "$obj" -o sim >"$obj.build.log" 2>&1; then
    built=1
  else
    built=0
    echo "testbench of $top did not build (see $obj.build.log)"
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
  done <"$list"
}

run_list tb_spw_l1d spw_l1d_train dv/tb/files.f dv/tests/list.txt dv/sva/train.f
run_list tb_spw_l1d_infer spw_l1d_infer dv/tb/infer/files.f dv/tests/list_infer.txt dv/sva/infer.f

echo "known failures: $xfail"
[ -n "$failed" ] && echo "failed:$failed"
echo "$pass passed, $fail failed"
[ $fail = 0 ]
