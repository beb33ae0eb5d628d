#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# run.sh : apply each mutant to a copy and run its test
# -----------------------------------------------------------------------------
# Usage: dv/mutants/run.sh [ID ...]   (default: every row of mutants.tsv)
# Writes build/mutants/results.tsv with one of: killed, survived, no-build,
# line-gone, timeout. Only killed counts as caught; a build error (a lint
# warning included, as in make lint) or a wall-clock time-out never does.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=$root/build/mutants
jobs=${MUTANT_JOBS:-4}
limit=${MUTANT_TIMEOUT:-1800}

mkdir -p "$work"

run_one() {
  local id=$1
  local row file old new test dir verdict
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  file=$(cut -f3 <<< "$row")
  old=$(cut -f5 <<< "$row")
  new=$(cut -f6 <<< "$row")
  test=$(cut -f7 <<< "$row")
  dir=$work/$id

  rm -rf "$dir"
  mkdir -p "$dir"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$dir" -xf -

  if ! python3 "$root/dv/mutants/mutate.py" apply "$dir" "$file" "$old" "$new" > "$dir/apply.log" 2>&1; then
    verdict=line-gone
  elif ! (cd "$dir" && verilator --lint-only -Wall -f rtl/htd_top.f --top-module htd_top) > "$dir/build.log" 2>&1; then
    verdict=no-build
  else
    local status=0
    (cd "$dir" && timeout "$limit" make --no-print-directory "$test" SIM_JOBS=2) > "$dir/test.log" 2>&1 || status=$?
    if [ "$status" -eq 124 ]; then
      verdict=timeout
    elif [ "$(cat "$dir/build/results/$test" 2>/dev/null)" = pass ]; then
      verdict=survived
    elif grep -q '^%Error: Exiting due to' "$dir/build/test/$test.log" 2>/dev/null; then
      verdict=no-build
    elif [ "$(cat "$dir/build/results/$test" 2>/dev/null)" = fail ]; then
      verdict=killed
    else
      verdict=no-build
    fi
  fi
  printf '%s\t%s\t%s\n' "$id" "$test" "$verdict"
}
export -f run_one
export root table work limit

if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(tail -n +2 "$table" | cut -f1)
fi

printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}' | sort > "$work/results.tsv"
cat "$work/results.tsv"
killed=$(grep -c $'\tkilled$' "$work/results.tsv" || true)
total=$(wc -l < "$work/results.tsv")
echo "$killed of $total mutants killed"
