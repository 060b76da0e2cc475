#!/bin/sh
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${BUILD_DIR:-/tmp/build_msg/unit}
JOBS=${JOBS-8}
RTL="$ROOT/rtl"
mkdir -p "$BUILD"
status=0

# build NAME SOURCES...
build() {
  name=$1
  shift
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT_RUN:-${UNIT_OPT:-}} --binary --assert --timing ${JOBS:+-j $JOBS} -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$name" --Mdir "$BUILD/$name" "$@" > "$BUILD/$name.log" 2>&1 \
    || { tail -30 "$BUILD/$name.log"; exit 2; }
}

MSG="$RTL/tdy_pkg.sv $RTL/tdy_regs_pkg.sv $RTL/tdy_fifo.sv $RTL/tdy_msg_irq.sv $RTL/tdy_msg_tx.sv $RTL/tdy_msg.sv"
build tb_msg $MSG "$ROOT/dv/unit/tb_watchdog.sv" "$ROOT/dv/unit/msg/tb_msg.sv"
build tb_msg_ord $MSG "$RTL/tdy_ord_rx_sb.sv" "$RTL/tdy_ord_rx_p.sv" "$RTL/tdy_ord_rx_judge.sv" \
  "$RTL/tdy_ord_rx_np.sv" "$RTL/tdy_ord_rx_cpl.sv" "$RTL/tdy_ord_rx.sv" "$ROOT/dv/unit/tb_watchdog.sv" \
  "$ROOT/dv/unit/msg/tb_msg_ord.sv"

for seed in ${SEEDS:-1 2 3}; do
  for tb in tb_msg tb_msg_ord; do
    echo "msg $tb seed $seed:"
    "$BUILD/$tb/V$tb" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/$tb.$seed.dat"} +verilator+seed+$seed ${UNIT_PLUSARGS:-} > "$BUILD/$tb.$seed.run" 2>&1 || status=1
    grep -v '^-' "$BUILD/$tb.$seed.run" | tail -2 || true
  done
done
exit $status
