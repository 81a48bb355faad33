#!/usr/bin/env bash
# Formal proof jobs

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
formal_dir=$root/dv/formal
build=${BUILD:-$root/build}/formal
limit=${FORMAL_TIMEOUT:-600}

cd "$formal_dir" || exit 2
mkdir -p "$build"

for tool in sby yosys yosys-smtbmc yices-smt2; do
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

# Run every task of every job file; anything but PASS fails the run
failures=0
jobs=0
start_all=$SECONDS

for file in *.sby; do
  unit=${file%.sby}
  for task in $(tasks_of "$file"); do
    jobs=$((jobs + 1))
    name=${unit}_$task
    mode=$(setting_of "$file" "$task" mode)
    depth=$(setting_of "$file" "$task" depth)
    echo "formal $name: $mode, depth $depth, running"
    start=$SECONDS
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
      printf 'formal %-28s PASS     %4d s  %s\n' "$name" "$seconds" "$kind"
    else
      failures=$((failures + 1))
      printf 'formal %-28s FAILED   %4d s  %s: %s, see %s\n' "$name" "$seconds" "$kind" \
        "$result" "${build#"$root"/}/$name.log"
      grep -m 3 -E 'failed assertion|Unreached cover|counterexample trace|ERROR' "$build/$name.log" |
        sed 's/^/  /'
    fi
  done
done

echo "formal: $((jobs - failures)) passed, $failures failed in $((SECONDS - start_all)) s"
((jobs > 0 && failures == 0))
