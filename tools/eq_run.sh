#!/bin/bash
# eqcheck of a netlist against its RTL
# usage: eq_run.sh WORK FILE_LIST TOP NETLIST STAGES LIBRARY...
# EQ_BUDGET_S sets the wall budget in seconds, EQ_MEM_GB the memory budget and
# EQ_THREADS the threads. The last line printed is "equivalence: RESULT (FIGURES)",
# and only exit 0 is a pass.
set -euo pipefail

work=$1
file_list=$2
top=$3
netlist=$4
stages=$5
shift 5

budget=${EQ_BUDGET_S:-3000}
threads=${EQ_THREADS:-2}
memory=${EQ_MEM_GB:-8}
figures=""

library_flags=()
for library in "$@"; do
  library_flags+=(--lib "$library")
done

verdict() {
  echo "equivalence: $1${figures:+ ($figures)}"
  exit "$2"
}

# eqcheck refuses links and inputs in its own folder, so the inputs go one folder below a real one
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")

[ -s "$netlist" ] || verdict "failed, no netlist $netlist" 6
[ -d "$stages" ] || verdict "failed, no stages folder $stages" 6

gatesyn ref --top "$top" "${library_flags[@]}" --findings "$work/in/findings.txt" \
  -o "$work/in/ref.v" -f "$file_list" > "$work/ref.log" 2>&1 \
  || { tail -n 20 "$work/ref.log"; verdict "failed, no reference" 6; }
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# The memory wrappers write x where the macros leave read data undefined. Where
# the reference holds such an x, golden_x must be dont_care, and elsewhere the
# stricter free is kept.
golden_x=free
if grep -qE '^(x|z|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
  golden_x=dont_care
fi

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
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "budget_wall_s: $budget"
  echo "budget_rss_gb: $memory"
  echo "threads: $threads"
} > "$work/job.yaml"
echo "golden_x: $golden_x"

# eqcheck keeps to its own budget, and the kill after a further 10 minutes is a safety net only
cd "$work"
status=0
timeout --kill-after=30 $((budget + 600)) eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep -h 'Verdict:' run.log | tail -n 1 || tail -n 5 run.log
if [ -s report.json ]; then
  figures=$(python3 - report.json "$golden_x" <<'EOF'
import json
import sys
report = json.load(open(sys.argv[1]))
counted = report["counted"]
use = report["resources"]
print(f"{use['wall_s']:.0f} s, {use['peak_rss_mb'] / 1024:.1f} GB, "
      f"{counted['outputs_compared']} outputs, {counted['box_pins_compared']} macro pins, "
      f"golden_x {sys.argv[2]}")
EOF
  ) || figures="report.json unreadable"
fi
case $status in
  0) verdict "passed" 0 ;;
  1) verdict "failed, not equivalent" 1 ;;
  2) verdict "failed, no answer" 2 ;;
  3) verdict "failed, netlist refused" 3 ;;
  4) verdict "failed, job, library or reference refused" 4 ;;
  124 | 137) verdict "failed, killed past the budget" "$status" ;;
  *) verdict "failed, eqcheck exit $status" "$status" ;;
esac
