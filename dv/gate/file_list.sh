#!/usr/bin/env bash
# Gate-level file list
set -euo pipefail

if (($# != 2)) || [[ $1 != top && $1 != reset ]]; then
  echo "usage: dv/gate/file_list.sh top|reset NETLIST" >&2
  exit 2
fi
bench=$1
netlist=$2
root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"

# Print the files of a list, following nested lists
expand_list() {
  local line
  while read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=${line%%#*}
    read -r line <<<"$line"
    case $line in
      '') ;;
      -f\ *) expand_list <"${line#-f }" ;;
      -* | +*) ;;
      *) echo "$line" ;;
    esac
  done
}

# Cell models of the kit, with empty bodies for the physical cells
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v
echo "$cells/empty.v"

# Macro models and the netlist, built with the macros
echo "+define+STM_RAM_MACROS"
echo "+define+STM_GATE_LEVEL"
ls rtl/common/asap7/*.sv
echo "$netlist"

# Packages of the RTL that the benches import, and no RTL module
expand_list <rtl/stm_top.f | grep '_pkg\.sv$'

if [[ $bench == top ]]; then
  echo "+incdir+dv/model"
  echo "+incdir+dv/top"
  echo "+incdir+dv/common"
  echo "dv/model/stm_ref_pkg.sv"
  echo "dv/regs_header/regs_header.c"
  echo "dv/top/tb.sv"
else
  echo "dv/gate/tb.sv"
fi
