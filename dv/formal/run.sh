#!/usr/bin/env bash
# Formal proof jobs

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
formal_dir=$root/dv/formal
build=${BUILD:-$root/build}/formal
limit=${FORMAL_TIMEOUT:-600}
parallel=${FORMAL_JOBS:-2}

cd "$formal_dir" || exit 2
mkdir -p "$build"

for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: $tool not found"
    exit 1
  fi
done

# List the tasks of one job file
tasks_of() {
  awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $1 }' "$1"
}

# Read the mode and depth of one task
setting_of() {
  local file=$1 task=$2 key=$3
  awk -v task="$task" -v key="$key" '
    /^\[options\]/ { on = 1; next }
    /^\[/ { on = 0 }
    on && $1 == task ":" && $2 == key { print $3 }
    on && $1 == key { print $2 }' "$file" | tail -n 1
}

# Run one task and leave its result line in the build folder
run_job() {
  local file=$1 task=$2 name=$3 mode depth start status seconds result kind
  mode=$(setting_of "$file" "$task" mode)
  depth=$(setting_of "$file" "$task" depth)
  start=$SECONDS
  rm -rf "${build:?}/$name"
  timeout "$limit" sby -f -d "$build/$name" "$file" "$task" >"$build/$name.log" 2>&1
  status=$?
  seconds=$((SECONDS - start))
  result=$(awk '{ print $1; exit }' "$build/$name/status" 2>/dev/null)
  if ((status == 124)); then
    result="TIMEOUT after $limit s"
  elif [[ -z $result ]]; then
    result="ERROR (exit status $status)"
  fi
  case $mode in
    bmc) kind="bounded, depth $depth" ;;
    cover) kind="cover, depth $depth" ;;
    *) kind="unbounded" ;;
  esac
  if [[ $result == PASS ]]; then
    printf 'formal %-28s PASS     %4d s  %s\n' "$name" "$seconds" "$kind" >"$build/$name.result"
  else
    {
      printf 'formal %-28s FAILED   %4d s  %s: %s, see %s\n' "$name" "$seconds" "$kind" \
        "$result" "${build#"$root"/}/$name.log"
      grep -m 3 -E 'failed assertion|Unreached cover|counterexample trace|ERROR' "$build/$name.log" |
        sed 's/^/  /'
    } >"$build/$name.result"
  fi
  cat "$build/$name.result"
}

# Run every task of every job file, two at a time
names=()
start_all=$SECONDS
for file in *.sby; do
  for task in $(tasks_of "$file"); do
    name=${file%.sby}_$task
    names+=("$name")
    rm -f "$build/$name.result"
    while (($(jobs -rp | wc -l) >= parallel)); do
      wait -n
    done
    echo "formal $name: running"
    run_job "$file" "$task" "$name" &
  done
done
wait

# Anything but PASS fails the run, a missing result included
failures=0
for name in "${names[@]}"; do
  grep -q ' PASS ' "$build/$name.result" 2>/dev/null || failures=$((failures + 1))
done
echo "formal: $((${#names[@]} - failures)) passed, $failures failed in $((SECONDS - start_all)) s"
((${#names[@]} > 0 && failures == 0))
