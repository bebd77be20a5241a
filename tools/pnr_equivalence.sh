#!/usr/bin/env bash
# eqcheck of the routed netlist in two steps: gatesyn's netlist against the rtl
# one kept unit at a time, then the routed netlist against gatesyn's netlist
# register by register
# usage: pnr_equivalence.sh VARS_SH SYNTH_NETLIST ROUTED_NETLIST WORK_DIR FILE_LIST
set -euo pipefail
vars=$1 synth=$2 routed=$3 work=$4 file_list=$5

source "$vars"
threads=${EQCHECK_THREADS:-2}
parallel=${EQCHECK_JOBS:-2}
budget=${EQCHECK_WALL_S:-1500}
memory=${EQCHECK_RSS_GB:-6}
units=${HSD_KEPT_UNITS:?the kept units are not set}

# eqcheck refuses inputs in its working folder and paths through links
rm -rf "$work"
mkdir -p "$work"
work=$(realpath "$work")
libraries="[$(printf "'%s', " $LIB_FILES | sed 's/, $//')]"
reference_libs=()
for lib in $LIB_FILES; do
  reference_libs+=(--lib "$lib")
done

common_keys() {
  echo "verilog_design1_top: '$DESIGN_NAME'"
  echo "verilog_design2_top: '$DESIGN_NAME'"
  echo "liberty_files: $libraries"
  echo "clock: ['i_clk']"
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
  # a shared machine: end with no answer rather than be killed for memory
  echo "budget_rss_gb: $memory"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
}

# one job per kept unit: the rtl and the netlist with every other unit boxed,
# so each job also covers the glue of the top and of the units that hold it
python3 syn/pnr_units.py plan --netlist "$synth" --top "$DESIGN_NAME" --units "$units" >"$work/plan.txt"
jobs=()
while read -r unit boxed; do
  job=$work/$unit
  mkdir -p "$job/in"
  boxes=()
  for box in $boxed; do
    boxes+=(--blackbox "$box")
  done
  if ! gatesyn ref --top "$DESIGN_NAME" --ignore-assertions "${reference_libs[@]}" "${boxes[@]}" \
    --findings "$job/in/ref.found" -o "$job/in/ref.v" -f "$file_list" >"$job/reference.log" 2>&1; then
    echo "equivalence $unit: FAILED, no reference (see $job/reference.log)"
    exit 1
  fi
  python3 syn/pnr_units.py cut --netlist "$synth" --drop "$boxed" --boxes "$job/in/ref.v.boxes" \
    --out "$job/in/net.v"
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    common_keys
    echo "mode: replace"
    # registers that the reset sets pair only from the reset on
    echo "reset: {i_rst_n: 0}"
    echo "reset_cycles: 2"
    echo "coarse_cells: true"
    # only where the reference leaves a value open (a read past an end)
    if grep -qE '^(x|undriven|full_case|parallel_case) ' "$job/in/ref.found"; then
      echo "golden_x: dont_care"
    fi
  } >"$job/job.yaml"
  jobs+=("$unit")
done <"$work/plan.txt"

# the router keeps every register of gatesyn's netlist and its polarity
mkdir -p "$work/layout/in"
cp "$synth" "$work/layout/in/synth.v"
cp "$routed" "$work/layout/in/routed.v"
{
  echo "input_paths:"
  echo "  - ['in/synth.v']"
  echo "  - ['in/routed.v']"
  common_keys
  echo "registers: paired"
  echo "mode: strict"
} >"$work/layout/job.yaml"
jobs+=(layout)

run_job() {
  local name=$1 status=0
  cd "$work/$name"
  eqcheck --config job.yaml >run.log 2>&1 || status=$?
  python3 - "$name" "$status" <<'EOF'
import json
import sys

name, status = sys.argv[1], int(sys.argv[2])
try:
    with open("report.json") as handle:
        report = json.load(handle)
    resources = report["resources"]
    figures = f"{resources['wall_s']:.0f} s, {resources['peak_rss_mb'] / 1024:.1f} GB"
    verdict = report["verdict"]
except (OSError, ValueError, KeyError) as error:
    figures, verdict = f"no report ({error})", "NO VERDICT"
print(f"equivalence {name}: exit {status}, {verdict}, {figures}")
EOF
  return "$status"
}

# largest jobs first, a few at a time
cd "$work"
for name in "${jobs[@]}"; do
  echo "$(cat "$name/in/"*.v | wc -c) $name"
done | sort -rn | awk '{print $2}' >order.txt
failed=0
running=0
while read -r name; do
  if [ "$running" -ge "$parallel" ]; then
    wait -n || failed=1
    running=$((running - 1))
  fi
  run_job "$name" </dev/null &
  running=$((running + 1))
done <order.txt
while [ "$running" -gt 0 ]; do
  wait -n || failed=1
  running=$((running - 1))
done

# a pass names the keys that let something off
for name in "${jobs[@]}"; do
  grep -h 'Verdict' "$work/$name/run.log" | tail -1 | sed "s/^.*Verdict/$name: Verdict/" >>"$work/verdicts.txt" || true
done
exit "$failed"
