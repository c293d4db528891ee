#!/usr/bin/env bash
# Build and run the scp_tcq and scp_sdh unit test under Verilator
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build}/unit_tcq
seed=${SEED:-1}

mkdir -p "$build"
echo "building scp_tcq testbench in $build"
# Compile without optimization. The run takes about 16 s longer, and compiling the large
# generated code takes minutes less.
verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH -j "${UNIT_BUILD_JOBS:-0}" -CFLAGS -O0 \
  -I"$rtl/common" \
  "$rtl/pkg/scp_pkg.sv" \
  "$rtl/common/scp_fifo.sv" \
  "$rtl/common/scp_ram_1r1w.sv" \
  "$rtl/enc/scp_tcq_cost_pkg.sv" \
  "$rtl/enc/scp_tcq_trellis_pkg.sv" \
  $(ls "$rtl"/enc/scp_tcq*.sv | grep -v '_pkg\.sv$') \
  "$rtl/enc/scp_lag.sv" \
  "$rtl/enc/scp_sdh.sv" \
  "$root/dv/unit/tcq/tb_scp_tcq.sv" \
  --top-module tb_scp_tcq --Mdir "$build" -o tb_scp_tcq > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 2
}

echo "running with seed $seed"
"$build/tb_scp_tcq" +seed="$seed" +verilator+error+limit+20 +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$build/run.log"
# An assertion of the design counts as a failure, although the run goes on past it
if grep -q "%Error" "$build/run.log"; then
  echo "assertion errors in the run"
  exit 1
fi
grep -q " 0 failed" "$build/run.log"
