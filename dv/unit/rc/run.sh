#!/usr/bin/env bash
# Build and run the scp_rc unit test under Verilator
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build}/unit_rc
seed=${SEED:-1}

mkdir -p "$build"
echo "building scp_rc testbench in $build"
verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH -j "${UNIT_BUILD_JOBS:-2}" \
  -I"$rtl/common" \
  "$rtl/pkg/scp_pkg.sv" \
  "$rtl/enc/scp_lag.sv" \
  "$rtl/enc/scp_rc.sv" \
  "$root/dv/unit/rc/tb_scp_rc.sv" \
  --top-module tb_scp_rc --Mdir "$build" -o tb_scp_rc > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 2
}

echo "running with seed $seed"
"$build/tb_scp_rc" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$build/run.log"
grep -q " 0 failed" "$build/run.log"
