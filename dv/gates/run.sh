#!/bin/sh
set -u

netlist=${1:?usage: run.sh NETLIST}
BUILD=${BUILD:-build}
VERILATOR=${VERILATOR:-verilator}
GATE_TEST=${GATE_TEST:-random_fences}
GATE_CHECKS=${GATE_CHECKS:-reset top}
out=$BUILD/gates
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
status=0

if [ ! -s "$netlist" ]; then
  echo "gates: no netlist at $netlist" >&2
  exit 1
fi
if [ ! -f "$cells/empty.v" ]; then
  echo "gates: no ASAP7 cell models under $cells (FLOW_HOME)" >&2
  exit 1
fi
args=$(awk -v test="$GATE_TEST" '$1 == test { $1 = ""; print; found = 1 } END { exit !found }' \
  dv/tests/list.txt) || {
  echo "gates: $GATE_TEST is not in dv/tests/list.txt" >&2
  exit 1
}
mkdir -p "$out"

# Cell models with UDP tables and the platform's empty physical cells, and
# the macro models of the bank testbench, which return the old word when a
# row is read and written on one edge.
models="$(ls "$cells"/asap7sc7p5t_*_RVT_*.v) $cells/empty.v
 dv/unit/bank_array/fakeregfile_128x64.sv dv/unit/bank_array/fakeregfile_64x64.sv"

for check in $GATE_CHECKS; do
  case $check in
  reset)
    echo "gates: reset from unknown state on $netlist"
    # shellcheck disable=SC2086
    if iverilog -g2012 -gno-specify -s tb_gates_reset -o "$out/reset.vvp" \
      dv/gates/tb_gates_reset.sv $models "$netlist" >"$out/reset.build.log" 2>&1; then
      timeout 3600 vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1
      if grep -q '^PASS$' "$out/reset.log"; then
        echo "PASS  gates_reset_from_x"
      else
        echo "FAIL  gates_reset_from_x (see $out/reset.log)"
        status=1
      fi
    else
      echo "FAIL  gates_reset_from_x (build, see $out/reset.build.log)"
      status=1
    fi
    ;;
  top)
    echo "gates: top-level test $GATE_TEST on $netlist"
    # shellcheck disable=SC2086
    if $VERILATOR --binary --timing --assert --x-assign unique --x-initial unique \
      -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --timescale 1ns/10ps \
      -Irtl/include -Idv/tb --build-jobs 2 -CFLAGS -O1 --top-module tb_spw_l1d \
      $models "$netlist" -f dv/tb/files.f dv/model/*.c \
      --Mdir "$out/top" -o sim >"$out/top.build.log" 2>&1; then
      # shellcheck disable=SC2086
      timeout 3600 "$out/top/sim" +verilator+rand+reset+2 $args >"$out/top_$GATE_TEST.log" 2>&1
      if grep -q '^TEST PASSED' "$out/top_$GATE_TEST.log" &&
        ! grep -q -e '%Error' -e '%Fatal' -e 'Assertion failed' "$out/top_$GATE_TEST.log"; then
        echo "PASS  gates_$GATE_TEST"
      else
        echo "FAIL  gates_$GATE_TEST (see $out/top_$GATE_TEST.log)"
        status=1
      fi
    else
      echo "FAIL  gates_$GATE_TEST (build, see $out/top.build.log)"
      status=1
    fi
    ;;
  *)
    echo "gates: unknown check $check" >&2
    status=1
    ;;
  esac
done

exit $status
