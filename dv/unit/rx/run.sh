#!/bin/sh
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
# Sources are named from the top of the tree, so a mutant's copy generates the
# same C++ and the compiler cache serves every file the mutant leaves alone.
cd "$ROOT"
BUILD=${BUILD_DIR:-/tmp/build_rx/unit}
# JOBS empty: make's job server sets the compile parallelism
JOBS=${JOBS-8}
mkdir -p "$BUILD"
status=0
built=""

# build NAME TOP SOURCES...
# A mutant run names its file in MUTATED, and a model without it is skipped.
build() {
  name=$1
  top=$2
  shift 2
  if [ -n "${MUTATED:-}" ] && ! echo " $* " | grep -q " $MUTATED "; then
    return
  fi
  built="$built $name"
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert --timing ${JOBS:+-j $JOBS} -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$top" --Mdir "$BUILD/$name" "$@" > "$BUILD/$name.log" 2>&1 \
    || { tail -30 "$BUILD/$name.log"; exit 2; }
}

build tb_rx tb_rx "rtl/tdy_pkg.sv" "rtl/tdy_rxq_pkg.sv" "rtl/tdy_fifo.sv" "rtl/tdy_ram_1r1w.sv" \
  "rtl/tdy_crc32.sv" "rtl/tdy_inb_chk_dec.sv" "rtl/tdy_inb_chk_ecrc.sv" "rtl/tdy_inb_chk_fence.sv" \
  "rtl/tdy_inb_chk.sv" "rtl/tdy_rxq_wr.sv" "rtl/tdy_rxq_desc.sv" "rtl/tdy_rxq_rd.sv" \
  "rtl/tdy_rxq_head.sv" "rtl/tdy_rxq_mark.sv" "rtl/tdy_rxq_fc.sv" "rtl/tdy_rxq.sv" "rtl/tdy_ord_rx.sv" \
  "dv/unit/tb_watchdog.sv" "dv/unit/rx/tb_rx.sv"
build tb_room tb_room "rtl/tdy_pkg.sv" "rtl/tdy_fifo.sv" "rtl/tdy_rxq_room.sv" \
  "dv/unit/tb_watchdog.sv" "dv/unit/rx/tb_room.sv"
build tb_ord_rx tb_ord_rx "rtl/tdy_pkg.sv" "rtl/tdy_ord_rx.sv" "dv/unit/tb_watchdog.sv" \
  "dv/unit/rx/tb_ord_rx.sv"

for tb in $built; do
  echo "rx $tb:"
  "$BUILD/$tb/V$tb" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/$tb.dat"} +verilator+seed+1 ${UNIT_PLUSARGS:-} || status=1
done
exit $status
