#!/usr/bin/env bash
# Unit testbench runner for the regression
set -u

unit=$1
seed=$2
build=$3

# Run the unit's own script and report in the regression's words
if BUILD_DIR="$build" SEED="$seed" bash "dv/unit/$unit/run.sh"; then
  echo "TEST PASSED $unit seed $seed"
else
  echo "TEST FAILED $unit seed $seed"
  exit 1
fi
