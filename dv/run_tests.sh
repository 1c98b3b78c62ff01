#!/bin/sh
# usage: dv/run_tests.sh [suite | report | build NAME | run NAME]
set -u
BUILD=${BUILD:-build}
JOBS=${JOBS:-4}
VERILATOR=${VERILATOR:-verilator}
TIMEOUT=${TIMEOUT:-1800}
mkdir -p "$BUILD/test"
out=$(cd "$BUILD/test" && pwd)

# every build goes through ccache, so that a mutant recompiles only what it changed
export OBJCACHE=ccache
export CCACHE_DIR=${CCACHE_DIR:-$(cd "$BUILD" && pwd)/ccache}
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_NOHASHDIR=1
export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-8G}

benches() {
  model=$(echo dv/model/*.c)
  echo "top_train tb_spw_l1d -f rtl/spw_l1d_train.f -f dv/sva/train.f -f dv/tb/files.f $model"
  echo "top_infer tb_spw_l1d_infer -f rtl/spw_l1d_infer.f -f dv/sva/infer.f -f dv/tb/infer/files.f $model"
  for dir in dv/unit/*/; do
    unit=$(basename "$dir")
    [ -f "$dir/files.f" ] && echo "unit_$unit tb_$unit -f $dir/files.f"
    [ -f "$dir/files_macros.f" ] && echo "unit_${unit}_macros tb_$unit -f $dir/files_macros.f"
  done
}

runs() {
  for dir in dv/unit/*/; do
    unit=$(basename "$dir")
    [ -f "$dir/files.f" ] && echo "unit_$unit unit_$unit +verilator+seed+1"
    [ -f "$dir/files_macros.f" ] && echo "unit_${unit}_macros unit_${unit}_macros +verilator+seed+1"
  done
  for triple in "top_train dv/tests/list.txt train" "top_infer dv/tests/list_infer.txt infer"; do
    set -- $triple
    if [ -f "$2" ]; then
      grep -v '^#' "$2" | grep . | while read -r name args; do
        echo "${3}_$name $1 $args"
      done
    else
      echo "missing_list_$1 none"
    fi
  done
}

# one bench, with assertions and coverage, as make test, make coverage and the mutants build it
build() {
  set -- $(benches | awk -v name="$1" '$1 == name')
  [ $# -gt 0 ] || return 1
  name=$1
  bench=$2
  shift 2
  rm -rf "${out:?}/$name"
  $VERILATOR -f dv/sim.f --build-jobs 2 --output-groups 0 \
    --coverage-line --coverage-user dv/coverage_waivers.vlt \
    --top-module "$bench" "$@" --Mdir "$out/$name" -o sim >"$out/$name.build.log" 2>&1
}

# one test from random initial state; the log ends with its wall time
run() {
  name=$1
  line=$(runs | awk -v name="$name" '$1 == name { $1 = ""; print }')
  log="$out/$name.log"
  [ -n "$line" ] || { echo "no run $name" >"$log"; return; }
  set -- $line
  sim=$1
  shift
  if [ ! -x "$out/$sim/sim" ]; then
    echo "not built (see $out/$sim.build.log)" >"$log"
    return
  fi
  mkdir -p "$out/dat"
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$TIMEOUT" "$out/$sim/sim" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$out/dat/$name.dat" ${PLUSARGS:-} "$@" >"$log" 2>&1
  status=$?
  [ $status = 124 ] && echo "TIMEOUT after $TIMEOUT s" >>"$log"
  echo "wall $(($(date +%s) - start)) s" >>"$log"
}

# the failure line that dv/tests/known_fail.txt lists for a run, if any
expected_failure() {
  [ -f dv/tests/known_fail.txt ] || return 0
  awk -v name="$1" '$1 == name { sub(/^[^ ]+ +/, ""); print; exit }' dv/tests/known_fail.txt
}

# A listed run is a known failure only if it ran to its end and its one
# failure line is the one listed. A listed run that passes fails the suite,
# so that the list stays true.
verdict() {
  log="$out/$1.log"
  expected=$(expected_failure "$1")
  if [ ! -f "$log" ] || grep -q -e '%Error' -e '%Fatal' -e 'Assertion failed' -e '^TIMEOUT' "$log"; then
    echo fail
  elif grep -q -e '^PASS$' -e '^TEST PASSED' "$log" && ! grep -q '^FAIL' "$log"; then
    if [ -n "$expected" ]; then echo xpass; else echo pass; fi
  elif [ -n "$expected" ] && grep -q '^TEST FAILED ' "$log" &&
    ! grep -q -e '^MISSED' -e 'watchdog' "$log" &&
    [ "$(grep -c '^FAIL' "$log")" = 1 ] && grep -qxF "$expected" "$log"; then
    echo xfail
  else
    echo fail
  fi
}

# every build and run as one make graph, so that a bench's tests start as soon as it is built.
# Runs start longest first by the times of the previous run where there is one, else in list
# order, which starts the unit benches first and so the long front-end build.
suite() {
  rm -f "$out/suite.done" "$out"/*.log "$out/results.txt"
  rm -rf "$out/dat"
  mkdir -p "$out/dat"
  runs >"$out/runs.txt"
  touch "$out/times.txt"
  order=$(awk 'FILENAME == ARGV[1] { seconds[$1] = $2; next }
    { print ($1 in seconds ? seconds[$1] : 1000), FNR, $1 }' \
    "$out/times.txt" "$out/runs.txt" | sort -k1,1nr -k2,2n | awk '{ print $3 }')
  {
    echo "all: $(echo "$order" | sed 's/^/run./' | tr '\n' ' ')"
    benches | while read -r name bench args; do
      printf 'build.%s:\n\t-@sh dv/run_tests.sh build %s\n' "$name" "$name"
    done
    awk '{ printf "run.%s: build.%s\n\t@sh dv/run_tests.sh run %s\n", $1, $2, $1 }' "$out/runs.txt"
    echo "build.none:"
  } >"$out/suite.mk"
  BUILD=$BUILD make --no-print-directory -k -j "$JOBS" -f "$out/suite.mk" all

  # name, verdict, wall seconds and cycles of every run
  while read -r name sim args; do
    log="$out/$name.log"
    seconds=$(sed -n 's/^wall \([0-9]*\) s$/\1/p' "$log" 2>/dev/null)
    cycles=$(sed -n 's/^cycles \([0-9]*\)$/\1/p' "$log" 2>/dev/null | tail -n 1)
    echo "$name $(verdict "$name") ${seconds:--} ${cycles:--}"
  done <"$out/runs.txt" >"$out/results.txt"
  awk '$3 != "-" { print $1, $3 }' "$out/results.txt" >"$out/times.txt"
  touch "$out/suite.done"
}

report() {
  [ -f "$out/suite.done" ] || { echo "test: no complete run in $out"; echo "0 passed, 1 failed"; return 1; }
  pass=0
  fail=0
  xfail=0
  failed=""
  while read -r name sim args; do
    log="$out/$name.log"
    grep -h "^MEASURE" "$log" 2>/dev/null
    case $(verdict "$name") in
      pass)
        pass=$((pass + 1))
        echo "PASS  $name"
        ;;
      xfail)
        xfail=$((xfail + 1))
        echo "XFAIL $name ($(expected_failure "$name"), see $log)"
        ;;
      xpass)
        fail=$((fail + 1))
        failed="$failed $name"
        echo "FAIL  $name (passes, but dv/tests/known_fail.txt lists it as a known failure)"
        ;;
      *)
        fail=$((fail + 1))
        failed="$failed $name"
        echo "FAIL  $name (see $log)"
        ;;
    esac
  done <"$out/runs.txt"

  # every listed name must be a run
  if [ -f dv/tests/known_fail.txt ]; then
    for name in $(awk '{ print $1 }' dv/tests/known_fail.txt); do
      if ! awk -v name="$name" '$1 == name { found = 1 } END { exit !found }' "$out/runs.txt"; then
        fail=$((fail + 1))
        failed="$failed $name"
        echo "FAIL  $name (listed in dv/tests/known_fail.txt, but no such run)"
      fi
    done
  fi
  sort -k3,3nr "$out/results.txt" | awk '$3 != "-" && n++ < 5 { printf "longest: %s %s s\n", $1, $3 }'
  echo "known failures: $xfail"
  [ -n "$failed" ] && echo "failed:$failed"
  echo "$pass passed, $fail failed"
  [ $fail = 0 ]
}

case "${1:-all}" in
  suite) suite ;;
  report) report ;;
  build) build "$2" ;;
  run) run "$2" ;;
  all)
    suite
    report
    ;;
  *)
    echo "usage: dv/run_tests.sh [suite | report | build NAME | run NAME]"
    exit 2
    ;;
esac
