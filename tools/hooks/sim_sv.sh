#!/usr/bin/env bash
# Simulator hook for the test runner: build|run UNIT_DIR TOP WORK_DIR [PLUSARGS...]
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
    # Elaboration only, the first run compiles into the cache
    exec poppy elab -f "$unit_dir/files.f" --top "$top"
    ;;
  run)
    seed=1
    for arg in "$@"; do
      case $arg in
        +seed=* | +SEED=*) seed=${arg#*=} ;;
      esac
    done
    exec poppy sim -f "$unit_dir/files.f" --top "$top" --cache "$work/cache" --seed "$seed" "$@"
    ;;
  *)
    echo "usage: $0 build|run UNIT_DIR TOP WORK_DIR [PLUSARGS...]" >&2
    exit 2
    ;;
esac
