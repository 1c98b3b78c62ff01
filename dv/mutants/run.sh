#!/bin/bash
# usage: dv/mutants/run.sh [id ...]   (from the repository root)
#        dv/mutants/run.sh --check    (locate every row's line, build nothing)
# mutants are planted in copies under $BUILD/mut, never in the repository
set -u
BUILD=${BUILD:-build}
JOBS=${JOBS:-2}
BUILD_JOBS=${BUILD_JOBS:-2}
TIMEOUT=${TIMEOUT:-600}
BUILD_TIMEOUT=${BUILD_TIMEOUT:-3600}
VERILATOR=${VERILATOR:-verilator}
KEEP=${KEEP:-0}
OBJCACHE=${OBJCACHE-ccache}
ROW_MEMORY_KB=${ROW_MEMORY_KB:-3000000}
MAX_WAIVED=2
TABLE=dv/mutants/mutants.tsv
SELF=$0
mkdir -p "$BUILD/mut"
OUT=$(cd "$BUILD/mut" && pwd)
export BUILD JOBS BUILD_JOBS TIMEOUT BUILD_TIMEOUT VERILATOR KEEP OUT OBJCACHE

# A mutant changes one or two of the C++ files that Verilator writes, so the
# output is kept unsplit and every compile goes through ccache. Sloppiness on
# include mtimes is needed because Verilator writes the headers just before
# the compile, and the PCH settings follow the ccache manual.
export CCACHE_DIR="$OUT/ccache"
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_NOHASHDIR=1
export CCACHE_MAXSIZE=4G

field() {
  awk -F'\t' -v id="$1" -v n="$2" '!/^#/ && $1 == id { print $n }' "$TABLE"
}

# unit:<bench>, infer:<test of list_infer.txt> or a test of list.txt
binary_of() {
  case "$1" in
    unit:*) echo "obj_unit_${1#unit:}" ;;
    infer:*) echo obj_infer ;;
    *) echo obj_train ;;
  esac
}

# build the binary that runs a test, inside a copy
build() {
  copy=$1
  obj=$(binary_of "$2")
  [ -x "$copy/$obj/sim" ] && return 0
  case "$obj" in
    obj_unit_*)
      set -- --top-module "tb_${obj#obj_unit_}" -f "dv/unit/${obj#obj_unit_}/files.f"
      ;;
    obj_infer)
      set -- --top-module tb_spw_l1d_infer -f rtl/spw_l1d_infer.f -f dv/sva/infer.f \
        -f dv/tb/infer/files.f
      ;;
    *)
      set -- --top-module tb_spw_l1d -f rtl/spw_l1d_train.f -f dv/sva/train.f -f dv/tb/files.f
      ;;
  esac
  [ "$obj" = "${obj#obj_unit_}" ] && set -- "$@" dv/model/*.c
  [ -n "$OBJCACHE" ] && set -- "$@" --output-groups 0 -MAKEFLAGS "OBJCACHE=$OBJCACHE"
  (cd "$copy" && timeout "$BUILD_TIMEOUT" $VERILATOR -f dv/sim.f --build-jobs "$BUILD_JOBS" \
    "$@" --Mdir "$obj" -o sim) >"$copy/build_$obj.log" 2>&1
}

# run a test in a copy; prints pass, fail or timeout
run_test() {
  copy=$1
  test=$2
  obj=$(binary_of "$test")
  name=${test#*:}
  log="$copy/$(echo "$test" | tr : _).log"
  case "$test" in
    unit:*)
      (cd "$copy" && timeout "$TIMEOUT" "$obj/sim" +verilator+rand+reset+2 +verilator+seed+1) \
        >"$log" 2>&1
      ;;
    *)
      list=dv/tests/list.txt
      [ "$obj" = obj_infer ] && list=dv/tests/list_infer.txt
      args=$(awk -v t="$name" '$1 == t { $1 = ""; print }' "$copy/$list")
      [ -n "$args" ] || { echo "no test $name in $list" >"$log"; echo fail; return; }
      # shellcheck disable=SC2086
      (cd "$copy" && timeout "$TIMEOUT" "$obj/sim" +verilator+rand+reset+2 $args) >"$log" 2>&1
      ;;
  esac
  status=$?
  if [ $status = 124 ]; then
    echo timeout
  elif grep -q -e '^PASS$' -e '^TEST PASSED' "$log" &&
    ! grep -q -e '%Error' -e '%Fatal' -e '%Warning.*[Aa]ssert' "$log"; then
    echo pass
  else
    echo fail
  fi
}

# every copy comes from one snapshot, so edits made during a run do not mix in
fresh_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$OUT/src/rtl" "$OUT/src/dv" "$1/"
}

# line of the row in a file: its number if the text is still there, else
# the one line that holds the old text; runs of blanks are not compared
locate() {
  [ -f "$1" ] || return 0
  OLD="$2" awk -v want="$3" '
    function squeeze(text) {
      gsub(/[ \t]+/, " ", text)
      sub(/^ /, "", text)
      sub(/ $/, "", text)
      return text
    }
    BEGIN { old = squeeze(ENVIRON["OLD"]) }
    squeeze($0) == old { count++; last = NR; if (NR == want) exact = NR }
    END { if (exact) print exact; else if (count == 1) print last }' "$1"
}

# one row in its own copy; the verdict goes to m<id>.result
row() {
  id=$1
  file=$(field "$id" 3)
  line=$(field "$id" 4)
  old=$(field "$id" 5)
  new=$(field "$id" 6)
  test=$(field "$id" 9)
  waiver=$(field "$id" 10)
  copy="$OUT/m$id"
  result="$OUT/m$id.result"
  fresh_copy "$copy"
  target="$copy/$file"
  at=$(locate "$target" "$old" "$line")
  if [ -z "$at" ]; then
    echo "other mutant $id $file:$line $test: gone (old text not found once)" >"$result"
    return
  fi
  NEW="$new" awk -v n="$at" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
    "$target" >"$target.new" && mv "$target.new" "$target"

  started=$(date +%s)
  build "$copy" "$test"
  status=$?
  built=$(date +%s)
  if [ $status = 124 ]; then
    echo "other mutant $id $file:$at $test: build time-out after ${BUILD_TIMEOUT}s (not a kill)" \
      >"$result"
  elif [ $status != 0 ]; then
    echo "other mutant $id $file:$at $test: no build (not a kill)" >"$result"
  else
    case "$(run_test "$copy" "$test")" in
      fail)
        first=$(grep -m 1 -e '^FAIL' -e '^ERROR' -e 'Assertion failed' -e '%Error' \
          "$copy/$(echo "$test" | tr : _).log" | cut -c 1-160)
        echo "killed mutant $id $file:$at $test: killed (${first:-no failure line})" >"$result"
        ;;
      timeout)
        echo "other mutant $id $file:$at $test: time-out after ${TIMEOUT}s (not a kill)" >"$result"
        ;;
      pass)
        if [ -n "$waiver" ] && [ "$waiver" != - ]; then
          echo "waived mutant $id $file:$at $test: survived, waived ($waiver)" >"$result"
        else
          echo "survived mutant $id $file:$at $test: SURVIVED" >"$result"
        fi
        ;;
    esac
  fi
  echo "mutant $id: build $((built - started)) s, test $(($(date +%s) - built)) s" \
    >>"$OUT/times.txt"
  [ "$KEEP" = 1 ] || rm -rf "$copy"/obj_*
}

# baseline work items, run inside the unmodified copy
base_build() {
  build "$OUT/base" "$1" || echo "baseline $1: build failed (see $OUT/base)"
}

base_run() {
  if [ "$(run_test "$OUT/base" "$1")" != pass ]; then
    echo "baseline $1: fails without a mutant (see $OUT/base)"
  fi
}

# workers read the table of the snapshot
case "${1:-}" in
  --row | --base-build | --base-run) TABLE="$OUT/src/$TABLE" ;;
esac
case "${1:-}" in
  --row)
    row "$2"
    exit 0
    ;;
  --base-build)
    base_build "$2"
    exit 0
    ;;
  --base-run)
    base_run "$2"
    exit 0
    ;;
  --check)
    gone=0
    for id in $(awk -F'\t' '!/^#/ && $1 ~ /^[0-9]+$/ { print $1 }' "$TABLE"); do
      file=$(field "$id" 3)
      line=$(field "$id" 4)
      at=$(locate "$file" "$(field "$id" 5)" "$line")
      if [ -z "$at" ]; then
        echo "mutant $id $file:$line: gone"
        gone=$((gone + 1))
      elif [ "$at" != "$line" ]; then
        echo "mutant $id $file:$line: now at line $at"
      fi
    done
    echo "$gone rows gone"
    [ $gone = 0 ]
    exit
    ;;
esac

# top-level rows first, because their builds are the longest
if [ $# -gt 0 ]; then
  ids="$*"
else
  ids=$(awk -F'\t' '!/^#/ && $1 ~ /^[0-9]+$/ { print ($9 ~ /^unit:/ ? 1 : 0) "\t" $9 "\t" $1 }' \
    "$TABLE" | sort -t"$(printf '\t')" -k1,1n -k2,2 -k3,3n | cut -f3)
fi
[ -n "$ids" ] || { echo "no rows in $TABLE"; exit 1; }
for id in $ids; do
  [ -n "$(field "$id" 9)" ] || { echo "no row $id in $TABLE"; exit 1; }
done
command -v "$VERILATOR" >/dev/null || { echo "mutants: $VERILATOR not found"; exit 1; }
if [ -n "$OBJCACHE" ] && ! command -v "$OBJCACHE" >/dev/null; then
  echo "mutants: $OBJCACHE not found (OBJCACHE= builds every mutant in full)"
  exit 1
fi

# a row peaks near 3 GB (Verilator plus two compilers), so rows in flight
# are bounded by the memory free at the start as well as by JOBS
free_kb=$(awk '/^MemAvailable:/ { print $2 }' /proc/meminfo)
rows_in_flight=$((free_kb / ROW_MEMORY_KB))
[ "$rows_in_flight" -ge 1 ] || rows_in_flight=1
[ "$rows_in_flight" -le "$JOBS" ] || rows_in_flight=$JOBS
start=$(date +%s)
[ -z "$OBJCACHE" ] || ccache --zero-stats >/dev/null
rm -rf "$OUT/src" "$OUT"/m*.result "$OUT/times.txt"
mkdir -p "$OUT/src"
cp -r rtl dv "$OUT/src/"
# workers run this snapshot of the script as well
SELF="$OUT/src/dv/mutants/run.sh"

# every named test must pass on the unmodified design first
fresh_copy "$OUT/base"
tests=$(for id in $ids; do field "$id" 9; done | sort -u)
bad=$(for test in $tests; do echo "$(binary_of "$test") $test"; done | sort -u -k1,1 |
  awk '{ print $2 }' | xargs -P "$rows_in_flight" -n 1 bash "$SELF" --base-build)
if [ -z "$bad" ]; then
  bad=$(echo "$tests" | xargs -P "$JOBS" -n 1 bash "$SELF" --base-run)
fi
if [ -n "$bad" ]; then
  echo "$bad"
  echo "0 killed, 0 survived ($(echo "$bad" | wc -l) baseline checks fail on the unmodified design)"
  exit 1
fi
echo "baseline: $(echo "$tests" | wc -w) tests pass in $(($(date +%s) - start)) s"

echo "rows: $(echo "$ids" | wc -w), $rows_in_flight at a time"
echo "$ids" | tr ' ' '\n' | grep . | xargs -P "$rows_in_flight" -n 1 bash "$SELF" --row

killed=0
survived=0
waived=0
other=0
for id in $(echo "$ids" | tr ' ' '\n' | sort -n); do
  if [ ! -f "$OUT/m$id.result" ]; then
    echo "mutant $id: no verdict"
    other=$((other + 1))
    continue
  fi
  read -r verdict text <"$OUT/m$id.result"
  echo "$text"
  case "$verdict" in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done

echo "run time $(($(date +%s) - start)) s at JOBS=$JOBS ($rows_in_flight rows at a time)"
[ -z "$OBJCACHE" ] || ccache --print-stats | awk -F'\t' '
  $1 ~ /_cache_hit$/ { hit += $2 }
  $1 == "cache_miss" { miss = $2 }
  END { print "ccache: " hit + 0 " compiles reused, " miss + 0 " compiled" }'
[ $waived = 0 ] || echo "$waived survivors waived (at most $MAX_WAIVED)"
[ $other = 0 ] || echo "$other mutants neither killed nor survived (no build, gone or time-out)"
echo "$killed killed, $((survived + waived)) survived"
[ $survived = 0 ] && [ $other = 0 ] && [ $waived -le $MAX_WAIVED ]
