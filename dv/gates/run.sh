#!/bin/sh
set -u

netlist=${1:?usage: run.sh NETLIST}
BUILD=${BUILD:-build}
VERILATOR=${VERILATOR:-verilator}
GATE_TEST=${GATE_TEST:-random_fences}
GATE_CHECKS=${GATE_CHECKS:-reset top}
GATE_BLOCKS=${GATE_BLOCKS:-spw_fe spw_xbar spw_park_pool spw_fill_stage spw_mshr spw_wb spw_tag_arb spw_tag_pipe spw_amo spw_bank spw_l2_port}
out=$BUILD/gates
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
libs=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
status=0

if [ ! -s "$netlist" ]; then
  echo "gates: no netlist at $netlist" >&2
  exit 1
fi
if [ ! -f "$cells/empty.v" ] || ! ls "$libs"/asap7sc7p5t_*_RVT_SS_*.lib* >/dev/null 2>&1; then
  echo "gates: no ASAP7 cell models or Liberty files under ${FLOW_HOME:-} (FLOW_HOME)" >&2
  exit 1
fi
args=$(awk -v test="$GATE_TEST" '$1 == test { $1 = ""; print; found = 1 } END { exit !found }' \
  dv/tests/list.txt) || {
  echo "gates: $GATE_TEST is not in dv/tests/list.txt" >&2
  exit 1
}
mkdir -p "$out"
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
fi

# The macro models of the bank testbench return the old word when a row is
# read and written on one edge.
macros="dv/unit/bank_array/fakeregfile_128x64.sv dv/unit/bank_array/fakeregfile_64x64.sv"

# wall time and peak resident size of the largest process, from time -v
usage() {
  awk '/Elapsed \(wall/ { wall = $NF } /Maximum resident/ { rss = $NF }
    END { if (wall != "") printf "%s wall, %.2f GB peak", wall, rss / 1048576 }' "$1"
}

for check in $GATE_CHECKS; do
  case $check in
  reset)
    echo "gates: reset from unknown state on $netlist"
    # shellcheck disable=SC2086
    if /usr/bin/time -v -o "$out/reset.build.time" \
      iverilog -g2012 -gno-specify -s tb_gates_reset -o "$out/reset.vvp" \
      dv/gates/tb_gates_reset.sv "$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v" $macros \
      "$netlist" >"$out/reset.build.log" 2>&1; then
      /usr/bin/time -v -o "$out/reset.run.time" \
        timeout 3600 vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1
      if grep -q '^PASS$' "$out/reset.log"; then
        echo "PASS  gates_reset_from_x"
      else
        echo "FAIL  gates_reset_from_x (see $out/reset.log)"
        status=1
      fi
      echo "gates: reset build $(usage "$out/reset.build.time"), run $(usage "$out/reset.run.time")"
    else
      echo "FAIL  gates_reset_from_x (build, see $out/reset.build.log)"
      status=1
    fi
    ;;
  top)
    echo "gates: top-level test $GATE_TEST on $netlist"
    mkdir -p "$out/top"
    top=$(cd "$out/top" && pwd)
    rm -rf "$top/lib" "$top/units" "$top/tb" "$top"/*.lib "$top"/*.time

    # cell functions from the Liberty views
    for lib in "$libs"/asap7sc7p5t_*_RVT_SS_*.lib*; do
      case $lib in
      *.gz) gzip -dc "$lib" >"$top/$(basename "$lib" .gz)" ;;
      *) cp "$lib" "$top/" ;;
      esac
    done
    if ! yosys -q -l "$top/cells.log" \
      -p "read_liberty -ignore_miss_func $(echo "$top"/*.lib); write_verilog -noattr $top/cells.v" \
      >/dev/null 2>&1; then
      echo "FAIL  gates_$GATE_TEST (cell models, see $top/cells.log)"
      status=1
      continue
    fi

    # Escaped module names carry the instance path, which Verilator cannot
    # use as a library name, so each becomes a plain identifier.
    perl -pe 's/\\(spw_\w+)\$spw_l1d_train(\S*)/my ($unit, $path) = ($1, $2); $path =~ s#\W#_#g; "$unit$path"/ge' \
      "$netlist" >"$top/netlist.v"

    # one file per module, units apart from the rest
    mkdir -p "$top/units" "$top/lib"
    pattern="^($(echo "$GATE_BLOCKS" | tr ' ' '|'))_"
    awk -v top="$top" -v pattern="$pattern" '
      /^module / { name = $2; sub(/\(.*/, "", name)
        file = top "/" (name ~ pattern ? "units" : "lib") "/" name ".v" }
      file != "" { print > file }
      /^endmodule/ { close(file); file = "" }' "$top/netlist.v"
    if [ -z "$(ls "$top/units")" ] || [ ! -f "$top/lib/spw_l1d_train.v" ]; then
      echo "FAIL  gates_$GATE_TEST (no top or no module of $GATE_BLOCKS in the netlist)"
      status=1
      continue
    fi

    # Units that hold no other unit are built first, two at a time with one
    # compile job each, largest first. A unit that holds others is built
    # after them, with their wrappers.
    : >"$top/leaves.txt"
    : >"$top/parents.txt"
    for unit in $(ls -S "$top"/units/*.v); do
      children=$(awk '$1 ~ /^spw_/ { print $1 }' "$unit" | grep -E "$pattern" | sort -u)
      if [ -z "$children" ]; then
        echo "$unit" >>"$top/leaves.txt"
      else
        echo "$unit" $(for child in $children; do echo "$top/$child/$child.sv"; done) >>"$top/parents.txt"
      fi
    done
    VERILATOR=$VERILATOR xargs -P 2 -L 1 sh dv/gates/unit.sh "$top" <"$top/leaves.txt" | tee "$top/build.log"
    VERILATOR=$VERILATOR xargs -P 2 -L 1 sh dv/gates/unit.sh "$top" <"$top/parents.txt" | tee -a "$top/build.log"
    libraries=""
    for unit in $(cut -d' ' -f1 "$top/parents.txt" "$top/leaves.txt"); do
      name=$(basename "$unit" .v)
      libraries="$libraries $top/$name/$name.sv $top/$name/lib$name.a"
    done

    # shellcheck disable=SC2086
    if ! grep -q failed "$top/build.log" && /usr/bin/time -v -o "$top/tb.time" \
      $VERILATOR --binary --timing --x-assign unique --x-initial unique \
      -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/10ps -Irtl/include -Idv/tb \
      --build-jobs 2 -CFLAGS -O1 --output-split-cfuncs 2000 --top-module tb_spw_l1d \
      -y "$top/lib" "$top/cells.v" $macros $libraries -f dv/tb/files.f dv/model/*.c \
      --Mdir "$top/tb" -o sim >"$top/tb.log" 2>&1; then
      # shellcheck disable=SC2086
      /usr/bin/time -v -o "$top/run.time" \
        timeout 3600 "$top/tb/sim" +verilator+rand+reset+2 $args >"$out/top_$GATE_TEST.log" 2>&1
      if grep -q '^TEST PASSED' "$out/top_$GATE_TEST.log" &&
        ! grep -q -e '%Error' -e '%Fatal' -e 'Assertion failed' "$out/top_$GATE_TEST.log"; then
        echo "PASS  gates_$GATE_TEST"
      else
        echo "FAIL  gates_$GATE_TEST (see $out/top_$GATE_TEST.log)"
        status=1
      fi
    else
      echo "FAIL  gates_$GATE_TEST (build, see $top/build.log and $top/tb.log)"
      status=1
    fi
    for time in "$top"/*.time; do
      echo "gates: $(basename "$time" .time) $(usage "$time")"
    done
    ;;
  *)
    echo "gates: unknown check $check" >&2
    status=1
    ;;
  esac
done

exit $status
