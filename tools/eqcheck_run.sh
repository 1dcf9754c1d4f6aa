#!/usr/bin/env bash
set -u
folder=$1
top=$2
reference=$3
netlist=$4
stages=$5
libraries=$6
clock=$7
log=$8
budget_s=${EQ_BUDGET_S:-3600}
threads=${EQ_THREADS:-2}

for input in "$reference" "$reference.boxes" "$netlist" "$stages"; do
  if [ ! -e "$folder/$input" ]; then
    echo "eqcheck: missing $folder/$input"
    exit 1
  fi
done

job_folder=$(dirname "$log")
mkdir -p "$folder/$job_folder"
job=$job_folder/job.yaml
{
  echo "input_paths:"
  echo "  - ['$reference', '$reference.boxes']"
  echo "  - ['$netlist', '$reference.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(printf "'%s', " $libraries | sed 's/, $//')]"
  echo "mode: replace"
  # The reference reads past array ends and holds x (reference.findings),
  # where the netlist may take any value.
  echo "golden_x: dont_care"
  echo "coarse_cells: true"
  echo "clock: ['$clock']"
  echo "hints: ['$stages']"
  echo "report_json: '$job_folder/report.json'"
  echo "budget_wall_s: $budget_s"
  echo "threads: $threads"
} > "$folder/$job"

# Only exit 0 is a pass: 2 is no answer, which a real difference can give.
cd "$folder" || exit 1
eqcheck --config "$job" > "$log" 2>&1
status=$?
tail -n 20 "$log"
echo "eqcheck exit $status for $netlist (log $folder/$log)"
exit $status
