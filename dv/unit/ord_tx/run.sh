#!/bin/sh
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
# Sources are named from the top of the tree, so a mutant's copy generates the
# same C++ and the compiler cache serves every file the mutant leaves alone.
cd "$ROOT"
BUILD=${BUILD_DIR:-/tmp/build_tx/ord_tx}
# JOBS empty: make's job server sets the compile parallelism
JOBS=${JOBS-8}
SOURCES="rtl/tdy_pkg.sv rtl/tdy_ord_tx_pkg.sv rtl/tdy_p2p_pkg.sv rtl/tdy_fifo.sv rtl/tdy_ram_1r1w.sv \
  rtl/tdy_ord_tx_owe.sv rtl/tdy_ord_tx_drop.sv rtl/tdy_ord_tx_queue.sv rtl/tdy_ord_tx_ser.sv \
  rtl/tdy_ord_tx_order.sv rtl/tdy_ord_tx_credit.sv rtl/tdy_ord_tx_arb.sv rtl/tdy_ord_tx_timer.sv rtl/tdy_ord_tx.sv dv/unit/tb_watchdog.sv dv/unit/ord_tx/tb_ord_tx.sv"
status=0
# A variant ending in _512 builds the 512-bit link datapath of the even ports.
for variant in ${VARIANTS:-flops macros flops_512 macros_512}; do
  case "$variant" in
    macros*)
      extra="-DTDY_RAM_MACROS rtl/macros/*.sv --x-assign unique --x-initial unique"
      plus="+verilator+rand+reset+2"
      ;;
    *)
      extra=""
      plus=""
      ;;
  esac
  case "$variant" in
    *_512) width=512 ;;
    *) width=256 ;;
  esac
  mkdir -p "$BUILD"
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert ${JOBS:+-j $JOBS} --top-module tb_ord_tx -GBEAT_W=$width \
    --Mdir "$BUILD/$variant" $extra $SOURCES > "$BUILD/$variant.log" 2>&1 || { tail -30 "$BUILD/$variant.log"; exit 2; }
  for seed in ${SEEDS:-1 2 3}; do
    echo "ord_tx $variant seed $seed:"
    "$BUILD/$variant/Vtb_ord_tx" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/$variant.$seed.dat"} +verilator+seed+$seed ${UNIT_PLUSARGS:-} $plus > "$BUILD/$variant.$seed.run" 2>&1 || status=1
    grep -v '^-' "$BUILD/$variant.$seed.run" | tail -2 || true
  done
done
# Merge in front of the queue inputs
verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert ${JOBS:+-j $JOBS} -Wno-fatal -Wno-lint -Wno-style --top-module tb_tx_merge \
  --Mdir "$BUILD/merge" rtl/tdy_pkg.sv rtl/tdy_tx_merge.sv dv/unit/ord_tx/tb_tx_merge.sv \
  > "$BUILD/merge.log" 2>&1 || { tail -30 "$BUILD/merge.log"; exit 2; }
for seed in ${SEEDS:-1 2 3}; do
  echo "tx_merge seed $seed:"
  "$BUILD/merge/Vtb_tx_merge" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/merge.$seed.dat"} +verilator+seed+$seed ${UNIT_PLUSARGS:-} > "$BUILD/merge.$seed.run" 2>&1 || status=1
  grep -v '^-' "$BUILD/merge.$seed.run" | tail -2 || true
done
exit $status
