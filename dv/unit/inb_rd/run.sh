#!/bin/sh
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=${BUILD_DIR:-/tmp/build_inb_rd/unit}
# JOBS empty: make's job server sets the compile parallelism
JOBS=${JOBS-8}
RTL="$ROOT/rtl"
mkdir -p "$BUILD"
status=0

# The macro variant maps the read-return buffer and the request queue onto
# the ASAP7 macro models, as in synthesis, with every unset bit random.
for variant in ${VARIANTS:-flops macros}; do
  if [ "$variant" = macros ]; then
    extra="-DTDY_RAM_MACROS $RTL/macros/*.sv --x-assign unique --x-initial unique"
    plus="+verilator+rand+reset+2"
    name=tb_inb_rd_macros
  else
    extra=""
    plus=""
    name=tb_inb_rd
  fi
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert --timing ${JOBS:+-j $JOBS} -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_inb_rd --Mdir "$BUILD/$name" $extra \
    "$RTL/tdy_pkg.sv" "$RTL/tdy_inb_rd_pkg.sv" "$RTL/tdy_fifo.sv" "$RTL/tdy_fifo_pair.sv" "$RTL/tdy_ram_1r1w.sv" "$RTL/tdy_fifo_ram.sv" \
    "$RTL/tdy_inb_cplgen.sv" "$RTL/tdy_inb_rd_req.sv" "$RTL/tdy_inb_rd_split.sv" \
    "$RTL/tdy_inb_rd_slot.sv" "$RTL/tdy_inb_rd_rbeat.sv" "$RTL/tdy_inb_rd.sv" \
    "$ROOT/dv/unit/tb_watchdog.sv" "$ROOT/dv/unit/inb_rd/tb_inb_rd.sv" \
    > "$BUILD/$name.log" 2>&1 || { tail -30 "$BUILD/$name.log"; exit 2; }

  for seed in ${SEEDS:-1 2}; do
    echo "inb_rd $variant seed $seed:"
    "$BUILD/$name/Vtb_inb_rd" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/$name.$seed.dat"} +verilator+seed+$seed ${UNIT_PLUSARGS:-} $plus > "$BUILD/$name.$seed.run" 2>&1 || status=1
    grep -v '^-' "$BUILD/$name.$seed.run" | tail -30
  done
done
exit $status
