#!/bin/sh
set -e
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
# Sources are named from the top of the tree, so a mutant's copy generates the
# same C++ and the compiler cache serves every file the mutant leaves alone.
cd "$ROOT"
BUILD=${BUILD_DIR:-/tmp/build_ctl}
# JOBS empty: make's job server sets the compile parallelism
JOBS=${JOBS-8}
SOURCES="rtl/tdy_pkg.sv rtl/tdy_regs_pkg.sv rtl/tdy_regs.sv rtl/tdy_err.sv rtl/tdy_cfg.sv dv/unit/ctl/tb_ctl.sv"
status=0
for variant in ${VARIANTS:-full min}; do
  if [ "$variant" = full ]; then
    params="-GP2P_EN=1 -GECRC_EN=1 -GHOTPLUG_EN=1"
    define=1
  else
    params="-GP2P_EN=0 -GECRC_EN=0 -GHOTPLUG_EN=0"
    define=0
  fi
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style ${JOBS:+-j $JOBS} \
    --top-module tb_ctl $params -CFLAGS "-O1 -DTB_FULL_BUILD=$define -I$ROOT/include" \
    --Mdir "$BUILD/$variant" $SOURCES "$ROOT/dv/unit/ctl/tb_ctl.cpp" > "$BUILD/$variant.log" 2>&1 \
    || { tail -30 "$BUILD/$variant.log"; exit 2; }
  echo "ctl $variant build:"
  "$BUILD/$variant/Vtb_ctl" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/$variant.dat"} || status=1
done
exit $status
