#!/usr/bin/env bash
# Equivalence proofs of surviving mutants

set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
cd "$root" || exit 2

table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}
configs=dv/mutants/equiv
work=$root/build/mutants/equiv
proof_timeout=${PROOF_TIMEOUT:-900}
jobs=${PROOF_JOBS:-$(nproc)}

# Take the listed rows, else every row that names a proof
ids=("$@")
if ((${#ids[@]} == 0)); then
  mapfile -t ids < <(awk -F'\t' 'NR > 1 && $8 ~ /^equiv:/ { print $1 }' "$table")
fi
if ((${#ids[@]} == 0)); then
  echo "no row of $table names a proof"
  exit 1
fi

proved=0
failed=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ _ file line _ old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  config=$configs/$id.eqy
  if [[ -z ${file:-} || ! -f $config ]]; then
    echo "FAILED   $id: no row or no $config"
    failed=$((failed + 1))
    continue
  fi
  start=$SECONDS

  # Copy the RTL twice and mutate the second copy
  run=$work/$id
  rm -rf "$run"
  mkdir -p "$run/gold" "$run/gate"
  cp -r rtl "$run/gold/"
  cp -r rtl "$run/gate/"
  if ! target=$(dv/mutants/locate.sh "$table" "$id" "$file" "$line"); then
    echo "FAILED   $id: line gone from $file"
    failed=$((failed + 1))
    continue
  fi
  awk -v target="$target" -v new="$new" '
    NR == target { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new }
    { print }
  ' "$file" >"$run/gate/$file"
  if cmp -s "$run/gate/$file" "$file"; then
    echo "FAILED   $id: the mutation changed nothing"
    failed=$((failed + 1))
    continue
  fi
  echo "proving  $id $file:$target against the original"

  # Count only a finished proof, never a time-out or an undecided partition
  (cd "$run" && timeout "$proof_timeout" eqy -j "$jobs" -d proof "$root/$config") >"$run/eqy.log" 2>&1
  status=$?
  seconds=$((SECONDS - start))
  if ((status == 0)) && [[ -f $run/proof/PASS ]] && grep -q 'DONE (PASS' "$run/eqy.log"; then
    proved=$((proved + 1))
    printf 'PROVED   %s %s:%s by %s (%d s)\n' "$id" "$file" "$target" "$config" "$seconds"
  else
    failed=$((failed + 1))
    ((status == 124)) && echo "time-out after $proof_timeout s"
    printf 'FAILED   %s %s:%s, see %s (%d s)\n' "$id" "$file" "$target" "${run#"$root"/}/eqy.log" "$seconds"
  fi
done

echo "$proved proved, $failed not proved"
((failed == 0))
