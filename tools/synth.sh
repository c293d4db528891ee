#!/usr/bin/env bash
# Slow-corner synthesis of scp_top
set -euo pipefail

out=${1:?output folder}
shift
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
libs=()
for group in SIMPLE INVBUF AO OA SEQ; do
  for file in "$platform"/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*; do
    libs+=(--lib "$file")
  done
done

mkdir -p "$out"
echo "synthesizing scp_top $* into $out"
gatesyn --top scp_top "${libs[@]}" \
  --sdc syn/constraints.sdc \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --same-polarity --threads "$(nproc)" \
  --stages "$out/stages" \
  -I rtl/common -f rtl/scp.f "$@" \
  -o "$out/scp_top.v" 2>&1 | tee "$out/synth.log"
echo "netlist written to $out/scp_top.v"
