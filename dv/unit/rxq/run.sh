#!/bin/sh
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$ROOT"
BUILD=${BUILD_DIR:-/tmp/build_rxq/unit}
# JOBS empty: make's job server sets the compile parallelism
JOBS=${JOBS-8}
mkdir -p "$BUILD"
status=0

# The receive buffer and its parts, in the order of the file list
SOURCES=""
for f in $(grep -E '^tdy_(pkg|rxq_pkg|fifo|fifo_ram|ram_1p|ram_1r1w|rxq|rxq_[a-z]+)\.sv$' rtl/tdy_rc.f); do
  case $f in
    tdy_rxq_room.sv) ;;
    *) SOURCES="$SOURCES rtl/$f" ;;
  esac
done
SOURCES="$SOURCES dv/unit/tb_watchdog.sv dv/unit/rxq/tb_rxq.sv"
if [ -n "${MUTATED:-}" ] && ! echo " $SOURCES " | grep -q " $MUTATED "; then
  exit 0
fi

for width in 512 256; do
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert --timing ${JOBS:+-j $JOBS} -Wno-fatal -Wno-lint -Wno-style \
    -GBEAT_W=$width --top-module tb_rxq --Mdir "$BUILD/w$width" $SOURCES > "$BUILD/w$width.log" 2>&1 \
    || { tail -30 "$BUILD/w$width.log"; echo "0 passed, 1 failed"; exit 2; }
done

for width in 512 256; do
  for seed in ${SEEDS:-1 2}; do
    echo "rxq $width seed $seed:"
    "$BUILD/w$width/Vtb_rxq" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/w$width.$seed.dat"} +verilator+seed+$seed ${UNIT_PLUSARGS:-} \
      > "$BUILD/w$width.$seed.run" 2>&1 || status=1
    grep -v '^-' "$BUILD/w$width.$seed.run" | grep -v '^ERROR' | tail -20
    grep '^ERROR' "$BUILD/w$width.$seed.run" | head -12
  done
done
exit $status
