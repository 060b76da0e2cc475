#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
# Sources are named from the top of the tree, so a mutant's copy generates the
# same C++ and the compiler cache serves every file the mutant leaves alone.
cd "$root"
build=${BUILD_DIR:-/tmp/build_mac_pack}
# JOBS empty: make's job server sets the compile parallelism
jobs=${JOBS-8}
mkdir -p "$build"

# MAC_PACK_SOURCES names other copies of the two units, for a fault run
units=${MAC_PACK_SOURCES:-"rtl/tdy_mac_pack.sv rtl/tdy_mac_unpack.sv"}
for file in $units; do
  if [ ! -f "$file" ]; then
    echo "missing $file"
    echo "0 passed, 1 failed"
    exit 2
  fi
done

sources="rtl/tdy_pkg.sv $units dv/unit/tb_watchdog.sv dv/unit/mac_pack/tb_mac_pack.sv"
if ! verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert ${jobs:+-j $jobs} --top-module tb_mac_pack \
    -Wno-fatal -Wno-lint -Wno-style --Mdir "$build/model" $sources > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 2
fi
status=0
for seed in ${SEEDS:-1 2}; do
  echo "mac_pack seed $seed:"
  "$build/model/Vtb_mac_pack" ${UNIT_COV:+"+verilator+coverage+file+$build/mac_pack.$seed.dat"} \
    +verilator+seed+$seed +seed=$seed ${UNIT_PLUSARGS:-} > "$build/run.$seed.log" 2>&1 || status=1
  grep -v '^-' "$build/run.$seed.log" | tail -24 || true
done
exit $status
