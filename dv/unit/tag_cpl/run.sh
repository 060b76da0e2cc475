#!/bin/sh
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
# Sources are named from the top of the tree, so a mutant's copy generates the
# same C++ and the compiler cache serves every file the mutant leaves alone.
cd "$ROOT"
BUILD=${BUILD_DIR:-/tmp/build_cpl/tag_cpl}
# JOBS empty: make's job server sets the compile parallelism
JOBS=${JOBS-8}
SOURCES="rtl/tdy_pkg.sv rtl/tdy_tag_pkg.sv rtl/tdy_ram_1r1w.sv rtl/tdy_tag_req.sv rtl/tdy_tag_scan.sv \
  rtl/tdy_tag_upd.sv rtl/tdy_tag_fwd.sv rtl/tdy_tag_lines.sv rtl/tdy_tag.sv rtl/tdy_cpl.sv \
  dv/unit/tb_watchdog.sv dv/unit/tag_cpl/tb_tag_cpl.sv"
status=0
for variant in ${VARIANTS:-flops macros}; do
  if [ "$variant" = macros ]; then
    extra="-DTDY_RAM_MACROS rtl/macros/*.sv --x-assign unique --x-initial unique"
    plus="+verilator+rand+reset+2"
  else
    extra=""
    plus=""
  fi
  mkdir -p "$BUILD"
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert --timing ${JOBS:+-j $JOBS} --top-module tb_tag_cpl --Mdir "$BUILD/$variant" \
    $extra $SOURCES > "$BUILD/$variant.log" 2>&1 || { tail -30 "$BUILD/$variant.log"; exit 2; }
  for seed in ${SEEDS:-1 2 3}; do
    echo "tag_cpl $variant seed $seed:"
    "$BUILD/$variant/Vtb_tag_cpl" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/$variant.$seed.dat"} +seed=$seed +verilator+seed+$seed ${UNIT_PLUSARGS:-} $plus > "$BUILD/$variant.$seed.run" 2>&1 \
      || status=1
    grep -v '^-' "$BUILD/$variant.$seed.run" | tail -1
  done
done
exit $status
