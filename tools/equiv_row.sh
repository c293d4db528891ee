#!/bin/bash
# Equivalence of one mutant row with the design
# Usage, from the repository top: tools/equiv_row.sh ROW TOP OUT_DIR [NAME=VALUE ..]
# The mutant's reference is the golden with its x values free, so the design's netlist must match
# whatever value a read past an end gives. The design's own reference is checked as well, to show
# that the job passes without the fault.
set -euo pipefail

row=$1
top=$2
out=$3
shift 3

gatesyn=${GATESYN:-gatesyn}
eqcheck=${EQCHECK:-eqcheck}
budget=${EQUIV_BUDGET:-1800}
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
libs=()
for group in SIMPLE INVBUF AO OA SEQ; do
  libs+=("$(ls $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -1)")
done
root=$(pwd)
mapfile -t sources < <(grep -v '^+' rtl/scp.f | grep -v '^ *$')
parameters=()
for assignment in "$@"; do
  parameters+=(-G "$assignment")
done
lib_options=()
for lib in "${libs[@]}"; do
  lib_options+=(--lib "$lib")
done

# The RAM macros are read from their models for their ports and kept as black boxes
macro_sources=("$root"/rtl/common/macros/*.sv)
boxes=()
for model in rtl/common/macros/fake*.sv; do
  boxes+=(--blackbox "$(basename "$model" .sv)")
done

rm -rf "$out"
mkdir -p "$out/in"
echo "equiv: row $row on $top $*"

# Apply the fault to a copy
python3 scripts/mutants.py apply --row "$row" --out "$out/mutant"

# Write both references
echo "equiv: references"
"$gatesyn" ref --top "$top" -I rtl/common "${parameters[@]}" "${boxes[@]}" -o "$out/in/design_ref.v" \
  --findings "$out/in/design_ref.findings" "${sources[@]}" "${macro_sources[@]}" > "$out/ref_design.log" 2>&1
(cd "$out/mutant" && "$gatesyn" ref --top "$top" -I rtl/common "${parameters[@]}" "${boxes[@]}" \
  -o "$out/in/mutant_ref.v" --findings "$out/in/mutant_ref.findings" "${sources[@]}" "${macro_sources[@]}") \
  > "$out/ref_mutant.log" 2>&1

# A faulty copy that elaborates to the design's reference, byte for byte, is the same logic,
# which proves the row with no job to run
if grep -q "^module $top(" "$out/in/design_ref.v" && cmp -s "$out/in/design_ref.v" "$out/in/mutant_ref.v"; then
  echo "equiv: row $row $top mutant: equivalent, its reference is the design's"
  exit 0
fi

# Synthesize the design, its registers named as in the source so that the checker can pair them
echo "equiv: netlist"
"$gatesyn" --top "$top" "${lib_options[@]}" --same-polarity --registers keep --provable --threads 2 \
  --stages "$out/in/stages" -I rtl/common "${parameters[@]}" "${boxes[@]}" -o "$out/in/design.v" \
  "${sources[@]}" "${macro_sources[@]}" \
  > "$out/synth.log" 2>&1

# Synthesize the faulty copy too, only for its stages, which lead the checker from the faulty
# reference to the same netlist
(cd "$out/mutant" && "$gatesyn" --top "$top" "${lib_options[@]}" --same-polarity --registers keep \
  --provable --threads 2 --stages "$out/in/mutant_stages" -I rtl/common "${parameters[@]}" \
  "${boxes[@]}" -o "$out/in/mutant.v" "${sources[@]}" "${macro_sources[@]}") > "$out/synth_mutant.log" 2>&1

# Compare from the end of a one-cycle reset where the unit has one, as the design is used
reset_lines=()
if grep -q "^ *input .*\brst_ni;" "$out/in/design_ref.v"; then
  reset_lines=("reset: {rst_ni: 0}" "reset_cycles: 1")
fi

# Write one job a golden
for golden in design mutant; do
  {
    echo "input_paths:"
    echo "  - ['in/${golden}_ref.v', 'in/${golden}_ref.v.boxes']"
    echo "  - ['in/design.v', 'in/${golden}_ref.v.boxes']"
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
    if [ "$golden" = mutant ]; then
      echo "hints: ['in/mutant_stages', 'in/stages']"
    else
      echo "hints: ['in/stages']"
    fi
    echo "budget_wall_s: $budget"
    echo "report_json: $golden.json"
    echo "log_file: $golden.log"
  } > "$out/$golden.yaml"
done

# Prove the design and the mutant side by side
for golden in design mutant; do
  echo "equiv: $golden reference against the design's netlist"
  (
    cd "$out"
    code=0
    "$eqcheck" --config "$golden.yaml" > "$golden.out" 2>&1 || code=$?
    echo "$code" > "$golden.status"
  ) &
done
wait

status=0
for golden in design mutant; do
  code=$(cat "$out/$golden.status")
  if [ "$code" -eq 0 ]; then
    echo "equiv: row $row $top $golden: equivalent"
  else
    status=1
    echo "equiv: row $row $top $golden: exit $code"
    grep -v "^\[" "$out/$golden.out" | head -20
  fi
done
exit $status
