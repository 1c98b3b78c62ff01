#!/bin/bash
# usage: dv/mutants/run.sh [id ...]   (after dv/run_tests.sh suite, from the repository root)
#        dv/mutants/run.sh --check    (where each row's line is now)
set -u
BUILD=${BUILD:-build}
JOBS=${JOBS:-2}
VERILATOR=${VERILATOR:-verilator}
TIMEOUT=${TIMEOUT:-1800}
ROW_MEMORY_KB=${ROW_MEMORY_KB:-3000000}
MAX_WAIVED=2
TABLE=dv/mutants/mutants.tsv
mkdir -p "$BUILD/mut"
OUT=$(cd "$BUILD/mut" && pwd)
SUITE=$(cd "$BUILD" && pwd)/test
export CCACHE_DIR=${CCACHE_DIR:-$(cd "$BUILD" && pwd)/ccache}
export VERILATOR TIMEOUT OUT SUITE

rows() {
  awk -F'\t' '!/^#/ && $1 ~ /^[0-9]+$/' "$1"
}

# the suite's name of a row's test: unit:<bench>, infer:<test> or a test of list.txt
run_name() {
  case "$1" in
    unit:*) echo "unit_${1#unit:}" ;;
    infer:*) echo "infer_${1#infer:}" ;;
    *) echo "train_$1" ;;
  esac
}

# the row's line in a file: its number if the old text is still there, else
# the one line that holds it, with runs of blanks not compared
locate() {
  [ -f "$1" ] || return 0
  OLD="$2" awk -v want="$3" '
    function squeeze(text) { gsub(/[ \t]+/, " ", text); sub(/^ /, "", text); sub(/ $/, "", text); return text }
    BEGIN { old = squeeze(ENVIRON["OLD"]) }
    squeeze($0) == old { count++; last = NR; if (NR == want) exact = NR }
    END { if (exact) print exact; else if (count == 1) print last }' "$1"
}

# one row in its own copy of the snapshot; the verdict goes to m<id>.result
row() {
  # fields split on a unit separator, because a tab run would swallow an empty new text
  IFS=$'\037' read -r id unit file line old new operator class test waiver \
    < <(rows "$OUT/src/$TABLE" | awk -F'\t' -v id="$1" '$1 == id' | tr '\t' '\037')
  copy="$OUT/m$id"
  name=$(run_name "$test")
  budget=$(awk -v name="$name" '$1 == name { print int($4 * 1.1) + 100 }' "$SUITE/results.txt")
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$OUT/src/rtl" "$OUT/src/dv" "$copy/"
  at=$(locate "$copy/$file" "$old" "$line")
  if [ -z "$at" ]; then
    echo "other mutant $id $file:$line $test: gone (old text not found once)" >"$OUT/m$id.result"
    return
  fi
  NEW="$new" awk -v n="$at" 'NR == n { print ENVIRON["NEW"]; next } { print }' "$copy/$file" >"$copy/$file.new"
  mv "$copy/$file.new" "$copy/$file"

  started=$(date +%s)
  bench=$(awk -v name="$name" '$1 == name { print $2 }' "$SUITE/runs.txt")
  cd "$copy" || return
  if ! BUILD=$copy sh dv/run_tests.sh build "$bench"; then
    verdict="other mutant $id $file:$at $test: no build (not a kill, see $copy/test/$bench.build.log)"
  else
    built=$(date +%s)
    BUILD=$copy PLUSARGS="+max_cycles=$budget" sh dv/run_tests.sh run "$name"
    log="$copy/test/$name.log"
    first=$(grep -m 1 -e watchdog -e '^FAIL' -e '^ERROR' -e 'Assertion failed' -e '%Error' -e '%Fatal' "$log" |
      cut -c 1-160)
    if grep -q '^TIMEOUT' "$log"; then
      verdict="other mutant $id $file:$at $test: wall-clock time-out after $TIMEOUT s (not a kill)"
    elif grep -q -e '^PASS$' -e '^TEST PASSED' "$log" &&
      ! grep -q -e '%Error' -e '%Fatal' -e 'Assertion failed' -e '^FAIL' "$log"; then
      if [ "$waiver" != - ]; then
        verdict="waived mutant $id $file:$at $test: survived, waived ($waiver)"
      else
        verdict="survived mutant $id $file:$at $test: SURVIVED"
      fi
    elif [ -n "$first" ]; then
      verdict="killed mutant $id $file:$at $test: killed ($first)"
    else
      # a run with neither a verdict nor a failure line was cut short from outside, for
      # instance by an out-of-memory kill, so it is not taken as a kill
      verdict="other mutant $id $file:$at $test: no verdict and no failure line (not a kill)"
    fi
    echo "mutant $id: build $((built - started)) s, test $(($(date +%s) - built)) s, budget $budget cycles" >>"$OUT/times.txt"
  fi
  echo "$verdict" >"$OUT/m$id.result"
  rm -rf "$copy/test"
}

case "${1:-}" in
  --row)
    row "$2"
    exit 0
    ;;
  --check)
    rows "$TABLE" | tr '\t' '\037' | while IFS=$'\037' read -r id unit file line old rest; do
      at=$(locate "$file" "$old" "$line")
      if [ -z "$at" ]; then
        echo "mutant $id $file:$line: gone"
      elif [ "$at" != "$line" ]; then
        echo "mutant $id $file:$line: now at line $at"
      fi
    done | tee "$OUT/check.txt"
    ! grep -q ': gone$' "$OUT/check.txt"
    exit
    ;;
esac

ids=${*:-$(rows "$TABLE" | cut -f1)}
[ -n "$ids" ] || { echo "mutants: no rows in $TABLE"; exit 1; }
[ -f "$SUITE/suite.done" ] || { echo "mutants: no complete run of dv/run_tests.sh in $SUITE"; exit 1; }
command -v ccache >/dev/null || { echo "mutants: ccache not found"; exit 1; }

# every named test must have passed in the unmutated run, which gives its length in cycles
bad=0
for id in $ids; do
  test=$(rows "$TABLE" | awk -F'\t' -v id="$id" '$1 == id { print $9 }')
  name=$(run_name "$test")
  result=$(awk -v name="$name" '$1 == name' "$SUITE/results.txt")
  case "$result" in
    *" pass "*[0-9]) ;;
    *) echo "mutants: row $id names ${test:-no test}, which has no passing run with a cycle count (${result:-not run})"; bad=1 ;;
  esac
done
[ $bad = 0 ] || { echo "0 killed, 0 survived"; exit 1; }

# a row peaks near 3 GB, so rows in flight are bounded by free memory as well as by JOBS
rows_in_flight=$(($(awk '/^MemAvailable:/ { print $2 }' /proc/meminfo) / ROW_MEMORY_KB))
[ "$rows_in_flight" -ge 1 ] || rows_in_flight=1
[ "$rows_in_flight" -le "$JOBS" ] || rows_in_flight=$JOBS
start=$(date +%s)
rm -rf "$OUT/src" "$OUT"/m*
mkdir -p "$OUT/src"
cp -r rtl dv "$OUT/src/"
: >"$OUT/times.txt"
ccache --zero-stats >/dev/null

# top-level rows first, because their builds take longest
echo "rows: $(echo "$ids" | wc -w), $rows_in_flight at a time"
for id in $ids; do
  rows "$TABLE" | awk -F'\t' -v id="$id" '$1 == id { print ($9 ~ /^unit:/), $1 }'
done | sort -k1,1n -k2,2n | cut -d' ' -f2 |
  xargs -P "$rows_in_flight" -n 1 bash "$OUT/src/dv/mutants/run.sh" --row

killed=0
survived=0
waived=0
other=0
for id in $(echo "$ids" | tr ' ' '\n' | sort -n); do
  read -r verdict text 2>/dev/null <"$OUT/m$id.result" || verdict="other mutant $id: no verdict"
  echo "${text:-$verdict}"
  case "$verdict" in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
  text=""
done

echo "run time $(($(date +%s) - start)) s, $rows_in_flight rows at a time"
ccache --print-stats | awk -F'\t' '$1 ~ /_cache_hit$/ { hit += $2 } $1 == "cache_miss" { miss = $2 }
  END { print "ccache: " hit + 0 " compiles reused, " miss + 0 " compiled" }'
[ $waived -le $MAX_WAIVED ] || echo "mutants: $waived survivors waived, more than $MAX_WAIVED"
[ $other = 0 ] || echo "mutants: $other rows neither killed nor survived (no build, gone or time-out)"
echo "$killed killed, $((survived + waived)) survived"
[ $survived = 0 ] && [ $other = 0 ] && [ $waived -le $MAX_WAIVED ]
