#!/usr/bin/env bash
# Equivalence hook
set -uo pipefail

usage="usage: equiv.sh NAME TOP[:NETLIST_TOP] FILE_LIST NETLIST|- STAGES_DIR|- WORK_DIR [-DNAME..] [-PNAME=VALUE..] [-BMODULE..]"
if (($# < 6)); then
  echo "$usage" >&2
  exit 2
fi
name=$1
top=${2%%:*}
netlist_top=${2#*:}
file_list=$3
netlist=$4
stages=$5
work=$6
shift 6

budget=${EQUIV_BUDGET:-3600}
memory=${EQUIV_MEMORY:-12}
threads=${EQUIV_THREADS:-3}
reference=${EQUIV_REFERENCE:-}

# Read the defines and parameters that synthesis was given, and the modules
# that the reference keeps as boxes
options=()
for word in "$@"; do
  case $word in
    -D*) options+=(-D "${word#-D}") ;;
    -P*=*) options+=(-G "${word#-P}") ;;
    -B*) options+=(--blackbox "${word#-B}") ;;
    *)
      echo "$usage" >&2
      exit 2
      ;;
  esac
done

# Fail on a missing input, because a check that cannot run fails
for path in "$file_list" $([[ $netlist != - ]] && echo "$netlist"); do
  if [[ ! -s $path ]]; then
    echo "equiv $name: FAILED, missing $path"
    exit 1
  fi
done
if [[ $stages != - && ! -d $stages ]]; then
  echo "equiv $name: FAILED, missing the stages of synthesis in $stages"
  exit 1
fi
if [[ -n $reference && ! -s $reference/ref.v ]]; then
  echo "equiv $name: FAILED, missing the reference $reference/ref.v"
  exit 1
fi

# Take the cells and macros that synthesis reads
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libraries=()
for group in AO INVBUF OA SIMPLE; do
  libraries+=("$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz)
done
libraries+=("$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
mapfile -t macros < <(ls "$lib_dir"/fakeram7_*.lib | sort)
libraries+=("${macros[@]}")

# Copy every input one folder below the checker's own folder, with no links
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
[[ $netlist != - ]] && cp "$netlist" "$work/in/net.v"
[[ $stages != - ]] && cp -r "$stages" "$work/in/stages"

# Write the reference from the RTL at the same sizes, or take one written before
if [[ -n $reference ]]; then
  cp "$reference"/ref.v "$reference"/ref.v.boxes "$reference"/ref.findings "$work/in/"
else
  echo "equiv $name: writing the reference of $top ${*:-at its default sizes}"
  lib_options=()
  for library in "${libraries[@]}"; do
    lib_options+=(--lib "$library")
  done
  if ! gatesyn ref --top "$top" "${options[@]}" "${lib_options[@]}" --ignore-assertions \
    -f "$file_list" -o "$work/in/ref.v" --findings "$work/in/ref.findings" >"$work/ref.log" 2>&1; then
    tail -n 20 "$work/ref.log"
    echo "equiv $name: FAILED, the reference could not be written"
    exit 1
  fi
fi

# List what the reference holds that a proof must know of
if grep -qE '^(x|z|undriven|full_case|parallel_case|latch|async|stop) ' "$work/in/ref.findings"; then
  echo "equiv $name: findings of the reference:"
  grep -E '^(x|z|undriven|full_case|parallel_case|latch|async|stop) ' "$work/in/ref.findings" | head -n 20 | sed 's/^/  /'
fi
if [[ $netlist == - ]]; then
  echo "equiv $name: reference written in $work/in"
  exit 0
fi

# Write the job
quoted=$(printf "'%s', " "${libraries[@]}")
hints=
[[ $stages != - ]] && hints="hints: ['in/stages']"
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$netlist_top'
liberty_files: [${quoted%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
$hints
budget_wall_s: $budget
budget_rss_gb: $memory
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB

# Prove, with a wall-clock limit a little past the budget
echo "equiv $name: proving $(basename "$netlist") against the RTL of $top"
start=$SECONDS
(cd "$work" && timeout $((budget + 300)) eqcheck --config job.yaml >run.log 2>&1)
status=$?
seconds=$((SECONDS - start))
grep -m 1 'Verdict' "$work/run.log" | sed 's/^.*Verdict/  Verdict/'

case $status in
  0) verdict="proved equal" ;;
  1) verdict="FAILED, not equal" ;;
  2) verdict="FAILED, no answer within the budget" ;;
  3) verdict="FAILED, the netlist was refused" ;;
  4) verdict="FAILED, the job, a library or the reference was refused" ;;
  124) verdict="FAILED, timed out" ;;
  *) verdict="FAILED, the checker could not run" ;;
esac
printf '%s\t%s\t%s\t%s\n' "$name" "$status" "$seconds" "$verdict" >"$work/result.tsv"

# Give the peak memory that the report gives
peak=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["resources"]["peak_rss_mb"])' \
  "$work/report.json" 2>/dev/null || echo "?")
echo "equiv $name: $verdict (exit $status) in $seconds s, peak $peak MB"
((status == 0))
