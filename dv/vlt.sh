#!/usr/bin/env bash
# Verilator build and run: vlt.sh build OBJ_DIR TOP FILELIST [OPTIONS...] | vlt.sh run OBJ_DIR TOP SEED RUN_DIR [PLUSARGS...]
set -euo pipefail
mode=$1
obj=$(realpath -m "$2")
top=$3
shift 3
if [[ $mode == build ]]; then
  flist=$(realpath "$1")
  shift
  mkdir -p "$obj"

  # Every model compiles the same runtime library, so share its objects
  cache=()
  if [[ -n ${SSN_CCACHE_DIR:-} ]] && command -v ccache > /dev/null; then
    export CCACHE_DIR=$SSN_CCACHE_DIR
    cache=(-MAKEFLAGS OBJCACHE=ccache)
  fi

  # One object per generated file. With -j 4 Verilator would otherwise join them into four
  # large units, and the slowest of those held a top-level build for over a quarter hour.
  # The model's fast code compiles at -O1, which took half the compile time of -Os on the
  # top-level model and ran its tests no slower.
  exec verilator --binary --timing --assert -O1 -j 4 --output-groups 0 -MAKEFLAGS OPT_FAST=-O1 \
    -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
    --x-assign unique --x-initial unique \
    "${cache[@]}" "$@" -F "$flist" --top-module "$top" --Mdir "$obj" -o "V$top"
fi
seed=$1
run=$2
shift 2
mkdir -p "$run"
cd "$run"
exec "$obj/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 "$@"
