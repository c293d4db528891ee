#!/bin/bash
# Layout of one unit
# Usage, from the repository top: bash tools/pnr_unit.sh LIST LAYOUT OUT_DIR CORES

set -u
list=$1
layout=$2
out_dir=$3
cores=$4

# Look up the top module, parameters and flow settings of the layout
read -r -a fields <<< "$(awk -v name="$layout" '$1 == name' "$list")"
if [ ${#fields[@]} -lt 4 ]; then
  echo "pnr $layout: no such layout in $list"
  exit 1
fi
top=${fields[3]}
params=()
settings=()
target=params
for field in "${fields[@]:4}"; do
  if [ "$field" = "--" ]; then
    target=settings
  elif [ $target = params ]; then
    params+=("$field")
  else
    settings+=("$field")
  fi
done

repo=$(pwd)
flow_dir=$out_dir/flow
final_dir=$out_dir/final
steps=$final_dir/steps.txt

# Start from empty result folders
rm -rf "$final_dir" "$flow_dir"
mkdir -p "$out_dir/synth" "$final_dir" "$flow_dir"

# Record one step's outcome and time
run_step() {
  local name=$1
  shift
  local start
  start=$(date +%s)
  echo "pnr $layout: $name"
  if "$@"; then
    echo "$name ok $(($(date +%s) - start))" >> "$steps"
    return 0
  fi
  echo "$name failed $(($(date +%s) - start))" >> "$steps"
  echo "pnr $layout: $name failed"
  return 1
}

synthesize() {
  gatesyn tools/synth_full.tcl "$out_dir/synth" "$cores" "$top" "${params[@]}" \
    > "$out_dir/synth/synth.log" 2>&1 || { tail -20 "$out_dir/synth/synth.log"; return 1; }
  grep -h "FLOW-040" "$out_dir/synth/synth.log"
}

# The stock flow runs in a make of its own, so that it never takes slots of this make's jobserver
lay_out() {
  (cd "$flow_dir" && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" \
      DESIGN_NAME="$top" DESIGN_NICKNAME="$layout" \
      SYNTH_NETLIST_FILES="$out_dir/synth/$top.v" \
      OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" WORK_HOME="$flow_dir" \
      "${settings[@]}" > "$out_dir/flow.log" 2>&1) || { tail -30 "$out_dir/flow.log"; return 1; }
}

# Copy what the reports and the equivalence check read to fixed names
collect() {
  local results=$flow_dir/results/asap7/$layout/base
  local reports=$flow_dir/reports/asap7/$layout/base
  local logs=$flow_dir/logs/asap7/$layout/base
  cp "$results/6_final.v" "$final_dir/routed.v" &&
    cp "$results/6_final.sdc" "$final_dir/final.sdc" &&
    cp "$out_dir/synth/results.txt" "$final_dir/synth_results.txt" &&
    grep -E "^(cells|registers) [0-9]+$" "$out_dir/synth/results.txt" > "$final_dir/synth_counts.txt" &&
    cp "$reports/6_finish.rpt" "$reports/5_route_drc.rpt" "$final_dir/" &&
    cp "$reports"/6_corner_*.rpt "$reports/6_design_counts.rpt" "$final_dir/" &&
    cp "$logs/5_2_route.log" "$final_dir/route.log" &&
    cp "$logs/5_2_route.json" "$final_dir/route_metrics.json"
}

echo "pnr $layout: top $top ${params[*]} ${settings[*]}, $cores cores"
printf '%s\n' "$top" "${params[@]}" > "$final_dir/design.txt"
run_step synthesis synthesize &&
  run_step layout lay_out &&
  run_step collect collect
status=$?
echo "pnr $layout: results in $final_dir"
exit $status
