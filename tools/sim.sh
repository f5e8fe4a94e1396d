#!/usr/bin/env bash
# Runs one testbench in poppy: sim.sh RUN_DIR TOP SEED FILELIST [PLUSARGS...]
set -euo pipefail
run=$1
top=$2
seed=$3
flist=$(realpath "$4")
shift 4
mkdir -p "$run"
cd "$run"
extra=()
if [[ -n "${SIM_RANDOM_STATE_MODULE:-}" ]]; then
  extra+=(--two-state="random:${seed}" --two-state-module "${SIM_RANDOM_STATE_MODULE}")
fi
exec poppy sim -F "$flist" --top "$top" --seed "$seed" --timescale 1ns/1ps "${extra[@]}" "$@"
