#!/bin/sh
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${BUILD_DIR:-/tmp/build_p2p/unit}
JOBS=${JOBS-8}
RTL="$ROOT/rtl"
mkdir -p "$BUILD"
status=0

verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert --timing ${JOBS:+-j $JOBS} -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_p2p --Mdir "$BUILD/tb_p2p" \
  "$RTL/tdy_pkg.sv" "$RTL/tdy_p2p_pkg.sv" "$RTL/tdy_fifo.sv" "$RTL/tdy_p2p_conv.sv" \
  "$RTL/tdy_p2p_merge.sv" "$RTL/tdy_p2p_ans.sv" "$RTL/tdy_p2p_skid.sv" "$RTL/tdy_p2p.sv" \
  "$ROOT/dv/unit/tb_watchdog.sv" "$ROOT/dv/unit/p2p/tb_p2p.sv" > "$BUILD/tb_p2p.log" 2>&1 \
  || { tail -30 "$BUILD/tb_p2p.log"; exit 2; }

for seed in ${SEEDS:-1 2 3}; do
  echo "p2p tb_p2p seed $seed:"
  "$BUILD/tb_p2p/Vtb_p2p" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/tb_p2p.$seed.dat"} +verilator+seed+$seed ${UNIT_PLUSARGS:-} > "$BUILD/tb_p2p.$seed.run" 2>&1 || status=1
  grep -v '^-' "$BUILD/tb_p2p.$seed.run" | tail -2 || true
done
exit $status
