#!/bin/sh
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${BUILD_DIR:-/tmp/build_inb_rd/unit}
JOBS=${JOBS:-8}
RTL="$ROOT/rtl"
mkdir -p "$BUILD"
status=0

verilator ${UNIT_VFLAGS:-} --binary --assert --timing -j "$JOBS" -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_inb_rd --Mdir "$BUILD/tb_inb_rd" \
  "$RTL/tdy_pkg.sv" "$RTL/tdy_inb_rd_pkg.sv" "$RTL/tdy_fifo.sv" "$RTL/tdy_ram_1r1w.sv" "$RTL/tdy_fifo_ram.sv" \
  "$RTL/tdy_inb_cplgen.sv" "$RTL/tdy_inb_rd.sv" \
  "$ROOT/dv/unit/tb_watchdog.sv" "$ROOT/dv/unit/inb_rd/tb_inb_rd.sv" \
  > "$BUILD/tb_inb_rd.log" 2>&1 || { tail -30 "$BUILD/tb_inb_rd.log"; exit 2; }

for seed in ${SEEDS:-1 2}; do
  echo "inb_rd seed $seed:"
  "$BUILD/tb_inb_rd/Vtb_inb_rd" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/tb_inb_rd.$seed.dat"} +verilator+seed+$seed > "$BUILD/tb_inb_rd.$seed.run" 2>&1 || status=1
  grep -v '^-' "$BUILD/tb_inb_rd.$seed.run" | tail -30
done
exit $status
