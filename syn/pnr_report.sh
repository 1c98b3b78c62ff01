#!/bin/sh
set -u

build=${1:?usage: pnr_report.sh PNR_BUILD UNIT...}
shift
status=0

printf '%-16s %8s %4s %10s %9s %9s %9s %9s %5s %6s %7s %7s\n' unit cells mac "area um2" \
  "setup WC" "hold BC" "setup BC" "hold WC" DRC routed "wall s" "peak GB"

for unit in "$@"; do
  reports=$build/reports/asap7/$unit/base
  logs=$build/logs/asap7/$unit/base
  check=$reports/pnr_check.rpt
  route=$logs/5_2_route.json
  drc=$reports/5_route_drc.rpt
  timefile=$build/$unit.time

  if [ ! -s "$check" ] || [ ! -s "$route" ] || [ ! -s "$timefile" ]; then
    echo "pnr_report.sh: $unit lacks $check, $route or $timefile" >&2
    printf '%-16s %s\n' "$unit" "no result"
    status=1
    continue
  fi

  # router DRC count and final DRC report
  router_drc=$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9][0-9]*\).*/\1/p' "$route")
  if [ -z "$router_drc" ]; then
    echo "pnr_report.sh: $route has no router DRC count" >&2
    status=1
    continue
  fi
  report_drc=0
  if [ -s "$drc" ]; then
    report_drc=$(grep -c '^violation type' "$drc")
  fi

  row=$(awk -v unit="$unit" -v router_drc="$router_drc" -v report_drc="$report_drc" \
    -v timefile="$timefile" '
    $1 ~ /^(cells|macros|area|routed|setup_WC|hold_WC|setup_BC|hold_BC)$/ && NF == 2 \
      && $2 ~ /^-?[0-9.]+$/ {
      value[$1] = $2
      next
    }
    {
      print "pnr_report.sh: " unit ": unparsed line: " $0 > "/dev/stderr"
      bad = 1
    }
    END {
      split("cells macros area routed setup_WC hold_WC setup_BC hold_BC", keys, " ")
      for (i = 1; i <= 8; i++) {
        if (!(keys[i] in value)) {
          print "pnr_report.sh: " unit ": no " keys[i] > "/dev/stderr"
          bad = 1
        }
      }
      if ((getline line < timefile) <= 0 || split(line, used, " ") != 2) {
        print "pnr_report.sh: " unit ": unparsed " timefile > "/dev/stderr"
        bad = 1
      }
      if (bad) {
        exit 2
      }
      drc = router_drc > report_drc ? router_drc : report_drc
      fail = drc > 0 || value["routed"] != 1
      for (i = 5; i <= 8; i++) {
        if (value[keys[i]] < 0) {
          fail = 1
        }
      }
      printf "%-16s %8d %4d %10.0f %9.1f %9.1f %9.1f %9.1f %5d %6s %7.0f %7.1f\n", unit,
        value["cells"], value["macros"], value["area"], value["setup_WC"], value["hold_BC"],
        value["setup_BC"], value["hold_WC"], drc, value["routed"] == 1 ? "yes" : "no",
        used[1], used[2] / 1048576
      exit fail
    }
  ' "$check")
  result=$?
  if [ -n "$row" ]; then
    echo "$row"
  else
    printf '%-16s %s\n' "$unit" "unreadable report"
  fi
  if [ $result -ne 0 ]; then
    status=1
  fi
done

if [ $status -ne 0 ]; then
  echo "pnr: FAIL"
else
  echo "pnr: clean"
fi
exit $status
