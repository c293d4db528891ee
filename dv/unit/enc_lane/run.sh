#!/usr/bin/env bash
# Build and run the encoder lane unit test under Verilator
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=${RTL_DIR:-$root/rtl}
build=${BUILD_DIR:-$root/build}/unit_enc_lane
seed=${SEED:-1}

# Take the lane's files in the order of the design's file list
sources=()
while read -r line; do
  case "$line" in
    +* | '') ;;
    rtl/enc/* | rtl/pkg/* | rtl/common/*) sources+=("$rtl/${line#rtl/}") ;;
  esac
done <"$rtl/scp.f"

mkdir -p "$build"
echo "building the encoder lane testbench in $build"
# Compile without optimization, because the build takes far longer than the run
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SYNCASYNCNET \
  -j "${UNIT_BUILD_JOBS:-0}" -CFLAGS -O0 \
  -I"$rtl/common" "${sources[@]}" "$root/dv/unit/enc_lane/tb_scp_enc_lane.sv" \
  --top-module tb_scp_enc_lane --Mdir "$build" -o tb_scp_enc_lane > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 2
}

echo "running with seed $seed"
"$build/tb_scp_enc_lane" +seed="$seed" +verilator+error+limit+20 +verilator+rand+reset+2 \
  +verilator+seed+"$seed" | tee "$build/run.log"
# An assertion of the design counts as a failure, although the run goes on past it
if grep -q "%Error" "$build/run.log"; then
  echo "assertion errors in the run"
  exit 1
fi
grep -q " 0 failed" "$build/run.log"
