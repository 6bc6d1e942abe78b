#!/bin/bash
# eqcheck of a module's new RTL against its old RTL, through a netlist of the new
# usage: eq_rtl.sh WORK OLD_ROOT FILE_LIST TOP PARAMETER LIBRARY...
# PARAMETER is NAME=VALUE for the top module, or - for none
set -euo pipefail

work=$1
old_root=$2
file_list=$3
top=$4
parameter=$5
shift 5

library_flags=()
for library in "$@"; do
  library_flags+=(--lib "$library")
done
parameter_flags=()
if [ "$parameter" != "-" ]; then
  parameter_flags=(-G "$parameter")
fi

rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
old_root=$(realpath "$old_root")

# references as read, nothing optimised
(cd "$old_root" && gatesyn ref --top "$top" "${parameter_flags[@]}" "${library_flags[@]}" \
  --findings "$work/in/old.findings" -o "$work/in/old.v" -f "$file_list") > "$work/ref_old.log" 2>&1 \
  || { tail -n 20 "$work/ref_old.log"; exit 1; }
gatesyn ref --top "$top" "${parameter_flags[@]}" "${library_flags[@]}" \
  --findings "$work/in/new.findings" -o "$work/in/new.v" -f "$file_list" > "$work/ref_new.log" 2>&1 \
  || { tail -n 20 "$work/ref_new.log"; exit 1; }

# an x in a reference would let any value pass under golden_x, so none is allowed
for side in old new; do
  if grep -E '^(x|z|undriven|full_case|parallel_case) ' "$work/in/$side.findings"; then
    echo "equivalence: failed, the $side reference holds x"
    exit 1
  fi
done

gatesyn --top "$top" "${parameter_flags[@]}" "${library_flags[@]}" --period 2560 --same-polarity \
  --threads "${EQ_THREADS:-2}" --stages "$work/in/stages" -o "$work/in/net.v" -f "$file_list" \
  > "$work/synth.log" 2>&1 || { tail -n 20 "$work/synth.log"; exit 1; }
grep -E 'FLOW-040' "$work/synth.log" || true

failed=0
for side in old new; do
  {
    echo "input_paths:"
    echo "  - ['in/$side.v', 'in/$side.v.boxes']"
    echo "  - ['in/net.v', 'in/$side.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    printf "liberty_files: ["
    separator=""
    for library in "$@"; do
      printf "%s'%s'" "$separator" "$library"
      separator=", "
    done
    echo "]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "hints: ['in/stages']"
    echo "report_json: 'report_$side.json'"
    echo "log_file: 'eqcheck_$side.log'"
    echo "budget_wall_s: ${EQ_BUDGET:-3000}"
    echo "threads: ${EQ_THREADS:-2}"
  } > "$work/job_$side.yaml"

  status=0
  start=$(date +%s)
  (cd "$work" && eqcheck --config "job_$side.yaml" > "run_$side.log" 2>&1) || status=$?
  seconds=$(( $(date +%s) - start ))
  tail -n 3 "$work/run_$side.log"
  case $status in
    0) echo "equivalence: $top ($parameter) netlist equal to the $side RTL in $seconds s" ;;
    1) echo "equivalence: failed, $top ($parameter) netlist not equal to the $side RTL" ;;
    2) echo "equivalence: failed, no answer for $top ($parameter) against the $side RTL in $seconds s" ;;
    *) echo "equivalence: failed, eqcheck exit $status against the $side RTL" ;;
  esac
  [ $status -eq 0 ] || failed=1
done
exit $failed
