#!/bin/sh

set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
# Sources are named from the top of the tree, so a mutant's copy generates the
# same C++ and the compiler cache serves every file the mutant leaves alone.
cd "$root"
build=${BUILD_DIR:-/tmp/build_dll_unit}
# JOBS empty: make's job server sets the compile parallelism
jobs=${JOBS-8}
mkdir -p "$build"

sources="rtl/tdy_pkg.sv rtl/tdy_p2p_pkg.sv rtl/tdy_fifo.sv rtl/tdy_ram_1p.sv rtl/tdy_ram_1r1w.sv"
for file in rtl/tdy_crc*.sv rtl/tdy_dll*.sv; do
  [ -f "$file" ] && sources="$sources $file"
done

if ! verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --cc --exe --build --assert ${jobs:+-j $jobs} -O2 --top-module tdy_dll \
    -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
    -CFLAGS "-std=c++17 -O1 -I$root/dv/unit/dll" --Mdir "$build" -o Vtb_dll \
    $sources "$root/dv/unit/dll/tb_dll.cpp" > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 2
fi
exec "$build/Vtb_dll" ${UNIT_COV:+"+verilator+coverage+file+$build/dll.dat"} "$@"
