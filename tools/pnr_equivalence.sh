#!/usr/bin/env bash
# eqcheck of the routed netlist in two steps: gatesyn's netlist against the rtl
# one kept unit at a time, then the routed netlist against gatesyn's netlist
# register by register
# usage: pnr_equivalence.sh VARS_SH SYNTH_NETLIST ROUTED_NETLIST WORK_DIR FILE_LIST
# EQCHECK_ONLY="job .." runs only those jobs and leaves the other folders alone
set -euo pipefail
vars=$1 synth=$2 routed=$3 work=$4 file_list=$5

source "$vars"
threads=${EQCHECK_THREADS:-2}
parallel=${EQCHECK_JOBS:-2}
budget=${EQCHECK_WALL_S:-1500}
memory=${EQCHECK_RSS_GB:-6}
units=${HSD_KEPT_UNITS:?the kept units are not set}
chained=${HSD_CHAINED_UNITS:-}
only=${EQCHECK_ONLY:-}

selected() {
  [ -z "$only" ] || [[ " $only " == *" $1 "* ]]
}

# eqcheck refuses inputs in its working folder and paths through links
if [ -z "$only" ]; then
  rm -rf "$work"
fi
mkdir -p "$work"
work=$(realpath "$work")
libraries="[$(printf "'%s', " $LIB_FILES | sed 's/, $//')]"
reference_libs=()
for lib in $LIB_FILES; do
  reference_libs+=(--lib "$lib")
done
dont_use=()
for pattern in $DONT_USE_CELLS; do
  dont_use+=(--dont-use "$pattern")
done

# common_keys TOP CLOCKED
common_keys() {
  echo "verilog_design1_top: '$1'"
  echo "verilog_design2_top: '$1'"
  echo "liberty_files: $libraries"
  if [ "$2" = yes ]; then
    echo "clock: ['i_clk']"
  fi
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
  # a shared machine: end with no answer rather than be killed for memory
  echo "budget_rss_gb: $memory"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
}

# every module of the netlist but the unit's own
others_than() {
  printf '%s\n' "$DESIGN_NAME" $units | grep -vx "$1" | tr '\n' ' '
}

# one job per kept unit: the rtl and the netlist with every other unit boxed,
# so each job also covers the glue of the top and of the units that hold it
python3 syn/pnr_units.py plan --netlist "$synth" --top "$DESIGN_NAME" --units "$units" \
  --chained "$chained" >"$work/plan.txt"
jobs=()
while read -r unit top boxed; do
  boxes=()
  for box in $boxed; do
    boxes+=(--blackbox "$box")
  done

  # A chained unit goes through a synthesis of its own with the operators of
  # the layout's netlist: that netlist against the rtl with its stage hints,
  # then against the layout's unit register by register.
  if [[ " $chained " == *" $unit "* ]]; then
    job=$work/$unit
    selected "$unit" || continue
    rm -rf "$job"
    mkdir -p "$job/parameters" "$job/synthesis" "$job/rtl/in" "$job/netlist/in"

    # The unit alone takes the parameters that the design gives it, read off
    # the box of a reference of the top, since its defaults may differ.
    if ! outside=$(python3 syn/pnr_units.py outside --netlist "$synth" --units "$units" --unit "$unit"); then
      echo "equivalence $unit: FAILED, no units to box around it"
      exit 1
    fi
    outside_boxes=()
    for box in $outside; do
      outside_boxes+=(--blackbox "$box")
    done
    if ! gatesyn ref --top "$DESIGN_NAME" --ignore-assertions "${reference_libs[@]}" "${outside_boxes[@]}" \
      --blackbox "$unit" --boxes-by-parameters -o "$job/parameters/ref.v" -f "$file_list" \
      >"$job/parameters/reference.log" 2>&1; then
      echo "equivalence $unit: FAILED, no reference of its parameters (see $job/parameters/reference.log)"
      exit 1
    fi
    if ! python3 syn/pnr_units.py parameters --boxes "$job/parameters/ref.v.boxes" --unit "$unit" \
      >"$job/parameters/values.txt"; then
      echo "equivalence $unit: FAILED, no single set of parameters"
      exit 1
    fi
    settings=()
    while read -r setting; do
      settings+=(-G "$setting")
    done <"$job/parameters/values.txt"

    choices=$REPORTS_DIR/synth_choices.txt
    if [ ! -f "$choices" ]; then
      echo "equivalence $unit: FAILED, no operator choices of the layout's synthesis ($choices)"
      exit 1
    fi
    if ! TMPDIR=/tmp gatesyn --top "$unit" "${settings[@]}" "${reference_libs[@]}" --sdc "$SDC_FILE" -f "$file_list" \
      "${dont_use[@]}" --same-polarity --keep-macros --reset-gates --gates-where-needed "${boxes[@]}" \
      --threads "$threads" --like "$choices" --stages "$job/rtl/in/stages" \
      -o "$job/synthesis/net.v" >"$job/synthesis/gatesyn.log" 2>&1; then
      echo "equivalence $unit: FAILED, no unit synthesis (see $job/synthesis/gatesyn.log)"
      exit 1
    fi
    if ! gatesyn ref --top "$unit" "${settings[@]}" --ignore-assertions "${reference_libs[@]}" "${boxes[@]}" \
      --findings "$job/rtl/in/ref.found" -o "$job/rtl/in/ref.v" -f "$file_list" >"$job/rtl/reference.log" 2>&1; then
      echo "equivalence $unit: FAILED, no reference (see $job/rtl/reference.log)"
      exit 1
    fi
    python3 syn/pnr_units.py cut --netlist "$job/synthesis/net.v" --drop "$boxed" --boxes "$job/rtl/in/ref.v.boxes" \
      --plain-boxes --out "$job/rtl/in/net.v"
    {
      echo "input_paths:"
      echo "  - ['in/ref.v', 'in/ref.v.boxes']"
      echo "  - ['in/net.v', 'in/ref.v.boxes']"
      common_keys "$unit" yes
      echo "mode: replace"
      if grep -qE '^\s*input\s+i_rst_n\s*;' "$job/rtl/in/ref.v"; then
        echo "reset: {i_rst_n: 0}"
        echo "reset_cycles: 2"
      fi
      echo "coarse_cells: true"
      echo "hints: ['in/stages']"
      if grep -qE '^(x|undriven|full_case|parallel_case) ' "$job/rtl/in/ref.found"; then
        echo "golden_x: dont_care"
      fi
    } >"$job/rtl/job.yaml"
    cp "$job/rtl/in/net.v" "$job/netlist/in/unit.v"
    cp "$job/rtl/in/ref.v.boxes" "$job/netlist/in/boxes.v"
    python3 syn/pnr_units.py cut --netlist "$synth" --drop "$(others_than "$unit")" --boxes "$job/netlist/in/boxes.v" \
      --out "$job/netlist/in/layout.v"
    {
      echo "input_paths:"
      echo "  - ['in/unit.v', 'in/boxes.v']"
      echo "  - ['in/layout.v', 'in/boxes.v']"
      common_keys "$unit" yes
      echo "registers: paired"
      echo "mode: strict"
    } >"$job/netlist/job.yaml"
    jobs+=("$unit/rtl" "$unit/netlist")
    continue
  fi

  job=$work/$unit
  selected "$unit" || continue
  rm -rf "$job"
  mkdir -p "$job/in"
  if ! gatesyn ref --top "$top" --ignore-assertions "${reference_libs[@]}" "${boxes[@]}" \
    --findings "$job/in/ref.found" -o "$job/in/ref.v" -f "$file_list" >"$job/reference.log" 2>&1; then
    echo "equivalence $unit: FAILED, no reference (see $job/reference.log)"
    exit 1
  fi
  drop=$boxed
  if [ "$top" != "$DESIGN_NAME" ]; then
    drop=$(others_than "$unit")
  fi
  python3 syn/pnr_units.py cut --netlist "$synth" --drop "$drop" --boxes "$job/in/ref.v.boxes" \
    --reference "$job/in/ref.v" --top "$top" --out "$job/in/net.v"
  clocked=no
  if grep -qE '^\s*input\s+i_clk\s*;' "$job/in/ref.v"; then
    clocked=yes
  fi
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    common_keys "$top" "$clocked"
    # a unit without a clock is compared as logic, with the default mode
    if [ "$clocked" = yes ]; then
      echo "mode: replace"
      # registers that the reset sets pair only from the reset on
      if grep -qE '^\s*input\s+i_rst_n\s*;' "$job/in/ref.v"; then
        echo "reset: {i_rst_n: 0}"
        echo "reset_cycles: 2"
      fi
    fi
    echo "coarse_cells: true"
    # only where the reference leaves a value open (a read past an end)
    if grep -qE '^(x|undriven|full_case|parallel_case) ' "$job/in/ref.found"; then
      echo "golden_x: dont_care"
    fi
  } >"$job/job.yaml"
  jobs+=("$unit")
done <"$work/plan.txt"

# the router keeps every register of gatesyn's netlist and its polarity
if selected layout; then
  rm -rf "$work/layout"
  mkdir -p "$work/layout/in"
  cp "$synth" "$work/layout/in/synth.v"
  cp "$routed" "$work/layout/in/routed.v"
  {
    echo "input_paths:"
    echo "  - ['in/synth.v']"
    echo "  - ['in/routed.v']"
    common_keys "$DESIGN_NAME" yes
    echo "registers: paired"
    echo "mode: strict"
  } >"$work/layout/job.yaml"
  jobs+=(layout)
fi
if [ "${#jobs[@]}" -eq 0 ]; then
  echo "equivalence: FAILED, no job is named by EQCHECK_ONLY ($only)"
  exit 1
fi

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
if [ -n "$only" ] && [ -f "$work/verdicts.txt" ]; then
  for name in "${jobs[@]}"; do
    grep -v -e "^$name: " -e "^${name%%/*}: " "$work/verdicts.txt" >"$work/verdicts.new" || true
    mv "$work/verdicts.new" "$work/verdicts.txt"
  done
fi
for name in "${jobs[@]}"; do
  grep -h 'Verdict' "$work/$name/run.log" | tail -1 | sed "s|^.*Verdict|$name: Verdict|" >>"$work/verdicts.txt" || true
done
exit "$failed"
