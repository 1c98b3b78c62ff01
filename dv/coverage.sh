#!/bin/sh
set -u
BUILD=${BUILD:-build}
JOBS=${JOBS:-4}
VERILATOR=${VERILATOR:-verilator}
LINE_MIN=${LINE_MIN:-90}
BRANCH_MIN=${BRANCH_MIN:-90}
SIMFLAGS="-f dv/sim.f --build-jobs 2"
COVFLAGS="--coverage-line --coverage-user dv/coverage_waivers.vlt"

# waivers name default arms by line number, so one that has moved fails here
sed -n 's/^coverage_off -file "\([^"]*\)" -lines \([0-9]*\)$/\1 \2/p' dv/coverage_waivers.vlt |
  while read -r file line; do
    if ! sed -n "${line}p" "$file" | grep -q 'default:'; then
      echo "coverage: waiver $file:$line is not a default arm"
      exit 1
    fi
  done || exit 1
[ "$(grep -c '^coverage_off' dv/coverage_waivers.vlt)" = \
  "$(grep -c '^coverage_off -file "[^"]*" -lines [0-9]*$' dv/coverage_waivers.vlt)" ] ||
  { echo "coverage: unparsed coverage_off line in dv/coverage_waivers.vlt"; exit 1; }

out="$BUILD/cov"
rm -rf "$out/dat"
mkdir -p "$out/dat"
export VERILATOR SIMFLAGS COVFLAGS out

# simulations, the two tops first because they take longest to build
model=$(echo dv/model/*.c)
echo "top_train tb_spw_l1d -f rtl/spw_l1d_train.f -f dv/sva/train.f -f dv/tb/files.f $model" \
  >"$out/builds.txt"
echo "top_infer tb_spw_l1d_infer -f rtl/spw_l1d_infer.f -f dv/sva/infer.f -f dv/tb/infer/files.f $model" \
  >>"$out/builds.txt"
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ -f "$dir/files.f" ] && echo "unit_$unit tb_$unit -f $dir/files.f" >>"$out/builds.txt"
done

# shellcheck disable=SC2016
xargs -P "$JOBS" -L 1 sh -c '
  name=$0
  bench=$1
  shift
  if $VERILATOR $SIMFLAGS $COVFLAGS --top-module "$bench" "$@" --Mdir "$out/$name" -o sim \
      >"$out/$name.build.log" 2>&1; then
    echo "built $name"
  else
    echo "BUILD FAILED $name (see $out/$name.build.log)"
  fi' <"$out/builds.txt"

# runs, as in make test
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

# shellcheck disable=SC2016
xargs -P "$JOBS" -L 1 sh -c '
  name=$0
  sim=$1
  shift
  if [ -x "$out/$sim/sim" ]; then
    timeout 1800 "$out/$sim/sim" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$out/dat/$name.dat" "$@" >"$out/$name.log" 2>&1
  else
    echo "not built" >"$out/$name.log"
  fi' <"$out/runs.txt"

# verdicts
# A known failure does not fail the target, as in make test. Its coverage
# still counts when its simulation got far enough to write the file.
pass=0
fail=0
xfail=0
failed=""
while read -r name sim args; do
  log="$out/$name.log"
  if grep -q -e '^PASS$' -e '^TEST PASSED' "$log" &&
    ! grep -q -e '%Error' -e '%Fatal' -e 'Assertion failed' "$log"; then
    pass=$((pass + 1))
    verdict=pass
  elif [ -f dv/tests/known_fail.txt ] && grep -qx "$name" dv/tests/known_fail.txt; then
    xfail=$((xfail + 1))
    verdict=xfail
  else
    fail=$((fail + 1))
    failed="$failed $name"
    verdict=FAIL
  fi
  if ! head -1 "$out/dat/$name.dat" 2>/dev/null | grep -q '^# SystemC::Coverage'; then
    if [ $verdict = xfail ]; then
      echo "no coverage from $name (known failure)"
    else
      fail=$((fail + 1))
      failed="$failed $name(coverage)"
      verdict="FAIL (no coverage file)"
    fi
  fi
  echo "$verdict $name"
done <"$out/runs.txt" >"$out/verdicts.txt"
grep -v '^pass ' "$out/verdicts.txt"

# merge
if ! verilator_coverage --write "$out/merged.dat" "$out"/dat/*.dat >"$out/merge.log" 2>&1 ||
  ! verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >>"$out/merge.log" 2>&1; then
  cat "$out/merge.log"
  echo "coverage: merge failed"
  exit 1
fi

# line and branch figures per rtl/ file
awk -v line_min="$LINE_MIN" -v branch_min="$BRANCH_MIN" '
  function pct(hit, all) { return all ? 100.0 * hit / all : 100.0 }
  /^SF:/ { file = substr($0, 4); keep = (file ~ /^rtl\//); next }
  !keep { next }
  /^DA:/ {
    split(substr($0, 4), f, ",")
    if (f[2] !~ /^[0-9]+$/) { bad++; next }
    lines[file]++
    if (f[2] > 0) lines_hit[file]++
    next
  }
  /^BRDA:/ {
    split(substr($0, 6), f, ",")
    if (f[4] !~ /^[0-9]+$/) { bad++; next }
    branches[file]++
    if (f[4] > 0) branches_hit[file]++
    next
  }
  /^(BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):/ || /^end_of_record/ { next }
  { bad++ }
  END {
    printf "%-28s %7s %7s %8s %8s\n", "file", "lines", "line %", "branches", "branch %"
    for (file in lines) names[++n] = file
    for (i = 2; i <= n; i++)
      for (j = i; j > 1 && names[j - 1] > names[j]; j--) {
        t = names[j]; names[j] = names[j - 1]; names[j - 1] = t
      }
    for (i = 1; i <= n; i++) {
      file = names[i]
      printf "%-28s %7d %7.1f %8d %8.1f\n", file, lines[file],
        pct(lines_hit[file], lines[file]), branches[file],
        pct(branches_hit[file], branches[file])
      all_lines += lines[file]; all_lines_hit += lines_hit[file]
      all_branches += branches[file]; all_branches_hit += branches_hit[file]
    }
    line_pct = pct(all_lines_hit, all_lines)
    branch_pct = pct(all_branches_hit, all_branches)
    printf "%-28s %7d %7.1f %8d %8.1f\n", "total", all_lines, line_pct, all_branches, branch_pct
    status = 0
    if (n == 0 || bad) { printf "unparsed: %d lines, %d rtl files\n", bad, n; status = 1 }
    if (line_pct < line_min) { printf "lines below %d %%\n", line_min; status = 1 }
    if (branch_pct < branch_min) { printf "branches below %d %%\n", branch_min; status = 1 }
    exit status
  }' "$out/merged.info" >"$out/summary.txt"
summary_status=$?
cat "$out/summary.txt"

# plan cover points, summed over both tops and every test
tab=$(printf '\t')
awk -v tab="$tab" '
  BEGIN { FS = "\001" }
  /^C / {
    count = $0; sub(/.*\047 /, "", count)
    file = ""; comment = ""; page = ""; hier = ""
    for (i = 1; i <= NF; i++) {
      key = substr($i, 1, index($i, "\002") - 1)
      value = substr($i, index($i, "\002") + 1)
      if (key == "f") file = value
      else if (key == "o") comment = value
      else if (key == "page") page = value
      else if (key == "h") hier = value
    }
    if (file !~ /dv\/sva\/spw_cover_/) next
    if (page ~ /^v_covergroup/) point = hier
    else if (page ~ /^v_user/) point = comment
    else next
    sub(/\047.*/, "", point)
    if (point == "" || count !~ /^[0-9]+$/) { print "unparsed" tab "x"; next }
    if (!(point in hits)) order[++n] = point
    hits[point] += count
  }
  END {
    for (i = 1; i <= n; i++) print order[i] tab hits[order[i]]
  }' "$out/merged.dat" >"$out/cover_points.txt"
missing=0
printf '%-44s %s\n' "cover point" "count"
while IFS="$tab" read -r point count; do
  printf '%-44s %s\n' "$point" "$count"
  case "$count" in
    '' | *[!0-9]* | 0) missing=$((missing + 1)) ;;
  esac
done <"$out/cover_points.txt"
points=$(wc -l <"$out/cover_points.txt")

echo "runs: $pass passed, $fail failed, $xfail known failures"
[ -n "$failed" ] && echo "failed:$failed"
status=0
[ "$fail" = 0 ] || status=1
[ "$summary_status" = 0 ] || status=1
if [ "$points" = 0 ]; then
  echo "coverage: no cover points found"
  status=1
fi
if [ "$missing" != 0 ]; then
  echo "coverage: $missing cover points not hit"
  status=1
fi
[ $status = 0 ] && echo "coverage: pass"
exit $status
