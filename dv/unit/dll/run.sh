#!/bin/sh

set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
# Sources are named from the top of the tree, so a mutant's copy generates the
# same C++ and the compiler cache serves every file the mutant leaves alone.
cd "$root"
build=${BUILD_DIR:-/tmp/build_dll_unit}
# JOBS empty: make's job server sets the compile parallelism
jobs=${JOBS-8}
mkdir -p "$build"

sources="rtl/tdy_pkg.sv rtl/tdy_p2p_pkg.sv rtl/tdy_fifo.sv rtl/tdy_ram_1p.sv rtl/tdy_ram_1r1w.sv"
for file in rtl/tdy_crc*.sv rtl/tdy_dll*.sv; do
  [ -f "$file" ] && sources="$sources $file"
done

# One model per beat width, each with the replay buffer of its port
build_model() {
  width=$1
  bytes=$((width * 64))
  mkdir -p "$build/w$width"
  if ! verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --cc --exe --build --assert ${jobs:+-j $jobs} -O2 --top-module tdy_dll \
      -GBEAT_W=$width -GREPLAY_BYTES=$bytes -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
      -CFLAGS "-std=c++17 -O1 -I$root/dv/unit/dll -DTB_BEAT_W=$width -DTB_REPLAY_BYTES=$bytes" \
      --Mdir "$build/w$width" -o Vtb_dll \
      $sources "$root/dv/unit/dll/tb_dll.cpp" > "$build/w$width/build.log" 2>&1; then
    tail -n 30 "$build/w$width/build.log"
    return 1
  fi
}

widths=${VARIANTS:-256 512}
for width in $widths; do
  if ! build_model "$width"; then
    echo "0 passed, 1 failed"
    exit 2
  fi
done

# Both models run, and the last line adds up their results.
passed=0
failed=0
status=0
for width in $widths; do
  log="$build/w$width/dll.run"
  "$build/w$width/Vtb_dll" ${UNIT_COV:+"+verilator+coverage+file+$build/dll$width.dat"} ${UNIT_PLUSARGS:-} "$@" \
    > "$log" 2>&1 || status=1
  grep -v '^[0-9]* passed, [0-9]* failed$' "$log" | sed "s/^/[$width] /"
  counts=$(tail -n 1 "$log")
  case $counts in
    *" passed, "*" failed")
      passed=$((passed + ${counts%% passed*}))
      rest=${counts#* passed, }
      failed=$((failed + ${rest%% failed*}))
      ;;
    *)
      echo "[$width] model ended without a result line"
      failed=$((failed + 1))
      ;;
  esac
done
echo "$passed passed, $failed failed"
[ "$status" = 0 ] && [ "$failed" = 0 ]
