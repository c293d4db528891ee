#!/bin/bash
# Equivalence of one routed netlist with its RTL
# Usage, from the repository top: tools/equiv_pnr.sh UNIT LAYOUT_DIR OUT_DIR
# LAYOUT_DIR is the unit's folder of make pnr, which holds synth/stages and the flow's results.
set -euo pipefail

unit=$1
layout=$2
out=$3

gatesyn=${GATESYN:-gatesyn}
eqcheck=${EQCHECK:-eqcheck}
budget=${EQUIV_BUDGET:-1800}
threads=${EQUIV_THREADS:-2}
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
stages=$layout/synth/stages

# Take the top module from the layout's record, since a layout may be named apart from its top
top=$unit
if [ -f "$layout/final/design.txt" ]; then
  top=$(head -1 "$layout/final/design.txt")
fi

# Take the flow's final netlist, where the flow ran in the unit's folder or in a folder of its own
routed=""
for candidate in "$layout/results/asap7/$unit/base/6_final.v" "$layout/flow/results/asap7/$unit/base/6_final.v"; do
  if [ -f "$candidate" ]; then
    routed=$candidate
    break
  fi
done
if [ -z "$routed" ]; then
  echo "equiv: $unit: no routed netlist (6_final.v) under $layout"
  exit 1
fi

libs=()
for group in SIMPLE INVBUF AO OA SEQ; do
  libs+=("$(ls $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -1)")
done
mapfile -t sources < <(grep -v '^+' rtl/scp.f | grep -v '^ *$')

# The RAM macros are read from their models for their ports and kept as black boxes
macro_sources=(rtl/common/macros/*.sv)
boxes=()
for model in rtl/common/macros/fake*.sv; do
  boxes+=(--blackbox "$(basename "$model" .sv)")
done

rm -rf "$out"
mkdir -p "$out/in"
echo "equiv: $unit, routed netlist of $(date -u -r "$routed" '+%Y-%m-%d %H:%M UTC')"

# Copy the layout's results, so that a later layout run cannot change them under the job
cp "$routed" "$out/in/routed.v"
hint_line="hints: ['in/stages']"
if [ -d "$stages" ]; then
  cp -r "$stages" "$out/in/stages"
else
  echo "equiv: $unit: no synthesis stages at $stages, so the search has no hints"
  hint_line=""
fi

# Write the reference from the RTL, at the parameters that the layout's synthesis log names
parameters=()
if [ -f "$layout/synth/synth.log" ]; then
  for assignment in $(sed -n "s/^synth: building $top //p" "$layout/synth/synth.log" | head -1); do
    parameters+=(-G "$assignment")
  done
fi
echo "equiv: $unit: reference $top ${parameters[*]}"
"$gatesyn" ref --top "$top" -I rtl/common "${parameters[@]}" "${boxes[@]}" -o "$out/in/ref.v" \
  --findings "$out/in/ref.findings" "${sources[@]}" "${macro_sources[@]}" > "$out/ref.log" 2>&1 \
  || { tail -20 "$out/ref.log"; exit 1; }

# Physical cells have no logic, so any the netlist still holds are dropped by name
physical=$(grep -o -E '^\s*(TAPCELL|FILLER|FILLERxp5|DECAPx[0-9]+)_ASAP7_75t_R\b' "$out/in/routed.v" \
  | sed 's/^ *//' | sort -u | tr '\n' ' ' || true)

# Compare from the end of a one-cycle reset, as the unit is used
reset_lines=()
if grep -q "^ *input .*\brst_ni;" "$out/in/ref.v"; then
  reset_lines=("reset: {rst_ni: 0}" "reset_cycles: 1")
fi

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(printf "'%s', " "${libs[@]}" | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  for line in "${reset_lines[@]}"; do
    echo "$line"
  done
  if [ -n "$physical" ]; then
    echo "ignored_cells: [$(printf "'%s', " $physical | sed 's/, $//')]"
  fi
  if [ -n "$hint_line" ]; then
    echo "$hint_line"
  fi
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
  echo "report_json: report.json"
  echo "log_file: equiv.log"
} > "$out/job.yaml"

# Prove, with the job's own budget and a hard stop a little after it
echo "equiv: $unit: proving, budget $budget s"
start=$(date +%s)
code=0
(cd "$out" && timeout $((budget + 120)) env time -f "%e %M" -o time.txt \
  "$eqcheck" --config job.yaml > eqcheck.out 2>&1) || code=$?
seconds=$(($(date +%s) - start))
memory=$(awk 'END { printf "%.1f", $2 / 1048576 }' "$out/time.txt" 2>/dev/null || echo "?")

verdict_line=$(sed -n 's/.*Verdict: //p' "$out/eqcheck.out" | tail -1)
if [ "$code" -eq 0 ]; then
  echo "equiv: $unit: equivalent ($seconds s, $memory GB)"
  echo "equiv: $unit: $verdict_line"
  exit 0
fi
case $code in
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  124) verdict="stopped after $((budget + 120)) s" ;;
  *) verdict="exit $code" ;;
esac
echo "equiv: $unit: FAILED, $verdict ($seconds s, $memory GB)"
echo "equiv: $unit: ${verdict_line:-no verdict}"
grep -h "diagnosis:" "$out/eqcheck.out" | sed 's/.*diagnosis:/  diagnosis:/' | head -10 || true
exit 1
