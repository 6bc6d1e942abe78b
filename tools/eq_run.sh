#!/bin/bash
# eqcheck of a netlist against its RTL
# usage: eq_run.sh WORK FILE_LIST TOP NETLIST STAGES LIBRARY...
set -euo pipefail

work=$1
file_list=$2
top=$3
netlist=$4
stages=$5
shift 5

library_flags=()
for library in "$@"; do
  library_flags+=(--lib "$library")
done

# eqcheck refuses links and inputs in its own folder, so the inputs go one folder below a real one
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")

gatesyn ref --top "$top" "${library_flags[@]}" --findings "$work/in/findings.txt" \
  -o "$work/in/ref.v" -f "$file_list" > "$work/ref.log" 2>&1 || { tail -n 20 "$work/ref.log"; exit 1; }
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# the memory wrappers write x where the macros leave read data undefined, so
# the reference holds x and golden_x must be dont_care
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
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
  echo "golden_x: dont_care"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "budget_wall_s: 3000"
  echo "threads: ${EQ_THREADS:-4}"
} > "$work/job.yaml"

cd "$work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -n 5 run.log
case $status in
  0) echo "equivalence: passed" ;;
  1) echo "equivalence: failed, not equivalent" ;;
  2) echo "equivalence: failed, no answer" ;;
  *) echo "equivalence: failed, eqcheck exit $status" ;;
esac
exit $status
