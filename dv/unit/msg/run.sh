#!/bin/sh
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${BUILD_DIR:-/tmp/build_msg/unit}
JOBS=${JOBS:-8}
RTL="$ROOT/rtl"
mkdir -p "$BUILD"
status=0

verilator --binary --assert --timing -j "$JOBS" -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_msg --Mdir "$BUILD/tb_msg" \
  "$RTL/tdy_pkg.sv" "$RTL/tdy_regs_pkg.sv" "$RTL/tdy_fifo.sv" "$RTL/tdy_msg_irq.sv" \
  "$RTL/tdy_msg_tx.sv" "$RTL/tdy_msg.sv" "$ROOT/dv/unit/tb_watchdog.sv" \
  "$ROOT/dv/unit/msg/tb_msg.sv" > "$BUILD/tb_msg.log" 2>&1 \
  || { tail -30 "$BUILD/tb_msg.log"; exit 2; }

for seed in ${SEEDS:-1 2 3}; do
  echo "msg seed $seed:"
  "$BUILD/tb_msg/Vtb_msg" +verilator+seed+$seed > "$BUILD/tb_msg.$seed.run" 2>&1 || status=1
  grep -v '^-' "$BUILD/tb_msg.$seed.run" | tail -3 || true
done
exit $status
