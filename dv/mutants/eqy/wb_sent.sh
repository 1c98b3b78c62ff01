#!/bin/bash
# usage: dv/mutants/eqy/wb_sent.sh   (from the repository root)
# proves mutant row 6 equivalent to spw_wb; the mutant exists only under $BUILD
set -u
BUILD=${BUILD:-build}
TIMEOUT=${TIMEOUT:-900}
ROW=6
TABLE=dv/mutants/mutants.tsv

for tool in sby yosys yosys-smtbmc bitwuzla; do
  command -v "$tool" >/dev/null || { echo "wb_sent: $tool not found"; exit 1; }
done

file=$(awk -F'\t' -v id=$ROW '!/^#/ && $1 == id { print $3 }' "$TABLE")
old=$(awk -F'\t' -v id=$ROW '!/^#/ && $1 == id { print $5 }' "$TABLE")
new=$(awk -F'\t' -v id=$ROW '!/^#/ && $1 == id { print $6 }' "$TABLE")
[ "$file" = rtl/spw_wb.v ] || { echo "wb_sent: row $ROW does not name rtl/spw_wb.v"; exit 1; }

mkdir -p "$BUILD/mut"
work=$(cd "$BUILD/mut" && pwd)/wb_sent
rm -rf "$work"
mkdir -p "$work/include"
cp rtl/include/spw_params.vh rtl/include/spw_ops.vh "$work/include/"
cp rtl/spw_write_hold.v rtl/spw_wb.v dv/mutants/eqy/spw_wb_sent_miter.sv \
  dv/mutants/eqy/wb_sent.sby "$work/"

# the row's line is found by its text, with runs of blanks squeezed
at=$(OLD="$old" awk '
  function squeeze(text) {
    gsub(/[ \t]+/, " ", text)
    sub(/^ /, "", text)
    sub(/ $/, "", text)
    return text
  }
  BEGIN { old = squeeze(ENVIRON["OLD"]) }
  squeeze($0) == old { count++; last = NR }
  END { if (count == 1) print last }' rtl/spw_wb.v)
[ -n "$at" ] || { echo "wb_sent: old text of row $ROW not found exactly once"; exit 1; }

NEW="$new" awk -v n="$at" '
  NR == n { print ENVIRON["NEW"]; next }
  /^module spw_wb[ #(]/ { sub(/^module spw_wb/, "module spw_wb_mutant"); print; next }
  { print }' rtl/spw_wb.v >"$work/spw_wb_mutant.v"
changed=$(diff rtl/spw_wb.v "$work/spw_wb_mutant.v" | grep -c '^>')
[ "$changed" = 2 ] || { echo "wb_sent: mutant differs in $changed lines, not 2"; exit 1; }

begin=$(date +%s)
(cd "$work" && timeout "$TIMEOUT" sby -f -d run wb_sent.sby) >"$work/sby.log" 2>&1
seconds=$(($(date +%s) - begin))
if grep -q 'DONE (PASS' "$work/sby.log"; then
  echo "PASS  row $ROW ($file:$at) equivalent to the design, unbounded, $seconds s"
else
  echo "FAIL  row $ROW: no proof of equivalence after $seconds s (see $work/sby.log)"
  exit 1
fi
