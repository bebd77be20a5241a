#!/usr/bin/env bash
# eqcheck of the routed netlist against gatesyn's reference of the same rtl
# usage: pnr_equivalence.sh VARS_SH NETLIST STAGES_DIR WORK_DIR FILE_LIST
set -euo pipefail
vars=$1 netlist=$2 stages=$3 work=$4 file_list=$5

source "$vars"

# eqcheck refuses inputs in its working folder and paths through links
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"

libs=()
for lib in $LIB_FILES; do
  libs+=(--lib "$lib")
done
gatesyn ref --top "$DESIGN_NAME" --ignore-assertions "${libs[@]}" --findings "$work/in/ref.found" \
  -o "$work/in/ref.v" -f "$file_list" >"$work/reference.log" 2>&1

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$DESIGN_NAME'"
  echo "verilog_design2_top: '$DESIGN_NAME'"
  echo "liberty_files: [$(printf "'%s', " $LIB_FILES | sed 's/, $//')]"
  echo "mode: replace"
  # the reference reads past the end of a stream array (findings: x)
  echo "golden_x: dont_care"
  echo "coarse_cells: true"
  echo "clock: ['i_clk']"
  # registers that the reset sets pair only from the reset on
  echo "reset: {i_rst_n: 0}"
  echo "reset_cycles: 2"
  echo "hints: ['$(realpath "$stages")']"
  echo "threads: ${NUM_CORES:-2}"
  echo "budget_wall_s: 3600"
  # a shared machine: end with no answer rather than be killed for memory
  echo "budget_rss_gb: ${EQCHECK_RSS_GB:-10}"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} >"$work/job.yaml"

cd "$work"
status=0
eqcheck --config job.yaml >run.log 2>&1 || status=$?
grep -h 'Verdict' run.log | tail -1
exit $status
