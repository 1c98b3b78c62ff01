#!/bin/sh
set -eu

dir=${1:?usage: report.sh REPORT_DIR}
stat=$dir/synth_stat.txt
timing=$dir/synth_timing.rpt
timing_reg=$dir/synth_timing_reg.rpt
timing_in=$dir/synth_timing_in.rpt
timing_out=$dir/synth_timing_out.rpt

for file in "$stat" "$timing" "$timing_reg" "$timing_in" "$timing_out"; do
  if [ ! -s "$file" ]; then
    echo "report.sh: missing or empty $file" >&2
    exit 1
  fi
done

# cells, macros and area
# A hierarchical run lists every kept module before the totals, so the
# counts restart at the design hierarchy section.
awk '
  /^=== design hierarchy ===$/ { cells = ""; macros = 0 }
  /^ *[0-9]+ +[0-9.eE+-]+ +cells$/ && cells == "" { cells = $1 }
  /fakeram|fakeregfile/ && $1 ~ /^[0-9]+$/ { macros += $1 }
  /Chip area for (top )?module/ { area = $NF }
  END {
    if (cells == "" || area == "") {
      print "report.sh: no cell count or chip area in synth_stat.txt" > "/dev/stderr"
      exit 1
    }
    printf "cells          %d (%d macros)\n", cells, macros
    printf "area           %.0f um2\n", area
  }
' "$stat"

# worst setup slack and the worst path of each endpoint bus
paths() {
  awk -v title="$1" '
    function bus(name) {
      sub(/\$.*/, "", name)
      gsub(/\[[0-9]+\]/, "", name)
      return name
    }
    /^worst slack max / { wns = $4 }
    /^tns max / { tns = $3 }
    /^Startpoint: / { start = $2 }
    /^Endpoint: / { end = $2 }
    / slack \((MET|VIOLATED)\)$/ {
      if (start == "" || end == "") {
        bad = 1
        exit 1
      }
      paths++
      key = bus(end)
      if (!(key in seen) && shown < 10) {
        seen[key] = 1
        shown++
        row[shown] = sprintf("%10.1f  %s -> %s", $1, bus(start), key)
      }
      start = ""
      end = ""
    }
    END {
      if (bad || paths == 0) {
        print "report.sh: " FILENAME " lacks paths" > "/dev/stderr"
        exit 1
      }
      if (wns != "") {
        printf "setup wns      %s ps\n", wns
        printf "setup tns      %s ps\n", tns
      }
      printf "\nworst %s (slack ps, start -> end, one per end bus, %d paths read)\n", title, paths
      for (i = 1; i <= shown; i++) {
        print row[i]
      }
    }
  ' "$2"
}

if ! grep -q '^worst slack max -*[0-9.]*$' "$timing" || ! grep -q '^tns max -*[0-9.]*$' "$timing"; then
  echo "report.sh: $timing lacks the slack summary" >&2
  exit 1
fi
paths "paths" "$timing"
paths "register-to-register paths" "$timing_reg"
paths "input-port paths" "$timing_in"
paths "output-port paths" "$timing_out"
