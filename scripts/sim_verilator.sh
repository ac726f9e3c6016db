#!/usr/bin/env bash
# Verilator hook for the test runner: build|run UNIT_DIR TOP WORK_DIR [PLUSARGS...]
# Run from the repository root, whose relative paths the unit's files.f uses.
set -euo pipefail

action=$1
unit_dir=$2
top=$3
work=$4
shift 4
mkdir -p "$work"

case $action in
  build)
    # Registers start random, so a missing reset shows up here.
    # Generated code of a large bench runs to tens of megabytes, which the
    # compiler takes minutes to optimize, so we build it without optimization.
    exec verilator --binary --timing --assert -Wno-fatal \
      --x-assign unique --x-initial unique \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
      -j "${VERILATOR_JOBS:-2}" -Mdir "$work/obj" -o sim \
      --top-module "$top" -f "$unit_dir/files.f"
    ;;
  run)
    seed=1
    for arg in "$@"; do
      case $arg in
        +seed=* | +SEED=*) seed=${arg#*=} ;;
      esac
    done
    exec "$work/obj/sim" +verilator+rand+reset+2 "+verilator+seed+$seed" "$@"
    ;;
  *)
    echo "usage: $0 build|run UNIT_DIR TOP WORK_DIR [PLUSARGS...]" >&2
    exit 2
    ;;
esac
