#!/usr/bin/env bash
# Build and run the scp_deq unit test under Verilator, against the C model
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build}/unit_deq
seed=${SEED:-1}

mkdir -p "$build"
echo "building the reference model in $build/model"
make -s -C "$root/dv/model" BUILD="$build/model" "$build/model/libscp_model.a" > "$build/model.log" 2>&1 || {
  cat "$build/model.log"
  echo "0 passed, 1 failed"
  exit 2
}

echo "building scp_deq testbench in $build"
verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH -j "${UNIT_BUILD_JOBS:-0}" -CFLAGS -O0 \
  -I"$rtl/common" -I"$root/dv/model" \
  "$rtl/pkg/scp_pkg.sv" \
  "$rtl/common/scp_fifo.sv" \
  "$rtl/common/scp_ram_1r1w.sv" \
  "$rtl/dec/scp_deq_scale.sv" \
  "$rtl/dec/scp_deq_out.sv" \
  "$rtl/dec/scp_deq.sv" \
  "$root/dv/unit/deq/tb_scp_deq.sv" "$build/model/libscp_model.a" \
  --top-module tb_scp_deq --Mdir "$build" -o tb_scp_deq > "$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  echo "0 passed, 1 failed"
  exit 2
}

echo "running with seed $seed"
"$build/tb_scp_deq" +seed="$seed" +verilator+error+limit+20 +verilator+rand+reset+2 \
  +verilator+seed+"$seed" | tee "$build/run.log"
grep -q " 0 failed" "$build/run.log"
