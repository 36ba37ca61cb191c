#!/usr/bin/env bash
# ============================================================================
# check_model.sh: SystemVerilog model against the Python reference
# ============================================================================
# Usage: dv/model/check_model.sh [BUILD_DIR] [SEED]
# Prints PASS as its last line when both implementations agree bit for bit.

set -euo pipefail

build_dir=${1:-build/model}
seed=${2:-1}
model_dir=$(dirname "$0")
repo_dir=$(cd "$model_dir/../.." && pwd)

mkdir -p "$build_dir"
python3 "$model_dir/sal_model_ref.py" --out "$build_dir/vectors" --seed "$seed" \
  --symbols 12000 --samples 20000

verilator --binary --timing --assert -Wall -j 2 --timescale 1ns/1ps \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2" \
  "$repo_dir/rtl/lint/verilator.vlt" "$model_dir/sal_model.vlt" \
  +incdir+"$model_dir" --Mdir "$build_dir/obj" -o sim --top-module tb_sal_model \
  "$repo_dir/rtl/sal_pkg.sv" "$model_dir/sal_model_pkg.sv" "$model_dir/tb_sal_model.sv" \
  > "$build_dir/build.log" 2>&1 || { tail -n 20 "$build_dir/build.log"; exit 1; }

"$build_dir/obj/sim" +verilator+rand+reset+2 +vectors="$build_dir/vectors" \
  | tee "$build_dir/sim.log"
[ "$(grep -v '^- ' "$build_dir/sim.log" | tail -n 1)" = PASS ]
