#!/bin/sh
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
# Sources are named from the top of the tree, so a mutant's copy generates the
# same C++ and the compiler cache serves every file the mutant leaves alone.
cd "$ROOT"
BUILD=${BUILD_DIR:-/tmp/build_ecrc}
# JOBS empty: make's job server sets the compile parallelism
JOBS=${JOBS-8}
SOURCES="rtl/tdy_pkg.sv rtl/tdy_fifo.sv rtl/tdy_crc32.sv rtl/tdy_ecrc_gen.sv \
  dv/unit/tb_watchdog.sv dv/unit/ecrc/tb_ecrc.sv"
status=0
# A variant ending in _512 builds the 512-bit link datapath of the even ports.
# The CRC matrix of a 512-bit beat is a 16384-bit constant, above Verilator's
# default replication limit.
for variant in ${VARIANTS:-plain xrand plain_512 xrand_512}; do
  case "$variant" in
    xrand*)
      extra="--x-assign unique --x-initial unique"
      plus="+verilator+rand+reset+2"
      ;;
    *)
      extra=""
      plus=""
      ;;
  esac
  case "$variant" in
    *_512) width="-GBEAT_W=512 --replication-limit 16384" ;;
    *) width="-GBEAT_W=256" ;;
  esac
  mkdir -p "$BUILD"
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert ${JOBS:+-j $JOBS} --top-module tb_ecrc $width --Mdir "$BUILD/$variant" \
    $extra $SOURCES > "$BUILD/$variant.log" 2>&1 || { tail -30 "$BUILD/$variant.log"; exit 2; }
  for seed in ${SEEDS:-1 2 3}; do
    echo "ecrc $variant seed $seed:"
    "$BUILD/$variant/Vtb_ecrc" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/$variant.$seed.dat"} +verilator+seed+$seed ${UNIT_PLUSARGS:-} $plus > "$BUILD/$variant.$seed.run" 2>&1 || status=1
    grep -v '^-' "$BUILD/$variant.$seed.run" | tail -12 || true
  done
done
exit $status
