#!/usr/bin/env bash
# Build and run the scp_bace unit test under Verilator
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build}/unit_bace
seed=${SEED:-1}

mkdir -p "$build"
echo "building scp_bace testbench in $build"
# Compile without optimization, because the build takes far longer than the run
verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH -j "${UNIT_BUILD_JOBS:-0}" -CFLAGS -O0 \
  -I"$rtl/common" -I"$root/dv/unit/bace" \
  "$rtl/pkg/scp_pkg.sv" \
  "$rtl/common/scp_fifo.sv" \
  "$rtl/enc/scp_bace.sv" \
  "$root/dv/unit/bace/tb_scp_bace.sv" \
  --top-module tb_scp_bace --Mdir "$build" -o tb_scp_bace > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 2
}

echo "running with seed $seed"
"$build/tb_scp_bace" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$build/run.log"
grep -q " 0 failed" "$build/run.log"
