#!/bin/bash
# usage: dv/mutants/run.sh [id ...]   (from the repository root)
# mutants are planted in copies under $BUILD/mut, never in the repository
set -u
BUILD=${BUILD:-build}
JOBS=${JOBS:-2}
TIMEOUT=${TIMEOUT:-300}
VERILATOR=${VERILATOR:-verilator}
KEEP=${KEEP:-0}
TABLE=dv/mutants/mutants.tsv
OUT=$BUILD/mut
SIMFLAGS="--binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal
 -Irtl/include -Idv/tb -Idv/sva --build-jobs $JOBS -CFLAGS -O1"
mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)

field() {
  awk -F'\t' -v id="$1" -v n="$2" '!/^#/ && $1 == id { print $n }' "$TABLE"
}

# build the binary for a test in a copy: unit:<name> or a line of dv/tests/list.txt
build() {
  copy=$1
  test=$2
  case "$test" in
    unit:*)
      unit=${test#unit:}
      # shellcheck disable=SC2086
      (cd "$copy" && $VERILATOR $SIMFLAGS --top-module "tb_$unit" -f "dv/unit/$unit/files.f" \
        --Mdir obj_unit_$unit -o sim) >"$copy/build_$unit.log" 2>&1
      ;;
    *)
      [ -x "$copy/obj_top/sim" ] && return 0
      # shellcheck disable=SC2086
      (cd "$copy" && $VERILATOR $SIMFLAGS --top-module tb_spw_l1d -f rtl/spw_l1d_train.f -f dv/sva/train.f \
        -f dv/tb/files.f dv/model/*.c --Mdir obj_top -o sim) >"$copy/build_top.log" 2>&1
      ;;
  esac
}

# run a test in a copy; prints pass, fail or timeout
run_test() {
  copy=$1
  test=$2
  log="$copy/${test#unit:}.log"
  case "$test" in
    unit:*)
      (cd "$copy" && timeout "$TIMEOUT" "obj_unit_${test#unit:}/sim" +verilator+rand+reset+2 \
        +verilator+seed+1) >"$log" 2>&1
      ;;
    *)
      args=$(awk -v t="$test" '$1 == t { $1 = ""; print }' dv/tests/list.txt)
      [ -n "$args" ] || { echo "no test $test in dv/tests/list.txt" >"$log"; echo fail; return; }
      # shellcheck disable=SC2086
      (cd "$copy" && timeout "$TIMEOUT" obj_top/sim +verilator+rand+reset+2 $args) >"$log" 2>&1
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

# rows in order: unit benches first, then top-level rows grouped by test
if [ $# -gt 0 ]; then
  ids="$*"
else
  ids=$(awk -F'\t' '!/^#/ && $1 ~ /^[0-9]+$/ { print ($9 ~ /^unit:/ ? 0 : 1) "\t" $9 "\t" $1 }' \
    "$TABLE" | sort -t"$(printf '\t')" -k1,1n -k2,2 -k3,3n | cut -f3)
fi
[ -n "$ids" ] || { echo "no rows in $TABLE"; exit 1; }
start=$(date +%s)
rm -rf "$OUT/src"
mkdir -p "$OUT/src"
cp -r rtl dv "$OUT/src/"

# every named test must pass on the unmodified design first
base="$OUT/base"
fresh_copy "$base"
baseline_bad=0
for test in $(for id in $ids; do field "$id" 9; done | sort -u); do
  if ! build "$base" "$test"; then
    echo "baseline $test: build failed (see $base)"
    baseline_bad=$((baseline_bad + 1))
  elif [ "$(run_test "$base" "$test")" != pass ]; then
    echo "baseline $test: fails without a mutant (see $base)"
    baseline_bad=$((baseline_bad + 1))
  fi
done
if [ $baseline_bad != 0 ]; then
  echo "0 killed, 0 survived ($baseline_bad tests fail on the unmodified design)"
  exit 1
fi

killed=0
survived=0
waived=0
other=0
for id in $ids; do
  file=$(field "$id" 3)
  line=$(field "$id" 4)
  old=$(field "$id" 5)
  new=$(field "$id" 6)
  test=$(field "$id" 9)
  waiver=$(field "$id" 10)
  copy="$OUT/m$id"
  fresh_copy "$copy"
  target="$copy/$file"

  # locate the line by number, or else as the one line with the old text;
  # runs of blanks are not compared, so reformatting does not lose a row
  at=""
  if [ -f "$target" ]; then
    at=$(OLD="$old" awk -v want="$line" '
      function squeeze(text) {
        gsub(/[ \t]+/, " ", text)
        sub(/^ /, "", text)
        sub(/ $/, "", text)
        return text
      }
      BEGIN { old = squeeze(ENVIRON["OLD"]) }
      squeeze($0) == old { count++; last = NR; if (NR == want) exact = NR }
      END { if (exact) print exact; else if (count == 1) print last }' "$target")
  fi
  if [ -z "$at" ]; then
    echo "mutant $id $file:$line $test: gone (old text not found once)"
    other=$((other + 1))
    continue
  fi
  NEW="$new" awk -v n="$at" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
    "$target" >"$target.new" && mv "$target.new" "$target"

  if ! build "$copy" "$test"; then
    echo "mutant $id $file:$at $test: no build (not a kill)"
    other=$((other + 1))
  else
    result=$(run_test "$copy" "$test")
    case "$result" in
      fail)
        echo "mutant $id $file:$at $test: killed"
        killed=$((killed + 1))
        ;;
      timeout)
        echo "mutant $id $file:$at $test: time-out after ${TIMEOUT}s (not a kill)"
        other=$((other + 1))
        ;;
      pass)
        if [ -n "$waiver" ] && [ "$waiver" != - ]; then
          echo "mutant $id $file:$at $test: survived, waived ($waiver)"
          waived=$((waived + 1))
        else
          echo "mutant $id $file:$at $test: SURVIVED"
          survived=$((survived + 1))
        fi
        ;;
    esac
  fi
  [ "$KEEP" = 1 ] || rm -rf "$copy/obj_top" "$copy"/obj_unit_*
done

echo "run time $(($(date +%s) - start)) s"
[ $waived = 0 ] || echo "$waived survivors waived"
[ $other = 0 ] || echo "$other mutants neither killed nor survived (no build, gone or time-out)"
echo "$killed killed, $((survived + waived)) survived"
[ $survived = 0 ] && [ $other = 0 ]
