#!/usr/bin/env bash
# Build and run the scp_bacd testbench under Verilator, alone and inside the
# decoder lane. Usage: run.sh [seed ...]   (BUILD_DIR picks the build folder)
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-${TMPDIR:-/tmp}/scp_unit_bacd}
seeds=("$@")

# Compile the parser package ahead of the modules that import it
rtl_dec=("$root/rtl/dec/scp_bacd_pkg.sv")
for file in "$root"/rtl/dec/*.sv; do
  if [ "$file" != "$root/rtl/dec/scp_bacd_pkg.sv" ]; then
    rtl_dec+=("$file")
  fi
done
if [ ${#seeds[@]} -eq 0 ]; then
  seeds=(1 2 3)
fi

# Build the reference model, which encodes every tile a second time
mkdir -p "$build/model"
echo "building the reference model in $build/model"
if ! make -s -C "$root/dv/model" BUILD="$build/model" "$build/model/libscp_model.a" >"$build/model.log" 2>&1 ||
  ! gcc -O2 -std=c99 -Wall -I"$root/dv/model" -I"$root/sw" -c "$root/dv/unit/bacd/tb_bacd_model.c" \
    -o "$build/model/tb_bacd_model.o" >>"$build/model.log" 2>&1; then
  cat "$build/model.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# Build both testbenches at once
build_variant() {
  local variant=$1
  local dir="$build/$variant"
  local defines=()
  if [ "$variant" = lane ]; then
    defines=(-DLANE)
  fi
  mkdir -p "$dir"
  echo "building the $variant testbench in $dir"
  # Compile without optimization. The build takes a third of the compile time of -Os, which
  # outweighs the slower runs of its three seeds. Verilator's gate optimization spends over
  # 450 s on this testbench and saves under a tenth of its run time, so it is turned off.
  verilator --binary -j "${UNIT_BUILD_JOBS:-2}" -CFLAGS -O0 -fno-gate --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -Wno-SYNCASYNCNET "${defines[@]}" --top-module tb_bacd -Mdir "$dir" -o tb_bacd \
    -I"$root/rtl/common" \
    "$root/rtl/pkg/scp_pkg.sv" "$root"/rtl/common/*.sv \
    "$root/rtl/enc/scp_ctx.sv" "${rtl_dec[@]}" \
    "$root/dv/unit/bacd/tb_bacd.sv" "$build/model/tb_bacd_model.o" "$build/model/libscp_model.a" \
    >"$dir/build.log" 2>&1
}

declare -A build_pid
for variant in unit lane; do
  build_variant "$variant" &
  build_pid[$variant]=$!
done

total_pass=0
total_fail=0
for variant in unit lane; do
  dir="$build/$variant"
  if ! wait "${build_pid[$variant]}"; then
    cat "$dir/build.log"
    total_fail=$((total_fail + 1))
    continue
  fi

  for seed in "${seeds[@]}"; do
    echo "running the $variant testbench with seed $seed"
    log="$dir/seed_$seed.log"
    "$dir/tb_bacd" +seed="$seed" 2>&1 | tee "$log" || true
    line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1 || true)
    if [ -z "$line" ]; then
      echo "the $variant testbench stopped early with seed $seed"
      total_fail=$((total_fail + 1))
      continue
    fi
    total_pass=$((total_pass + $(echo "$line" | cut -d' ' -f1)))
    total_fail=$((total_fail + $(echo "$line" | cut -d' ' -f3)))
  done
done

echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
