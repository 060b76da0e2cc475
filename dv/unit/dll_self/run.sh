#!/usr/bin/env bash
# Builds and runs the link-layer self-checks: run.sh [build folder]
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
rtl="$here/../../../rtl"
build="${1:-${TMPDIR:-/tmp}/tdy_dll_self}"
# JOBS empty: make's job server sets the compile parallelism
jobs="${JOBS-$(nproc 2>/dev/null || echo 2)}"
mkdir -p "$build"

common=("$rtl/tdy_pkg.sv" "$rtl/tdy_p2p_pkg.sv" "$rtl/tdy_crc32.sv" "$rtl/tdy_crc16.sv" "$here/../tb_watchdog.sv")
dll=("$rtl/tdy_fifo.sv" "$rtl/tdy_ram_1p.sv" "$rtl/tdy_ram_1r1w.sv"
  "$rtl/tdy_dll_peer.sv" "$rtl/tdy_dll_tx.sv" "$rtl/tdy_dll_rx.sv" "$rtl/tdy_dll.sv")

# build_tb model top [verilator arguments and sources]
build_tb() {
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert ${jobs:+-j $jobs} -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$2" -Mdir "$build/$1" "${@:3}" >"$build/$1.log" 2>&1 ||
    { echo "build of $1 failed, see $build/$1.log"; exit 2; }
}

build_tb tb_crc tb_crc "${common[@]}" "$here/tb_crc.sv"
build_tb tb_loop tb_loop "${common[@]}" "${dll[@]}" "$here/tb_loop.sv"
build_tb tb_loop_4k tb_loop -GREPLAY_LINES=128 "${common[@]}" "${dll[@]}" "$here/tb_loop.sv"

runs=(
  "tb_crc"
  "tb_loop +seed=1"
  "tb_loop +seed=2 +ready_pct=60"
  "tb_loop +seed=3 +throughput"
  "tb_loop +seed=4 +throughput +ready_pct=77"
  "tb_loop +seed=5 +corrupt=50 +ready_pct=70"
  "tb_loop +seed=6 +nullify=30"
  "tb_loop +seed=7 +drop_tlp=40 +drop_dllp=5"
  "tb_loop +seed=8 +corrupt=20 +nullify=20 +drop_tlp=30 +drop_dllp=4 +ready_pct=80"
  "tb_loop +seed=9 +drop_tlp=3 +drop_dllp=2 +tlps=500"
  "tb_loop_4k +seed=10 +max_payload=256 +ready_pct=90"
  "tb_loop_4k +seed=11 +corrupt=30 +drop_dllp=5 +max_payload=128"
)

passed=0
failed=0
index=0
for run in "${runs[@]}"; do
  read -r tb args <<<"$run"
  index=$((index + 1))
  # shellcheck disable=SC2086
  if "$build/$tb/V${tb%_4k}" ${UNIT_COV:+"+verilator+coverage+file+$build/$tb.$index.dat"} $args >"$build/run.log" 2>&1; then
    passed=$((passed + 1))
    echo "pass  $run"
  else
    failed=$((failed + 1))
    echo "FAIL  $run"
    tail -5 "$build/run.log"
  fi
done
echo "$passed passed, $failed failed"
((failed == 0))
