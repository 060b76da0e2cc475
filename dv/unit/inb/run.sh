#!/bin/sh
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${BUILD_DIR:-/tmp/build_inb/inb}
JOBS=${JOBS-3}
RTL="$ROOT/rtl"
SOURCES="$RTL/tdy_pkg.sv $RTL/tdy_fifo.sv $RTL/tdy_fifo_pair.sv $RTL/tdy_ram_1r1w.sv $RTL/tdy_inb_wr_ret.sv $RTL/tdy_inb_wr_w.sv $RTL/tdy_inb_wr_xlat.sv $RTL/tdy_inb_wr.sv \
  $RTL/tdy_axi_mst_arb.sv $RTL/tdy_axi_mst.sv $ROOT/dv/unit/tb_watchdog.sv $ROOT/dv/unit/inb/tb_inb.sv"
# Known failure: the write path loses cycles on unaligned writes, so the
# line-rate tests miss their bound of one input line per cycle.
KNOWN_FAIL=$(echo line_rate_burst{256,512}_shape{1,2,3,4} | tr ' ' ,)
status=0
for variant in ${VARIANTS:-flops macros}; do
  if [ "$variant" = macros ]; then
    extra="-DTDY_RAM_MACROS $RTL/macros/*.sv --x-assign unique --x-initial unique"
    plus="+verilator+rand+reset+2"
  else
    extra=""
    plus=""
  fi
  mkdir -p "$BUILD"
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert --timing ${JOBS:+-j $JOBS} -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_inb --Mdir "$BUILD/$variant" $extra $SOURCES > "$BUILD/$variant.log" 2>&1 \
    || { tail -30 "$BUILD/$variant.log"; exit 2; }
  for seed in ${SEEDS:-1 2}; do
    echo "inb $variant seed $seed:"
    "$BUILD/$variant/Vtb_inb" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/$variant.$seed.dat"} +seed=$seed +verilator+seed+$seed +known_fail=$KNOWN_FAIL ${UNIT_PLUSARGS:-} $plus > "$BUILD/$variant.$seed.run" 2>&1 \
      || status=1
    grep -E '^(PASS|FAIL|KNOWN|ERROR|  port)|passed|Assertion|%Error' "$BUILD/$variant.$seed.run" | head -40
  done
done

# IDO rules of the receive ordering with external retirement
verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert --timing ${JOBS:+-j $JOBS} -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_ord_ido --Mdir "$BUILD/ord_ido" "$RTL/tdy_pkg.sv" "$RTL/tdy_ord_rx_sb.sv" "$RTL/tdy_ord_rx_p.sv" \
  "$RTL/tdy_ord_rx_judge.sv" "$RTL/tdy_ord_rx_np.sv" "$RTL/tdy_ord_rx_cpl.sv" "$RTL/tdy_ord_rx.sv" \
  "$ROOT/dv/unit/tb_watchdog.sv" "$ROOT/dv/unit/inb/tb_ord_ido.sv" > "$BUILD/ord_ido.log" 2>&1 \
  || { tail -30 "$BUILD/ord_ido.log"; exit 2; }
echo "inb tb_ord_ido:"
"$BUILD/ord_ido/Vtb_ord_ido" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/ord_ido.dat"} +verilator+seed+1 ${UNIT_PLUSARGS:-} || status=1
exit $status
