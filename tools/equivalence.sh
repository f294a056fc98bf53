#!/bin/bash
# usage: [EQ_DEFINES=MACROS] [EQ_TOP=MODULE] tools/equivalence.sh NETLIST STAGES WORK
# proves NETLIST equal to the RTL of rtl/ro_tm.f from EQ_TOP (ro_tm by default); WORK is emptied first
set -euo pipefail

netlist=$(realpath "$1")
stages=$(realpath "$2")
work=$3
top=${EQ_TOP:-ro_tm}
threads=${EQ_THREADS:-4}
budget=${EQ_BUDGET_S:-7200}
lib_dir=${PLATFORM_DIR:-$FLOW_HOME/platforms/asap7}/lib/NLDM
defines=()
for name in ${EQ_DEFINES:-}; do
  defines+=(-D "$name")
done

# slow-corner cells, then the macros that the netlist places
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
             SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
for macro in $(grep -ohE '^ *fake(ram|regfile)[0-9a-z_]+ ' "$netlist" | sort -u); do
  libs+=("$lib_dir/$macro.lib")
done
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "equivalence: missing library $lib"; exit 1; }
done

# the checker refuses inputs in its own folder and paths through links
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

sources=$(grep -vE '^\s*(#|//|$)' rtl/ro_tm.f | grep -v '^rtl/mem/model/')
gatesyn ref --top "$top" $(printf -- '--lib %s ' "${libs[@]}") --findings "$work/in/findings.txt" \
  "${defines[@]}" -o "$work/in/ref.v" $sources >"$work/ref.log" 2>&1 || { tail -20 "$work/ref.log"; exit 1; }

# an out-of-range index reads x in the RTL, which synthesis may fill as it likes
if grep -qE '^(undriven|full_case|parallel_case|z) ' "$work/in/findings.txt"; then
  echo "equivalence: the reference has findings that the job does not cover:"
  grep -E '^(undriven|full_case|parallel_case|z) ' "$work/in/findings.txt"
  exit 1
fi

# Against this reference the control rule finds no partner for a register that drives a clear,
# so it is off. controls: plain stands in: every clock and clear of the netlist must come through
# buffers from one input or from the end of the reset synchronizer.
lib_list=$(printf "'%s', " "${libs[@]}")
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
control_rule: off
controls: plain
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: report.json
log_file: eqcheck.log
JOB

cd "$work"
status=0
eqcheck --config job.yaml >run.log 2>&1 || status=$?
tail -5 run.log
if [ $status -ne 0 ]; then
  echo "equivalence: FAILED (exit $status: 1 not equivalent, 2 no answer, 3 to 5 refused or not run)"
  exit 1
fi
echo "equivalence: passed"
