#!/bin/sh
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
# Sources are named from the top of the tree, so a mutant's copy generates the
# same C++ and the compiler cache serves every file the mutant leaves alone.
cd "$ROOT"
BUILD=${BUILD_DIR:-/tmp/build_out/axi_out}
# JOBS empty: make's job server sets the compile parallelism
JOBS=${JOBS-8}
SOURCES="rtl/tdy_pkg.sv rtl/tdy_axi_out_pkg.sv rtl/tdy_fifo.sv rtl/tdy_ram_1r1w.sv \
  rtl/tdy_axi_out_rr.sv rtl/tdy_axi_out_dec.sv rtl/tdy_axi_out_share.sv \
  rtl/tdy_axi_out_refq.sv rtl/tdy_axi_out_issue.sv rtl/tdy_axi_out_rd_split.sv \
  rtl/tdy_axi_out_rd_free.sv rtl/tdy_axi_out_rd_hdr.sv rtl/tdy_axi_out_rd_entry.sv \
  rtl/tdy_axi_out_rd_answer.sv rtl/tdy_axi_out_rd.sv \
  rtl/tdy_axi_out_rret.sv rtl/tdy_axi_out_wpack_scan.sv rtl/tdy_axi_out_wpack_bank.sv \
  rtl/tdy_axi_out_wpack_line.sv rtl/tdy_axi_out_wpack.sv rtl/tdy_axi_out_wr.sv \
  rtl/tdy_axi_out_lcfg.sv \
  rtl/tdy_axi_out_wr_cmd.sv rtl/tdy_axi_out_wr_beat.sv rtl/tdy_axi_out_wr_npq.sv rtl/tdy_axi_out_wr_bdone.sv \
  rtl/tdy_id_list.sv rtl/tdy_axi_out_bord.sv rtl/tdy_axi_out.sv dv/unit/tb_watchdog.sv dv/unit/axi_out/tb_axi_out.sv"
status=0
for variant in ${VARIANTS:-flops macros}; do
  if [ "$variant" = macros ]; then
    extra="-DTDY_RAM_MACROS rtl/macros/*.sv --x-assign unique --x-initial unique"
    plus="+verilator+rand+reset+2"
  else
    extra=""
    plus=""
  fi
  mkdir -p "$BUILD"
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert --timing ${JOBS:+-j $JOBS} -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_axi_out --Mdir "$BUILD/$variant" $extra $SOURCES > "$BUILD/$variant.log" 2>&1 \
    || { tail -30 "$BUILD/$variant.log"; exit 2; }
  for seed in ${SEEDS:-1 2 3}; do
    echo "axi_out $variant seed $seed:"
    "$BUILD/$variant/Vtb_axi_out" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/$variant.$seed.dat"} +seed=$seed +verilator+seed+$seed ${UNIT_PLUSARGS:-} $plus > "$BUILD/$variant.$seed.run" 2>&1 \
      || status=1
    grep -v '^-' "$BUILD/$variant.$seed.run" | tail -1
  done
done
exit $status
