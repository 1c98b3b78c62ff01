#!/bin/bash
# usage: dv/formal/equiv/wb_select.sh [REV]   (from the repository root)
# proves spw_wb cycle-equivalent to its form at REV (by default the last one
# with the indexed write select), at the shipped and the layout size
set -u
BUILD=${BUILD:-build}
TIMEOUT=${TIMEOUT:-900}
REV=${1:-5104d37}

for tool in git sby yosys yosys-smtbmc bitwuzla; do
  command -v "$tool" >/dev/null || { echo "wb_select: $tool not found"; exit 1; }
done

mkdir -p "$BUILD/formal"
work=$(cd "$BUILD/formal" && pwd)/wb_select
rm -rf "$work"
mkdir -p "$work/include"
cp rtl/include/spw_params.vh rtl/include/spw_ops.vh "$work/include/"
cp rtl/spw_write_hold.v rtl/spw_wb.v dv/formal/equiv/spw_wb_select_miter.sv \
  dv/formal/equiv/wb_select.sby "$work/"

# the old form gets module names of its own
for file in spw_wb spw_write_hold; do
  if ! git show "$REV:rtl/$file.v" >"$work/$file.old"; then
    echo "wb_select: rtl/$file.v not found at $REV"
    exit 1
  fi
  sed -e 's/\<spw_wb\>/spw_wb_gold/' -e 's/\<spw_write_hold\>/spw_write_hold_gold/' \
    "$work/$file.old" >"$work/${file}_gold.v"
done

status=0
for task in full reduced; do
  begin=$(date +%s)
  (cd "$work" && timeout "$TIMEOUT" sby -f wb_select.sby "$task") >"$work/$task.log" 2>&1
  seconds=$(($(date +%s) - begin))
  if grep -q 'DONE (PASS' "$work/$task.log"; then
    echo "PASS  wb_select $task: equivalent to rtl/spw_wb.v at $REV, unbounded, $seconds s"
  else
    echo "FAIL  wb_select $task: no proof after $seconds s (see $work/$task.log)"
    status=1
  fi
done
exit $status
