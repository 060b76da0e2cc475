#!/bin/sh
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
# Sources are named from the top of the tree, so a mutant's copy generates the
# same C++ and the compiler cache serves every file the mutant leaves alone.
cd "$ROOT"
BUILD=${BUILD_DIR:-/tmp/build_mac}
# JOBS empty: make's job server sets the compile parallelism
JOBS=${JOBS-8}
mkdir -p "$BUILD"
status=0
built=""

# build NAME SOURCES...
# A mutant run names its file in MUTATED, and a model without it is skipped.
build() {
  name=$1
  shift
  if [ -n "${MUTATED:-}" ] && ! echo " $* " | grep -q " $MUTATED "; then
    return
  fi
  built="$built $name"
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert --timing ${JOBS:+-j $JOBS} -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$name" --Mdir "$BUILD/$name" "$@" > "$BUILD/$name.log" 2>&1 \
    || { tail -30 "$BUILD/$name.log"; exit 2; }
}

build tb_mac_pack "rtl/tdy_pkg.sv" "rtl/tdy_mac_pack.sv" "dv/unit/tb_watchdog.sv" "dv/unit/mac/tb_mac_pack.sv"
build tb_mac_unpack "rtl/tdy_pkg.sv" "rtl/tdy_mac_unpack.sv" "dv/unit/tb_watchdog.sv" \
  "dv/unit/mac/tb_mac_unpack.sv"

for tb in $built; do
  echo "mac $tb:"
  "$BUILD/$tb/V$tb" ${UNIT_COV:+"+verilator+coverage+file+$BUILD/$tb.dat"} +verilator+seed+1 ${UNIT_PLUSARGS:-} || status=1
done
exit $status
