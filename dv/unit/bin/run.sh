#!/usr/bin/env bash
# Build and run the scp_bin unit test under Verilator
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build}/unit_bin
seed=${SEED:-1}

mkdir -p "$build/model"
echo "building the reference model in $build/model"
make -s -C "$root/dv/model" BUILD="$build/model" "$build/model/libscp_model.a" > "$build/model.log" 2>&1 || {
  cat "$build/model.log"
  echo "0 passed, 1 failed"
  exit 2
}
${CC:-gcc} -O1 -std=c99 -Wall -Wextra -I"$root/dv/model" -I"$root/sw" \
  -c "$root/dv/unit/bin/bin_model.c" -o "$build/model/bin_model.o"

echo "building scp_bin testbench in $build"
# Compile without optimization, because the build takes far longer than the run
verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH -j "${UNIT_BUILD_JOBS:-0}" -CFLAGS -O0 \
  -I"$rtl/common" -I"$root/dv/unit/bace" \
  "$rtl/pkg/scp_pkg.sv" \
  "$rtl/enc/scp_bin_pkg.sv" \
  "$rtl/common/scp_fifo.sv" \
  "$rtl/common/scp_ram_1r1w.sv" \
  "$rtl/enc/scp_bin_emit.sv" \
  "$rtl/enc/scp_bin_header.sv" \
  "$rtl/enc/scp_bin_pass.sv" \
  "$rtl/enc/scp_lag.sv" \
  "$rtl/enc/scp_bin_cap.sv" \
  "$rtl/enc/scp_bin_prep.sv" \
  "$rtl/enc/scp_bin_ts_tmpl.sv" \
  "$rtl/enc/scp_bin_ts.sv" \
  "$rtl/enc/scp_bin_report.sv" \
  "$rtl/enc/scp_bin_block.sv" \
  "$rtl/enc/scp_bin.sv" \
  "$rtl/enc/scp_ctx.sv" \
  "$rtl/enc/scp_bace.sv" \
  "$root/dv/unit/bin/tb_scp_bin.sv" \
  "$build/model/bin_model.o" "$build/model/libscp_model.a" -LDFLAGS -lm \
  --top-module tb_scp_bin --Mdir "$build" -o tb_scp_bin > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 2
}

echo "running with seed $seed"
"$build/tb_scp_bin" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$build/run.log"
grep -q " 0 failed" "$build/run.log"
