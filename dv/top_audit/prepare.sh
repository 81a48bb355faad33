#!/usr/bin/env bash
# Planted imbalance for the audit test

set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"
copy=build/top_audit

echo "copying the RTL to $copy"
rm -rf "$copy"
mkdir -p "$copy"
cp -r rtl "$copy"/

# Send a notice for every dropped descriptor too, as if it had been admitted
meet=$copy/rtl/bufmgr/stm_bufmgr_meet.sv
sed -i -E "s/(o_notice_valid <= i_advance && )accept;/\1(accept || drop_evt);/" "$meet"
changed=$(diff rtl/bufmgr/stm_bufmgr_meet.sv "$meet" | grep -c '^>' || true)
if [[ $changed != 1 ]]; then
  echo "planting changed $changed lines of stm_bufmgr_meet.sv, expected 1"
  exit 1
fi
echo "planted: $(diff rtl/bufmgr/stm_bufmgr_meet.sv "$meet" | grep '^>')"

# Point the file lists at the copy
find "$copy/rtl" -name '*.f' -exec sed -i -E "s#(^|-f )rtl/#\1$copy/rtl/#" {} +
