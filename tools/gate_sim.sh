#!/usr/bin/env bash
# Gate-level simulator hook
set -euo pipefail

if (($# < 3)); then
  echo "usage: gate_sim.sh FILE_LIST WORK_DIR SEED [PLUSARG..]" >&2
  exit 2
fi
file_list=$1
work_dir=$2
seed=$3
shift 3

mkdir -p "$work_dir"

# Four states from an unknown start, with the cells' timing checks off
exec poppy sim -f "$file_list" --top tb --seed "$seed" -nospecify \
  --threads "${GATE_SIM_THREADS:-3}" --build-threads "${GATE_SIM_THREADS:-3}" \
  --cache "$work_dir" "$@"
