#!/bin/sh
# usage: dv/coverage.sh   (after dv/run_tests.sh suite, from the repository root)
set -u
BUILD=${BUILD:-build}
LINE_MIN=${LINE_MIN:-90}
BRANCH_MIN=${BRANCH_MIN:-90}
runs="$BUILD/test"
out="$BUILD/cov"
mkdir -p "$out"
status=0

# waivers name default arms by line number, so one that has moved fails here
waivers=dv/coverage_waivers.vlt
sed -n 's/^coverage_off -file "\([^"]*\)" -lines \([0-9]*\)$/\1 \2/p' "$waivers" >"$out/waivers.txt"
if [ "$(grep -c '^coverage_off' "$waivers")" != "$(wc -l <"$out/waivers.txt")" ]; then
  echo "coverage: unparsed coverage_off line in $waivers"
  status=1
fi
while read -r file line; do
  sed -n "${line}p" "$file" | grep -q 'default:' ||
    { echo "coverage: waiver $file:$line is not a default arm"; status=1; }
done <"$out/waivers.txt"

# every run must have left its database, known failures included
[ -f "$runs/suite.done" ] || { echo "coverage: no complete run in $runs"; exit 1; }
while read -r name verdict seconds cycles; do
  if ! head -1 "$runs/dat/$name.dat" 2>/dev/null | grep -q '^# SystemC::Coverage'; then
    echo "coverage: no database from $name ($verdict)"
    status=1
  fi
done <"$runs/results.txt"

if ! verilator_coverage --write "$out/merged.dat" "$runs"/dat/*.dat >"$out/merge.log" 2>&1 ||
  ! verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >>"$out/merge.log" 2>&1; then
  cat "$out/merge.log"
  echo "coverage: merge failed"
  exit 1
fi

# lines and branches of rtl/
awk -v line_min="$LINE_MIN" -v branch_min="$BRANCH_MIN" '
  function pct(hit, all) { return all ? 100.0 * hit / all : 100.0 }
  function row(name, l, lh, b, bh) {
    printf "%-28s %7d %7.1f %8d %8.1f\n", name, l, pct(lh, l), b, pct(bh, b)
  }
  /^SF:/ { file = substr($0, 4); keep = (file ~ /^rtl\//); if (keep) files[file]; next }
  !keep || /^(BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):/ || /^end_of_record/ { next }
  /^DA:[0-9]+,[0-9]+$/ { split(substr($0, 4), f, ","); lines[file]++; lines_hit[file] += f[2] > 0; next }
  /^BRDA:[0-9]+,[^,]+,[^,]+,[0-9]+$/ {
    split(substr($0, 6), f, ","); branches[file]++; branches_hit[file] += f[4] > 0; next
  }
  { bad++ }
  END {
    printf "%-28s %7s %7s %8s %8s\n", "file", "lines", "line %", "branches", "branch %"
    for (file in files) {
      for (j = ++n; j > 1 && names[j - 1] > file; j--) names[j] = names[j - 1]
      names[j] = file
    }
    for (i = 1; i <= n; i++) {
      file = names[i]
      row(file, lines[file], lines_hit[file], branches[file], branches_hit[file])
      l += lines[file]; lh += lines_hit[file]; b += branches[file]; bh += branches_hit[file]
    }
    row("total", l, lh, b, bh)
    if (n == 0 || bad) { printf "coverage: %d unparsed lines, %d rtl files\n", bad, n; exit 1 }
    if (pct(lh, l) < line_min) { printf "coverage: lines below %d %%\n", line_min; exit 1 }
    if (pct(bh, b) < branch_min) { printf "coverage: branches below %d %%\n", branch_min; exit 1 }
  }' "$out/merged.info" >"$out/summary.txt" || status=1
cat "$out/summary.txt"

# cover points of the test plan, summed over both tops and every test
awk '
  BEGIN { FS = "\001" }
  /^C / {
    count = $0
    sub(/.*\047 /, "", count)
    delete field
    for (i = 1; i <= NF; i++) field[substr($i, 1, index($i, "\002") - 1)] = substr($i, index($i, "\002") + 1)
    if (field["f"] !~ /dv\/sva\/spw_cover_/) next
    if (field["page"] ~ /^v_covergroup/) point = field["h"]
    else if (field["page"] ~ /^v_user/) point = field["o"]
    else next
    sub(/\047.*/, "", point)
    if (point == "" || count !~ /^[0-9]+$/) { print "unparsed\tx"; next }
    if (!(point in hits)) order[++n] = point
    hits[point] += count
  }
  END { for (i = 1; i <= n; i++) print order[i] "\t" hits[order[i]] }' "$out/merged.dat" >"$out/cover_points.txt"
printf '%-44s %s\n' "cover point" "count"
awk -F'\t' '{ printf "%-44s %s\n", $1, $2 }' "$out/cover_points.txt"
missing=$(awk -F'\t' '$2 !~ /^[1-9][0-9]*$/' "$out/cover_points.txt" | wc -l)
if [ ! -s "$out/cover_points.txt" ]; then
  echo "coverage: no cover points found"
  status=1
elif [ "$missing" != 0 ]; then
  echo "coverage: $missing cover points not hit"
  status=1
fi

[ $status = 0 ] && echo "coverage: pass"
exit $status
