#!/bin/sh
# Equivalence of a routed netlist (in/net.v) with its RTL reference (in/ref.v)
# usage: pnr_equiv.sh TOP FOLDER STAGES "LIBERTY FILES"
set -eu
top=$1
folder=$2
stages=$3
libs=$4

# eqcheck refuses inputs in its working folder and paths through links
cd "$(realpath "$folder")"
rm -rf in/st
cp -r "$stages" in/st

# Where the reference holds an x (a read past the end of a FIFO array, say)
# the netlist may take any value there, as synthesis did.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' in/ref.v.findings; then
  golden_x=dont_care
fi

# The flow's netlist has no fill cells, and its tap and tie cells carry no
# logic, so only the supply pins need naming.
lib_list=""
for lib in $libs; do
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
cat > job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/st']
budget_wall_s: 1800
report_json: report.json
JOB
exec eqcheck --config job.yaml
