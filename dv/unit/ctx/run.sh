#!/usr/bin/env bash
# Build and run the scp_ctx rate shadow unit test under Verilator
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build}/unit_ctx
seed=${SEED:-1}

mkdir -p "$build"
echo "building scp_ctx testbench in $build"
# Compile without optimization, because the build takes far longer than the run
verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH -j "${UNIT_BUILD_JOBS:-0}" -CFLAGS -O0 \
  -I"$rtl/common" \
  "$rtl/pkg/scp_pkg.sv" \
  "$rtl/common/scp_ram_1r1w.sv" \
  "$rtl/enc/scp_ctx.sv" \
  "$root/dv/unit/ctx/tb_scp_ctx.sv" \
  --top-module tb_scp_ctx --Mdir "$build" -o tb_scp_ctx > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 2
}

echo "running with seed $seed"
"$build/tb_scp_ctx" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$build/run.log"
grep -q " 0 failed" "$build/run.log"
