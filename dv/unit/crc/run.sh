#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
# Sources are named from the top of the tree, so a mutant's copy generates the
# same C++ and the compiler cache serves every file the mutant leaves alone.
cd "$root"
build=${BUILD_DIR:-/tmp/build_crc_unit}
# JOBS empty: make's job server sets the compile parallelism
jobs=${JOBS-8}
mkdir -p "$build"

# Optional parameters are passed only when the headers declare them
defines=""
if sed -n '/^module/,/);/p' rtl/tdy_crc32.sv | grep -q 'parameter int unsigned STAGES'; then
  defines="$defines +define+TB_CRC_STAGES"
fi
if sed -n '/^module/,/);/p' rtl/tdy_ecrc_gen.sv | grep -q 'parameter int unsigned BEAT_W'; then
  defines="$defines +define+TB_ECRC_BEAT_W"
fi

sources="rtl/tdy_pkg.sv rtl/tdy_fifo.sv rtl/tdy_crc32.sv rtl/tdy_ecrc_gen.sv \
  dv/unit/tb_watchdog.sv dv/unit/crc/tb_crc_unit.sv"
if ! verilator ${UNIT_VFLAGS:-} ${UNIT_OPT_RUN:-${UNIT_OPT:-}} --binary --assert ${jobs:+-j $jobs} --top-module tb_crc_unit \
    -Wno-fatal -Wno-lint -Wno-style $defines --Mdir "$build/model" $sources > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 2
fi
status=0
for seed in ${SEEDS:-1}; do
  echo "crc seed $seed:"
  "$build/model/Vtb_crc_unit" ${UNIT_COV:+"+verilator+coverage+file+$build/crc.$seed.dat"} \
    +verilator+seed+$seed +seed=$seed ${UNIT_PLUSARGS:-} > "$build/run.$seed.log" 2>&1 || status=1
  grep -v '^-' "$build/run.$seed.log" | tail -20 || true
done
exit $status
