#!/usr/bin/env bash
# Simulator hook
set -euo pipefail

file_list=$1
work_dir=$2
seed=$3
dut_modules=$4
shift 4

mkdir -p "$work_dir"

# Start the listed modules from random two-state values
two_state=()
if [[ -n $dut_modules ]]; then
  two_state+=("--two-state=random:$seed")
  IFS=, read -ra modules <<<"$dut_modules"
  for module in "${modules[@]}"; do
    two_state+=(--two-state-module "$module")
  done
fi

# Compile and run; the cache keeps the compiled bench between tests
exec poppy sim -f "$file_list" --top tb --seed "$seed" \
  --cache "$work_dir" "${two_state[@]}" "$@"
