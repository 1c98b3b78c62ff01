#!/bin/sh
set -u

netlist=${1:?usage: run.sh NETLIST}
BUILD=${BUILD:-build}
VERILATOR=${VERILATOR:-verilator}
GATE_TEST=${GATE_TEST:-random_fences}
GATE_CHECKS=${GATE_CHECKS:-reset top}
GATE_BLOCKS=${GATE_BLOCKS:-spw_fe spw_xbar spw_park_pool spw_fill_stage spw_mshr spw_wb spw_tag_arb spw_tag_pipe spw_amo spw_bank spw_l2_port}
GATE_JOBS=${GATE_JOBS:-3}
GATE_MEM_FLOOR=${GATE_MEM_FLOOR:-5120}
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

    # Units are built up to GATE_JOBS at a time, largest first, each with one
    # compile job. A unit that holds others waits for their wrappers. A unit
    # starts only if the available memory, less what the running builds are
    # still expected to take and its own estimate, stays above GATE_MEM_FLOOR
    # (MB). Verilator took about 220 bytes per byte of unit netlist.
    : >"$top/queue.txt"
    for unit in $(ls -S "$top"/units/*.v); do
      name=$(basename "$unit" .v)
      children=$(awk '$1 ~ /^spw_/ { print $1 }' "$unit" | grep -E "$pattern" | sort -u | tr '\n' ' ')
      echo "$name $(($(wc -c <"$unit") / 4500 + 300)) $children" >>"$top/queue.txt"
    done
    cp "$top/queue.txt" "$top/units.txt"
    : >"$top/build.log"
    rm -f "$top"/*.rc "$top"/*.job
    begin=$(date +%s)
    last=$begin
    running=1
    while [ -s "$top/queue.txt" ] || [ "$running" -gt 0 ]; do
      running=0
      pending=0
      for job in "$top"/*.job; do
        [ -f "$job" ] || continue
        name=$(basename "$job" .job)
        if [ -f "$top/$name.rc" ]; then
          rm -f "$job"
          continue
        fi
        read -r group need <"$job"
        # once Verilator has handed over to make, the compile needs far less
        set -- $(ps -e -o pgid=,rss=,comm= | awk -v group="$group" '
          $1 == group { sum += $2; if ($3 == "make") make = 1; if ($3 == "verilator_bin") vl = 1 }
          END { print int(sum / 1024), (make && !vl) }')
        rss=$1
        [ "$2" = 1 ] && [ "$need" -gt 2000 ] && need=2000
        running=$((running + 1))
        [ "$rss" -lt "$need" ] && pending=$((pending + need - rss))
      done
      if grep -qv '^0$' "$top"/*.rc 2>/dev/null; then
        [ "$running" -gt 0 ] && { sleep 10; continue; }
        break
      fi

      : >"$top/queue.next"
      started=0
      while read -r name need children; do
        ready=1
        wrappers=""
        for child in $children; do
          [ "$(cat "$top/$child.rc" 2>/dev/null)" = 0 ] || ready=0
          wrappers="$wrappers $top/$child/$child.sv"
        done
        available=$(awk '/^MemAvailable:/ { print int($2 / 1024) }' /proc/meminfo)
        if [ "$ready" = 1 ] && [ "$running" -lt "$GATE_JOBS" ] &&
          [ $((available - pending - need)) -ge "$GATE_MEM_FLOOR" ]; then
          # shellcheck disable=SC2086
          setsid -w sh -c 'echo "$$ $1" >"$2"; shift 2; VERILATOR=$0 exec sh dv/gates/unit.sh "$@"' \
            "$VERILATOR" "$need" "$top/$name.job" "$top" "$top/units/$name.v" $wrappers \
            >>"$top/build.log" 2>&1 </dev/null && echo 0 >"$top/$name.rc" || echo 1 >"$top/$name.rc" &
          while [ ! -f "$top/$name.job" ] && [ ! -f "$top/$name.rc" ]; do sleep 1; done
          echo "gates: $name started at $(($(date +%s) - begin)) s, $available MB available"
          running=$((running + 1))
          pending=$((pending + need))
          started=1
        else
          echo "$name $need $children" >>"$top/queue.next"
        fi
      done <"$top/queue.txt"
      mv "$top/queue.next" "$top/queue.txt"

      # give up after half an hour with nothing running for want of memory
      [ "$started" = 1 ] || [ "$running" -gt 0 ] && last=$(date +%s)
      if [ $(($(date +%s) - last)) -gt 1800 ]; then
        echo "gates: no memory for the next unit for 30 minutes" | tee -a "$top/build.log"
        break
      fi
      sleep 10
    done
    cat "$top/build.log"
    echo "gates: units built in $(($(date +%s) - begin)) s"
    if [ -s "$top/queue.txt" ]; then
      echo "gates: $(cut -d' ' -f1 "$top/queue.txt" | tr '\n' ' ')failed, not built" | tee -a "$top/build.log"
    fi
    # a parent's library goes ahead of its children's for the static link
    libraries=""
    for name in $(awk 'NF > 2 { print $1 }' "$top/units.txt") $(awk 'NF == 2 { print $1 }' "$top/units.txt"); do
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
