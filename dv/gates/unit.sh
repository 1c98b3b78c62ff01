#!/bin/sh
set -u

top=${1:?usage: unit.sh TOP_DIR UNIT_FILE [WRAPPER...]}
unit=${2:?usage: unit.sh TOP_DIR UNIT_FILE [WRAPPER...]}
shift 2
name=$(basename "$unit" .v)
dir=$top/$name
macros="dv/unit/bank_array/fakeregfile_128x64.sv dv/unit/bank_array/fakeregfile_64x64.sv"

# A unit whose netlist, cell models and child wrappers are unchanged keeps
# its library from the last run.
stamp=$(cat "$unit" "$top/cells.v" $macros "$@" | md5sum | cut -d' ' -f1)
if [ -f "$dir/lib$name.a" ] && [ "$(cat "$dir/stamp" 2>/dev/null)" = "$stamp" ]; then
  echo "gates: $name unchanged"
  exit 0
fi
rm -rf "$dir"

# Verilator and the compile run one after the other, so that the compiler
# never sits beside the Verilator process of a large unit.
# shellcheck disable=SC2086
if /usr/bin/time -v -o "$top/$name.time" sh -c "
  ${VERILATOR:-verilator} --cc --lib-create $name --top-module $name \
    --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    --timescale 1ns/10ps -CFLAGS -O1 --output-split-cfuncs 2000 \
    -y $top/lib $top/cells.v $macros $* $unit --Mdir $dir &&
  make -C $dir -f \$(cd $dir && ls V*.mk | grep -v _classes.mk)" >"$top/$name.log" 2>&1; then
  echo "$stamp" >"$dir/stamp"
  echo "gates: $name built"
else
  echo "gates: $name failed, see $top/$name.log"
  exit 1
fi
