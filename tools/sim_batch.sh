#!/usr/bin/env bash
# Usage: sim_batch.sh JOBS ROW_SECONDS ROWS RESULTS -- BUILD OPTIONS...
# Each line of ROWS is a log path followed by the plusargs and options of one
# run. Every row runs from one poppy batch, its output goes to its log, and
# the files it wrote are copied to where it named them.
# Prints "LOG STATUS" a row, STATUS being the exit status or what ended it.
set -euo pipefail

jobs=$1
row_seconds=$2
rows=$3
results=$4
shift 4
[ "${1:-}" = -- ] && shift

rm -rf "$results"
mkdir -p "$results"
cut -s -d' ' -f2- "$rows" > "$results/lanes.txt"
[ "$(wc -l < "$results/lanes.txt")" -eq "$(wc -l < "$rows")" ] \
  || { echo "sim_batch: a row of $rows has no arguments"; exit 1; }

# Poppy shares no image between rows of a build that calls C code, so it
# elaborates once a row; --calls-out lets the rows call the model. The batch
# exits 1 when any row fails, so only a missing record counts against it here.
${SIMULATOR:-poppy} batch --plain --calls-out -j "$jobs" --timeout "$row_seconds" \
  --lanes "$results/lanes.txt" --out "$results/out" "$@" > "$results/batch.log" 2>&1 || true
[ -s "$results/out/records.txt" ] || { cat "$results/batch.log"; echo "sim_batch: no records"; exit 1; }

row=0
while read -r log _; do
  record=$(awk -v row="$row" '$1 == row { $1 = ""; sub(/^ /, ""); print; exit }' "$results/out/records.txt")
  case "$record" in
    "V EXIT status="*) status=${record#V EXIT status=} ;;
    "") status=no-record ;;
    *) status=$(echo "$record" | tr ' ' '_') ;;
  esac
  if [ -d "$results/out/rows/$row" ]; then
    cat "$results/out/rows/$row/stdout" "$results/out/rows/$row/stderr" > "$log" 2> /dev/null || true
  else
    echo "sim_batch: no output of row $row" > "$log"
  fi
  [ "$status" = 0 ] || echo "sim_batch: row ended with $record" >> "$log"

  # A row's own files are kept apart, under files/ when below this folder and
  # root/ otherwise. Only the files are copied, because copying the folders
  # would also give their modes to the folders they land in, such as /tmp.
  for kept in files root; do
    source="$results/out/rows/$row/$kept"
    target=$PWD
    [ "$kept" = files ] || target=/
    [ ! -d "$source" ] || (cd "$source" && find . -type f -exec cp --parents {} "$target" \;)
  done
  echo "$log $status"
  row=$((row + 1))
done < "$rows"
