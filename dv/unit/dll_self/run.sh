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
  "$rtl/tdy_dll_peer.sv" "$rtl/tdy_dll_tx.sv" "$rtl/tdy_dll_rx.sv" "$rtl/tdy_dll_ctl.sv"
  "$rtl/tdy_dll_sched.sv" "$rtl/tdy_dll_out.sv" "$rtl/tdy_dll.sv")

# build_tb model top [verilator arguments and sources]
build_tb() {
  verilator ${UNIT_VFLAGS:-} ${UNIT_OPT:-} --binary --assert ${jobs:+-j $jobs} -Wno-fatal -Wno-lint -Wno-style \
    --top-module "$2" -Mdir "$build/$1" "${@:3}" >"$build/$1.log" 2>&1 ||
    { echo "build of $1 failed, see $build/$1.log"; exit 2; }
}

build_tb tb_crc tb_crc "${common[@]}" "$here/tb_crc.sv"
build_tb tb_crc_w16 tb_crc -GDWORDS=16 "${common[@]}" "$here/tb_crc.sv"
build_tb tb_loop tb_loop "${common[@]}" "${dll[@]}" "$here/tb_loop.sv"
build_tb tb_loop_4k tb_loop -GREPLAY_BYTES=4096 "${common[@]}" "${dll[@]}" "$here/tb_loop.sv"
build_tb tb_loop_w512 tb_loop -GBEAT_W=512 -GREPLAY_BYTES=32768 "${common[@]}" "${dll[@]}" "$here/tb_loop.sv"
build_tb tb_loop_w512_4k tb_loop -GBEAT_W=512 -GREPLAY_BYTES=4096 "${common[@]}" "${dll[@]}" "$here/tb_loop.sv"

runs=(
  "tb_crc"
  "tb_crc_w16"
  "tb_loop +seed=1"
  "tb_loop +seed=2 +ready_pct=60"
  "tb_loop +seed=3 +throughput"
  "tb_loop +seed=4 +throughput +ready_pct=77"
  "tb_loop +seed=5 +corrupt=50 +ready_pct=70"
  "tb_loop +seed=6 +nullify=30"
  "tb_loop +seed=7 +drop_tlp=40 +drop_dllp=5"
  "tb_loop +seed=8 +corrupt=20 +nullify=20 +drop_tlp=30 +drop_dllp=4 +ready_pct=80"
  "tb_loop +seed=9 +drop_tlp=3 +drop_dllp=2 +tlps=500"
  "tb_loop +seed=12 +blackout=4000"
  "tb_loop_4k +seed=10 +max_payload=256 +ready_pct=90"
  "tb_loop_4k +seed=11 +corrupt=30 +drop_dllp=5 +max_payload=128"
  "tb_loop_w512 +seed=21"
  "tb_loop_w512 +seed=22 +ready_pct=60"
  "tb_loop_w512 +seed=23 +throughput"
  "tb_loop_w512 +seed=24 +throughput +ready_pct=45"
  "tb_loop_w512 +seed=25 +corrupt=50 +ready_pct=70"
  "tb_loop_w512 +seed=26 +nullify=30"
  "tb_loop_w512 +seed=27 +drop_tlp=40 +drop_dllp=5"
  "tb_loop_w512 +seed=28 +corrupt=20 +nullify=20 +drop_tlp=30 +drop_dllp=4 +ready_pct=80"
  "tb_loop_w512 +seed=29 +drop_tlp=3 +drop_dllp=2 +tlps=500"
  "tb_loop_w512 +seed=30 +blackout=4000"
  "tb_loop_w512 +seed=31 +tlps=4500 +max_payload=16"
  "tb_loop_w512_4k +seed=32 +max_payload=256 +ready_pct=90"
  "tb_loop_w512_4k +seed=33 +corrupt=30 +drop_dllp=5 +max_payload=128"
  "tb_loop_w512_4k +seed=34 +blackout=3000 +max_payload=32"
)

passed=0
failed=0
index=0
for run in "${runs[@]}"; do
  read -r tb args <<<"$run"
  index=$((index + 1))
  case "$tb" in
    tb_crc*) model=Vtb_crc ;;
    *) model=Vtb_loop ;;
  esac
  # shellcheck disable=SC2086
  if "$build/$tb/$model" ${UNIT_COV:+"+verilator+coverage+file+$build/$tb.$index.dat"} $args >"$build/run.log" 2>&1; then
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
