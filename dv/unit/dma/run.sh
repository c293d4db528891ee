#!/usr/bin/env bash
# Build and run the scp_dma unit test under Verilator for both builds
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=${RTL_DIR:-$root/rtl}
seed=${SEED:-1}
builds=${UNIT_BUILDS:-small large}
status=0

for build_params in "small -GNUM_LANES=2 -GAXI_DATA_W=128" "large -GNUM_LANES=8 -GAXI_DATA_W=256"; do
  read -r name params <<< "$build_params"
  [[ " $builds " == *" $name "* ]] || continue
  build=${BUILD_DIR:-$root/build}/unit_dma_$name
  mkdir -p "$build"
  echo "building scp_dma testbench, $name build, in $build"
  # Compile without optimization, because the build takes far longer than the run
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "${UNIT_BUILD_JOBS:-0}" -CFLAGS -O0 \
    -I"$rtl/common" \
    "$rtl/pkg/scp_pkg.sv" \
    "$rtl/common/scp_fifo.sv" \
    "$rtl/common/scp_ram_1r1w.sv" \
    "$rtl"/dma/scp_*.sv \
    "$root/dv/unit/dma/tb_scp_dma.sv" \
    $params --top-module tb_scp_dma --Mdir "$build" -o tb_scp_dma > "$build/build.log" 2>&1 || {
    cat "$build/build.log"
    echo "0 passed, 1 failed"
    exit 2
  }

  echo "running $name build with seed $seed"
  "$build/tb_scp_dma" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    | tee "$build/run.log" || status=1
  grep -q " 0 failed" "$build/run.log" || status=1
done

exit $status
