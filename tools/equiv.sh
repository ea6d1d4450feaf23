#!/usr/bin/env bash
# ============================================================================
# equiv.sh : eqcheck proof of a netlist against its RTL
# ============================================================================

set -euo pipefail

dir=$(realpath "$1")
top=$2
netlist=$3
stages=$4
shift 4

# Inputs one folder below the job, never through a link
rm -rf "$dir/in"
mkdir -p "$dir/in"
cp "$dir/ref.v" "$dir/in/ref.v"
if [ -f "$dir/ref.v.boxes" ]; then
  cp "$dir/ref.v.boxes" "$dir/in/ref.v.boxes"
else
  : > "$dir/in/ref.v.boxes"
fi
cp "$netlist" "$dir/in/netlist.v"
cp -r "$stages" "$dir/in/stages"

# An x or an incomplete case of the RTL may take any value in the netlist.
golden_x=free
if [ -f "$dir/ref_findings.txt" ] && grep -qE '^(x|undriven|full_case|parallel_case) ' "$dir/ref_findings.txt"; then
  golden_x=dont_care
fi

libraries=$(printf "'%s', " "$@")
cat > "$dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libraries%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: ${EQUIV_WALL_S:-3600}
threads: ${EQUIV_THREADS:-2}
report_json: equiv.json
JOB

# With EQUIV_RESET set to the reset input, the netlist is compared from the
# end of a reset held low for EQUIV_RESET_CYCLES cycles.
if [ -n "${EQUIV_RESET:-}" ]; then
  printf 'reset: {%s: 0}\nreset_cycles: %s\n' "$EQUIV_RESET" "${EQUIV_RESET_CYCLES:-2}" >> "$dir/job.yaml"
fi

# Exit 0 is a proof. 1 is a difference, 2 no answer, 3 to 5 a refused input.
cd "$dir"
status=0
"${TEAM_EQUIV:-eqcheck}" --config job.yaml > equiv.log 2>&1 || status=$?
grep -h 'Verdict:' equiv.log | tail -n 1 || echo "no verdict in equiv.log"
exit $status
