#!/bin/sh
# usage: sh dv/stress.sh [runs] [sweep seed] [first run]
# The knobs of run n are drawn from the sweep seed and n alone, so any run
# can be repeated from its line in runs.<sweep seed>.txt.
set -u
BUILD=${BUILD:-build}
JOBS=${JOBS:-2}
VERILATOR=${VERILATOR:-verilator}
TIMEOUT=${TIMEOUT:-900}
runs=${1:-200}
sweep=${2:-1}
first=${3:-0}
out="$BUILD/stress"
mkdir -p "$out/logs"
results="$out/results.$sweep.txt"

# build both tops unless already built
model=$(echo dv/model/*.c)
for top in train infer; do
  if [ "$top" = train ]; then
    bench=tb_spw_l1d
    files="-f rtl/spw_l1d_train.f -f dv/sva/train.f -f dv/tb/files.f"
  else
    bench=tb_spw_l1d_infer
    files="-f rtl/spw_l1d_infer.f -f dv/sva/infer.f -f dv/tb/infer/files.f"
  fi
  if [ ! -x "$out/top_$top/sim" ]; then
    echo "building top_$top"
    # shellcheck disable=SC2086
    $VERILATOR -f dv/sim.f --build-jobs "$JOBS" --top-module $bench $files $model \
      --Mdir "$out/top_$top" -o sim >"$out/top_$top.build.log" 2>&1 ||
      { echo "BUILD FAILED top_$top (see $out/top_$top.build.log)"; exit 1; }
  fi
done

# draw the knobs, one line per run
awk -v runs="$runs" -v sweep="$sweep" -v first="$first" '
function pick(list,    n, item) {
  n = split(list, item, " ")
  return item[int(rand() * n) + 1]
}
function between(low, high) { return low + int(rand() * (high - low + 1)) }
BEGIN {
  for (n = first; n < first + runs; n++) {
    srand(sweep * 100003 + n)
    top = n % 2 == 0 ? "train" : "infer"
    seed = sweep * 10000 + n
    sets = pick("1 2 6 6 32")
    line = sprintf("+verilator+quiet +test=stress +seed=%d +max_cycles=4000000", seed)
    line = line sprintf(" +ops=%d +phases=%d +recarve=%d +ways=%d", between(150, 700),
                        between(1, 3), rand() < 0.5, pick("1 1 2 3 4 5 6"))
    line = line sprintf(" +spad_pct=%d +store_pct=%d +fence_pct=%d +amo_pct=%d",
                        pick("0 10 20 20 50 90"), pick("0 20 40 40 60 90"),
                        pick("0 2 5 5 10 20"), pick("0 0 5 10 20"))
    line = line sprintf(" +vt_pct=%d +err_pct=%d +lanes=%d +one_bank_pct=%d +strobe_pct=%d",
                        pick("0 3 10"), pick("0 0 0 2"), pick("1 4 16 32 32"),
                        pick("0 10 10 50"), pick("0 10 50"))
    line = line sprintf(" +sets=%d +tags=%d +first_set=%d", sets, pick("1 2 4 8 16"),
                        between(0, 256 - sets))
    latency = pick("fast normal normal slow fixed")
    if (latency == "fast") line = line " +rd_min=2 +rd_max=10 +wr_min=2 +wr_max=10"
    else if (latency == "normal") line = line " +rd_min=5 +rd_max=80 +wr_min=10 +wr_max=80"
    else if (latency == "slow") line = line " +rd_min=100 +rd_max=400 +wr_min=60 +wr_max=300"
    else line = line " +rd_min=60 +rd_max=60 +wr_min=60 +wr_max=60"
    line = line sprintf(" +ready_pct=%d +gap_pct=%d +req_gap_pct=%d", pick("100 100 70 30"),
                        pick("0 10 40"), pick("0 30 70"))
    if (rand() < 0.25)
      line = line sprintf(" +rd_err_pct=%d +wr_err_pct=%d +amo_err_pct=%d +fence_err_pct=%d",
                          pick("0 2 5"), pick("0 2 5"), pick("0 5"), pick("0 10"))
    line = line sprintf(" +stall_pct=%d +stall_max=%d", pick("0 0 20 50"),
                        pick("200 1000 3000"))
    if (rand() < 0.2) line = line sprintf(" +tile_rst=1")
    if (rand() < 0.2) line = line sprintf(" +l2_rst=%d", between(1, 2))
    if (rand() < 0.15) line = line " +bound=1"
    else if (rand() < 0.05) line = line " +bound=2"
    print n, top, line
  }
}' >"$out/runs.$sweep.txt"

# run in parallel
export out TIMEOUT results sweep
# shellcheck disable=SC2016
xargs -P "$JOBS" -L 1 sh -c '
  n=$0
  top=$1
  shift
  log="$out/logs/$sweep.$n.$top.log"
  start=$(date +%s)
  timeout --foreground "$TIMEOUT" "$out/top_$top/sim" +verilator+rand+reset+2 "$@" >"$log" 2>&1
  code=$?
  took=$(( $(date +%s) - start ))
  if grep -q "^TEST PASSED" "$log" && ! grep -q -e "%Error" -e "%Fatal" -e "Assertion failed" "$log"; then
    verdict=PASS
  elif [ $code = 124 ] || grep -q "^FAIL watchdog" "$log"; then
    verdict=TIMEOUT
  else
    verdict=FAIL
  fi
  echo "$verdict $n $top ${took}s $(grep -m1 "^FAIL" "$log")" >>"$results"
  echo "$verdict $n $top ${took}s"' <"$out/runs.$sweep.txt"

# summary of this sweep
pass=$(awk -v first="$first" -v last="$((first + runs))" '$2 >= first && $2 < last && $1 == "PASS"' "$results" | wc -l)
fail=$(awk -v first="$first" -v last="$((first + runs))" '$2 >= first && $2 < last && $1 != "PASS"' "$results" | wc -l)
echo "$pass passed, $fail failed"
[ "$fail" = 0 ]
