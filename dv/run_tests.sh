#!/usr/bin/env bash
# Regression runner

set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
cd "$root" || exit 2

sim_run=${SIM_RUN:-$root/tools/sim_run.sh}
dv_dir=${DV_DIR:-dv}
test_list=${TEST_LIST:-$dv_dir/tests.list}
known_list=${KNOWN_FAILURES:-$dv_dir/known_failures.list}
times_table=${TEST_TIMES:-$dv_dir/test_times.tsv}
simulators=${SIMULATORS:-"sim verilator"}
bench_filter=${BENCH:-}
test_timeout=${TEST_TIMEOUT:-1800}
jobs=${JOBS:-$(nproc)}
coverage=${COVERAGE:-0}
build=$root/build
verilator_options=()
make_flags="OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"

# Coverage runs keep their own builds and results. Their cold code is built
# without optimization, because it registers every coverage point in one
# function of tens of thousands of lines that takes the compiler over half an
# hour at -O1 on the top bench, and it runs once.
if ((coverage)); then
  build=$root/build/coverage
  verilator_options+=(--coverage-line)
  make_flags="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
fi
results=$build/tests

rm -rf "$results"
mkdir -p "$results"

# Print the files of a list, following nested lists
expand_list() {
  local list=$1 line
  [[ -f $list ]] || {
    echo "missing file list $list" >&2
    return 1
  }
  while read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=${line%%#*}
    read -r line <<<"$line"
    case $line in
      '') ;;
      -f\ * | -F\ *) expand_list "${line#-? }" || return 1 ;;
      -* | +*) ;;
      *) echo "$line" ;;
    esac
  done <"$list"
}

# List the RTL modules that a bench pulls in
dut_modules() {
  local files
  files=$(expand_list "$dv_dir/$1/files.f") || return 1
  grep -h -oP '^\s*module\s+\K\w+' $(grep -E '^(build/[^/]+/)?rtl/' <<<"$files") /dev/null |
    sort -u | paste -sd, -
}

# Read the test list
declare -a rows=()
declare -A benches=()
list_errors=0
if [[ ! -f $test_list ]]; then
  echo "missing test list $test_list"
  list_errors=1
else
  line_number=0
  while read -r line || [[ -n $line ]]; do
    line_number=$((line_number + 1))
    line=${line%%#*}
    read -ra fields <<<"$line"
    ((${#fields[@]} == 0)) && continue
    if ((${#fields[@]} < 3)) || [[ ! ${fields[2]} =~ ^[1-9][0-9]*$ ]]; then
      echo "$test_list:$line_number: cannot parse '$line' (bench, test, positive seed)"
      list_errors=$((list_errors + 1))
      continue
    fi
    [[ -n $bench_filter && ${fields[0]} != "$bench_filter" ]] && continue
    rows+=("${fields[*]}")
    benches[${fields[0]}]=1
  done <"$test_list"
fi

# Read the known failures
declare -A known=()
if [[ -f $known_list ]]; then
  while read -r bench test seed reason; do
    [[ -z ${bench:-} || $bench == \#* ]] && continue
    known["$bench $test $seed"]=${reason:-no reason given}
  done <"$known_list"
fi

if ((${#rows[@]} == 0)); then
  echo "no tests to run"
  echo "0 passed, 1 failed"
  exit 1
fi

echo "${#rows[@]} tests on ${#benches[@]} benches, simulators: $simulators"

# Prepare the benches that build from a generated copy of the design; a bench
# that cannot be prepared fails to build and its tests fail
for bench in "${!benches[@]}"; do
  if [[ -x $dv_dir/$bench/prepare.sh ]]; then
    mkdir -p "$build"
    if "$dv_dir/$bench/prepare.sh" >"$build/prepare_$bench.log" 2>&1; then
      echo "prepared $bench"
    else
      echo "FAILED to prepare $bench, see build/prepare_$bench.log"
    fi
  fi
done

# Build one bench in Verilator
build_bench() {
  local bench=$1 model_dir=$build/verilator/$1 start=$SECONDS
  mkdir -p "$model_dir"
  rm -f "$model_dir/built"
  if [[ -f $dv_dir/$bench/files.f ]] &&
    verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --x-assign unique --top-module tb \
      -f "$dv_dir/$bench/files.f" --Mdir "$model_dir" -o Vtb \
      -j 2 --MAKEFLAGS "$make_flags" "${verilator_options[@]}" \
      >"$model_dir/build.log" 2>&1; then
    touch "$model_dir/built"
    echo "built $bench in Verilator ($((SECONDS - start)) s)"
  else
    echo "FAILED to build $bench in Verilator, see ${model_dir#"$root"/}/build.log"
    grep -m 10 '%Error' "$model_dir/build.log" | sed 's/^/  /'
  fi
}

# Run one test and record its outcome and its time
run_one() {
  local simulator=$1 bench=$2 test=$3 seed=$4
  shift 4
  local log=$results/$bench/${test}_${seed}_$simulator.log
  local start=$SECONDS status verdict reason
  mkdir -p "$results/$bench"

  if [[ $simulator == verilator ]]; then
    local coverage_file=()
    ((coverage)) && coverage_file=("+verilator+coverage+file+$results/$bench/${test}_$seed.dat")
    if [[ ! -f $build/verilator/$bench/built ]]; then
      echo "bench did not build" >"$log"
      status=255
    else
      timeout "$test_timeout" "$build/verilator/$bench/Vtb" \
        +verilator+rand+reset+2 "+verilator+seed+$seed" "${coverage_file[@]}" \
        "+TEST=$test" "+SEED=$seed" "$@" >"$log" 2>&1
      status=$?
    fi
  else
    local modules
    if ! modules=$(dut_modules "$bench" 2>&1); then
      echo "$modules" >"$log"
      status=255
    else
      timeout "$test_timeout" "$sim_run" "$dv_dir/$bench/files.f" \
        "$build/sim/$bench" "$seed" "$modules" \
        "+TEST=$test" "+SEED=$seed" "$@" >"$log" 2>&1
      status=$?
    fi
  fi

  local passed failed
  passed=$(grep -c '^TEST PASSED$' "$log")
  failed=$(grep -c '^TEST FAILED' "$log")
  if ((status == 124)); then
    verdict=FAIL reason="wall-clock time-out after $test_timeout s"
  elif ((status != 0)); then
    verdict=FAIL reason="exit status $status"
  elif ((failed > 0)); then
    verdict=FAIL reason=$(grep -m1 '^TEST FAILED' "$log")
  elif ((passed != 1)); then
    verdict=FAIL reason="$passed TEST PASSED lines"
  else
    verdict=PASS reason=""
  fi

  local key="$bench $test $seed" seconds=$((SECONDS - start))
  if [[ $verdict == FAIL && -n ${known[$key]:-} ]]; then
    verdict=KNOWN
  fi
  printf '%-8s %-24s %-24s seed %-6s %-9s %4d s  %s\n' "$verdict" "$bench" \
    "$test" "$seed" "$simulator" "$seconds" "$reason"
  echo "$verdict $simulator $key" >>"$results/$bench/outcomes_$simulator"
  echo "$simulator $key $seconds" >>"$results/$bench/times_$simulator"
}

# Read the expected test times
declare -A expected=() longest=()
if [[ -f $times_table ]]; then
  while read -r simulator bench test seed seconds _; do
    [[ -z ${simulator:-} || $simulator == \#* || ! ${seconds:-} =~ ^[0-9]+$ ]] && continue
    expected["$simulator $bench $test $seed"]=$seconds
    ((seconds > ${longest["$simulator $bench"]:-0})) && longest["$simulator $bench"]=$seconds
  done <"$times_table"
else
  echo "no test times in $times_table, tests start in list order"
fi

# Make a job of every test in every simulator. A test missing from the table
# is expected to take as long as the longest test of its bench, so that a new
# long test does not start last. The shortest test of a bench in the
# simulator is its first job.
declare -a job_list=()
declare -A first_job=() first_time=() bench_longest=()
for simulator in $simulators; do
  for index in "${!rows[@]}"; do
    read -r bench test seed _ <<<"${rows[index]}"
    seconds=${expected["$simulator $bench $test $seed"]:-${longest["$simulator $bench"]:-0}}
    job_list+=("$seconds test $index $simulator")
    if [[ $simulator == verilator ]]; then
      ((seconds >= ${bench_longest[$bench]:-0})) && bench_longest[$bench]=$seconds
      continue
    fi
    if [[ -z ${first_job["$simulator $bench"]:-} ]] || ((seconds < first_time["$simulator $bench"])); then
      first_job["$simulator $bench"]=$index
      first_time["$simulator $bench"]=$seconds
    fi
  done
done

# Make a job of every Verilator build, ranked just ahead of the longest test
# of its bench, because that test cannot start before the build ends
if [[ " $simulators " == *" verilator "* ]]; then
  for bench in "${!benches[@]}"; do
    job_list+=("$((${bench_longest[$bench]:-0} + 1)) build $bench")
  done
fi
mapfile -t queue < <(printf '%s\n' "${job_list[@]}" | sort -s -k1,1nr -k2,2 -k3,3n)

# Run every job in one pool of slots, highest rank first. A build takes two
# slots, because it compiles with two jobs, but starts in one free slot so
# that it never waits behind shorter tests. A Verilator test waits for the
# build of its bench. In the simulator the first test of a bench runs alone,
# so that runs sharing the bench's cache folder never start on an empty one
# together.
declare -A cost=() building=() first_running=() built=() sim_ready=()
used=0
build_cost=$((jobs >= 2 ? 2 : 1))
max_builds=$(((jobs + 1) / 2))
builds=0
while ((${#queue[@]} + ${#cost[@]} > 0)); do

  # Start every job that is ready while slots are free
  waiting=()
  for entry in "${queue[@]}"; do
    read -r _ kind name simulator <<<"$entry"
    if ((used >= jobs)); then
      waiting+=("$entry")
      continue
    fi

    # Start a build
    if [[ $kind == build ]]; then
      if ((builds >= max_builds)); then
        waiting+=("$entry")
        continue
      fi
      build_bench "$name" &
      cost[$!]=$build_cost
      building[$!]=$name
      used=$((used + build_cost))
      builds=$((builds + 1))
      continue
    fi

    # Start a test whose bench is ready
    read -r bench _ <<<"${rows[name]}"
    ready=0
    if [[ $simulator == verilator ]]; then
      [[ -n ${built[$bench]:-} ]] && ready=1
    elif [[ -n ${sim_ready["$simulator $bench"]:-} ]]; then
      ready=1
    elif [[ ${first_job["$simulator $bench"]:-} == "$name" ]]; then
      ready=2
    fi
    if ((ready == 0)); then
      waiting+=("$entry")
      continue
    fi
    read -ra fields <<<"${rows[name]}"
    run_one "$simulator" "${fields[@]}" &
    cost[$!]=1
    ((ready == 2)) && first_running[$!]="$simulator $bench"
    used=$((used + 1))
  done
  queue=("${waiting[@]}")

  # Wait for a job to end and free its slots
  if ((${#cost[@]} == 0)); then
    echo "${#queue[@]} jobs can never start"
    break
  fi
  finished=
  wait -n -p finished
  [[ -n $finished && -n ${cost[$finished]:-} ]] || continue
  used=$((used - cost[$finished]))
  unset "cost[$finished]"
  if [[ -n ${building[$finished]:-} ]]; then
    built[${building[$finished]}]=1
    builds=$((builds - 1))
    unset "building[$finished]"
  fi
  if [[ -n ${first_running[$finished]:-} ]]; then
    sim_ready[${first_running[$finished]}]=1
    unset "first_running[$finished]"
  fi
done
wait
build_failures=0
for bench in "${!benches[@]}"; do
  if [[ " $simulators " == *" verilator "* && ! -f $build/verilator/$bench/built ]]; then
    build_failures=$((build_failures + 1))
  fi
done

# Summarize
cat "$results"/*/outcomes_* >"$results/outcomes" 2>/dev/null
pass_count=$(grep -c '^PASS ' "$results/outcomes")
fail_count=$(grep -c '^FAIL ' "$results/outcomes")
known_count=$(grep -c '^KNOWN ' "$results/outcomes")
expected=$((${#rows[@]} * $(wc -w <<<"$simulators")))
missing=$((expected - pass_count - fail_count - known_count))

if ((known_count > 0)); then
  echo "known failures:"
  grep '^KNOWN ' "$results/outcomes" | while read -r _ simulator bench test seed; do
    echo "  $bench $test $seed ($simulator): ${known["$bench $test $seed"]}"
  done
fi
((missing > 0)) && echo "$missing tests gave no outcome"
((list_errors > 0)) && echo "$list_errors unparsed lines in $test_list"
((build_failures > 0)) && echo "$build_failures benches failed to build"
echo "logs in ${results#"$root"/}"

fail_total=$((fail_count + missing + list_errors))
echo "$pass_count passed, $fail_total failed"
((fail_total == 0 && build_failures == 0))
