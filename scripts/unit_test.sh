#!/usr/bin/env bash
# Unit testbench runner for the regression
set -u

unit=$1
seed=$2
build=$3

# Run the unit's own script (unit_variant runs run_variant.sh) and report in the regression's words
script=dv/unit/$unit/run.sh
[ -f "$script" ] || script=dv/unit/${unit%%_*}/run_${unit#*_}.sh
if BUILD_DIR="$build" SEED="$seed" bash "$script"; then
  echo "TEST PASSED $unit seed $seed"
else
  echo "TEST FAILED $unit seed $seed"
  exit 1
fi
