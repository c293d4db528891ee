#!/usr/bin/env bash
# Build and run the trellis unit test under Verilator, against the C model
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=${RTL_DIR:-$root/rtl}
if [ "$(basename "$rtl")" != rtl ]; then
  echo "RTL_DIR must name a folder called rtl, as the file list expects"
  echo "0 passed, 1 failed"
  exit 2
fi
build=${BUILD_DIR:-$root/build}/unit_tcq_trellis
seed=${SEED:-1}

mkdir -p "$build"
echo "building the reference model in $build/model"
make -s -C "$root/dv/model" BUILD="$build/model" "$build/model/libscp_model.a" > "$build/model.log" 2>&1 || {
  cat "$build/model.log"
  echo "0 passed, 1 failed"
  exit 2
}

echo "building scp_tcq trellis testbench in $build"
# The file list names its files from the folder that holds rtl/
cd "$(dirname "$rtl")"
# Compile without optimization, because the build takes far longer than the run
verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH -j "${UNIT_BUILD_JOBS:-0}" -CFLAGS -O0 \
  -Irtl/common -I"$root/dv/model" \
  -f rtl/scp.f \
  "$root/dv/unit/tcq/tb_scp_tcq_trellis.sv" "$build/model/libscp_model.a" \
  --top-module tb_scp_tcq_trellis --Mdir "$build" -o tb_scp_tcq_trellis > "$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 2
}

echo "running with seed $seed"
"$build/tb_scp_tcq_trellis" +seed="$seed" +verilator+error+limit+20000 +verilator+rand+reset+2 \
  +verilator+seed+"$seed" | tee "$build/run.log"
grep -q " 0 failed" "$build/run.log"
