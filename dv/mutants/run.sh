#!/usr/bin/env bash
# Mutant runner

set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root" || exit 2

table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANTS_WAIVERS:-dv/mutants/waivers.tsv}
sim_run=${SIM_RUN:-$root/tools/sim_run.sh}
sim_check=${SIM_CHECK:-$root/tools/sim_check.sh}
test_timeout=${TEST_TIMEOUT:-900}
work=$root/build/mutants
units_file=""
ids=()

while (($# > 0)); do
  case $1 in
    --units)
      units_file=$2
      shift 2
      ;;
    --timeout)
      test_timeout=$2
      shift 2
      ;;
    M*)
      ids+=("$1")
      shift
      ;;
    *)
      echo "usage: $0 [--units FILE] [--timeout SECONDS] [ID...]" >&2
      exit 2
      ;;
  esac
done

if [[ -n $units_file && ! -f $units_file ]]; then
  echo "missing $units_file"
  exit 1
fi

# Choose the units
declare -A units=()
if [[ -n $units_file ]]; then
  while read -r unit _; do
    [[ -z ${unit:-} || $unit == \#* ]] || units[$unit]=1
  done <"$units_file"
  if ((${#units[@]} == 0)); then
    echo "no unit is listed in $units_file, so no mutant runs"
    echo "0 killed, 0 proved, 0 survived, 0 waived, 0 not run"
    exit 0
  fi
fi

if [[ ! -f $table ]]; then
  echo "missing $table"
  exit 1
fi

mkdir -p "$work"

# Read the waivers
declare -A waived=()
if [[ -f $waivers ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z ${id:-} || $id == \#* || $id == id ]] || waived[$id]=$reason
  done <"$waivers"
fi

if ((${#waived[@]} > 2)); then
  echo "${#waived[@]} waivers in $waivers, at most two are allowed"
  exit 1
fi

# Print the modules of a bench's RTL, as the test runner does
dut_modules() {
  local list=$1 line files=()
  while read -r line; do
    files+=("$line")
  done < <(expand_list "$list")
  grep -h -oP '^\s*module\s+\K\w+' $(printf '%s\n' "${files[@]}" | grep '^rtl/') /dev/null |
    sort -u | paste -sd, -
}

expand_list() {
  local list=$1 line
  while read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=${line%%#*}
    read -r line <<<"$line"
    case $line in
      '') ;;
      -f\ * | -F\ *) expand_list "${line#-? }" ;;
      -* | +*) ;;
      *) echo "$line" ;;
    esac
  done <"$list"
}

# Apply one row to a fresh copy of the RTL, then run its test there
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id bench name seed target current log status
  IFS=: read -r bench name seed <<<"$test"
  if [[ -z $bench || -z $name || ! $seed =~ ^[0-9]+$ ]]; then
    echo "NOT RUN $id: no test named ('$test')"
    return 3
  fi

  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv sw "$copy"/

  # Find the line where it is now
  if ! target=$(dv/mutants/locate.sh "$table" "$id" "$file" "$line"); then
    echo "NOT RUN $id: line gone from $file"
    return 3
  fi
  awk -v target="$target" -v new="$new" '
    NR == target { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new }
    { print }
  ' "$copy/$file" >"$copy/$file.mutant"
  mv "$copy/$file.mutant" "$copy/$file"
  if cmp -s "$copy/$file" "$file"; then
    echo "NOT RUN $id: the mutation changed nothing"
    return 3
  fi

  # Compile first, since a build error is no kill
  log=$copy/test.log
  if ! (cd "$copy" && "$sim_check" "dv/$bench/files.f") >"$copy/build.log" 2>&1; then
    echo "NOT RUN $id: does not build, see ${copy#"$root"/}/build.log"
    return 3
  fi

  local modules
  modules=$(cd "$copy" && dut_modules "dv/$bench/files.f")
  (cd "$copy" && timeout "$test_timeout" "$sim_run" "dv/$bench/files.f" "$copy/sim" "$seed" \
    "$modules" "+TEST=$name" "+SEED=$seed") >"$log" 2>&1
  status=$?

  # A wall-clock time-out is no kill, the bench's own watchdog is
  if ((status == 124)); then
    echo "NOT RUN $id: wall-clock time-out after $test_timeout s"
    return 3
  fi
  if ((status == 0)) && (($(grep -c '^TEST PASSED$' "$log") == 1)) && ! grep -q '^TEST FAILED' "$log"; then
    return 1
  fi
  return 0
}

# Run a test on the unmutated RTL once, since a test that fails there kills nothing
declare -A baseline=()
baseline_passes() {
  local test=$1 bench name seed log status
  if [[ -z ${baseline[$test]:-} ]]; then
    IFS=: read -r bench name seed <<<"$test"
    log=$work/baseline/${bench}_${name}_$seed.log
    mkdir -p "$work/baseline"
    timeout "$test_timeout" "$sim_run" "dv/$bench/files.f" "$work/baseline/sim" "$seed" \
      "$(dut_modules "dv/$bench/files.f")" "+TEST=$name" "+SEED=$seed" >"$log" 2>&1
    status=$?
    if ((status == 0)) && (($(grep -c '^TEST PASSED$' "$log") == 1)); then
      baseline[$test]=pass
    else
      baseline[$test]=fail
      echo "test $test fails on the unmutated RTL, see ${log#"$root"/}"
    fi
  fi
  [[ ${baseline[$test]} == pass ]]
}

# Run the rows
killed=0
proved=0
survived=0
not_run=0
waived_count=0
while IFS=$'\t' read -r id unit file line operator old new test; do
  [[ $id == id ]] && continue
  if ((${#ids[@]} > 0)); then
    [[ " ${ids[*]} " == *" $id "* ]] || continue
  elif [[ -n $units_file && -z ${units[$unit]:-} ]]; then
    continue
  fi

  start=$SECONDS

  # Run the proof of a row shown to be equivalent
  if [[ $test == equiv:* ]]; then
    if [[ ${test#equiv:} != "$id" ]]; then
      echo "NOT RUN $id: it names the proof of ${test#equiv:}"
      not_run=$((not_run + 1))
    elif dv/mutants/equiv/prove.sh "$id" >"$work/$id.proof.log" 2>&1; then
      proved=$((proved + 1))
      printf 'PROVED   %s %-8s %s:%s %-17s by %s (%d s)\n' "$id" "$unit" "$file" "$line" "$operator" "dv/mutants/equiv/$id.eqy" "$((SECONDS - start))"
    else
      survived=$((survived + 1))
      printf 'SURVIVED %s %-8s %s:%s %-17s its proof failed, see %s (%d s)\n' "$id" "$unit" "$file" "$line" "$operator" "build/mutants/$id.proof.log" "$((SECONDS - start))"
    fi
    continue
  fi

  if [[ $test =~ ^[^:]+:[^:]+:[0-9]+$ ]] && ! baseline_passes "$test"; then
    echo "NOT RUN $id: its test fails without the mutation"
    not_run=$((not_run + 1))
    continue
  fi
  run_row "$id" "$file" "$line" "$old" "$new" "$test"
  outcome=$?
  seconds=$((SECONDS - start))
  case $outcome in
    0)
      killed=$((killed + 1))
      printf 'KILLED   %s %-8s %s:%s %-17s by %s (%d s)\n' "$id" "$unit" "$file" "$line" "$operator" "$test" "$seconds"
      ;;
    1)
      if [[ -n ${waived[$id]:-} ]]; then
        waived_count=$((waived_count + 1))
        printf 'WAIVED   %s %-8s %s:%s %-17s %s\n' "$id" "$unit" "$file" "$line" "$operator" "${waived[$id]}"
      else
        survived=$((survived + 1))
        printf 'SURVIVED %s %-8s %s:%s %-17s %s (%d s)\n' "$id" "$unit" "$file" "$line" "$operator" "$test" "$seconds"
      fi
      ;;
    *)
      not_run=$((not_run + 1))
      ;;
  esac
done <"$table"

total=$((killed + proved + survived + waived_count + not_run))
echo "$killed killed, $proved proved, $survived survived, $waived_count waived, $not_run not run"
if ((total == 0)); then
  echo "no mutant matched"
  exit 1
fi
((survived == 0 && not_run == 0))
