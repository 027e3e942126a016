#!/bin/sh
# Equivalence of a mutant with the RTL it was made from, from reset
# usage: mutant_equiv.sh TOP FOLDER "PARAMETERS" "LIBERTY FILES" "DONT USE" SDC
# FOLDER/in holds golden.v and mutant.v, each one flat file with no includes.
set -euf
top=$1
folder=$2
params=$3
libs=$4
dont_use=$5
sdc=$6

# eqcheck refuses inputs in its working folder and paths through links
cd "$(realpath "$folder")"
rm -rf in/st in/net.v in/gold.v* in/mutant_ref.v*

parameters=""
for parameter in $params; do
  parameters="$parameters -G$parameter"
done
lib_options=""
lib_list=""
for lib in $libs; do
  lib_options="$lib_options --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
dont_use_options=""
for pattern in $dont_use; do
  dont_use_options="$dont_use_options --dont-use $pattern"
done

# references of both, and the mutant synthesized
# shellcheck disable=SC2086
gatesyn ref --top "$top" $parameters --findings in/gold.v.findings -o in/gold.v in/golden.v > ref_golden.log 2>&1
# shellcheck disable=SC2086
gatesyn ref --top "$top" $parameters --findings in/mutant_ref.v.findings -o in/mutant_ref.v in/mutant.v > ref_mutant.log 2>&1
# shellcheck disable=SC2086
gatesyn --top "$top" $parameters $lib_options $dont_use_options --sdc "$sdc" --same-polarity \
  --reset rst_n --threads 2 --stages in/st -o in/net.v in/mutant.v > synth.log 2>&1

# The netlist implements the mutant, register for register where it can.
cat > implements.yaml <<JOB
input_paths:
  - ['in/mutant_ref.v', 'in/mutant_ref.v.boxes']
  - ['in/net.v', 'in/mutant_ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/st']
budget_wall_s: 600
report_json: implements.json
JOB

# The same netlist acts as the unmutated RTL once both have been reset.
# Registers without a reset power up alike in both, since they are the same
# registers of the same code.
cat > equals.yaml <<JOB
input_paths:
  - ['in/gold.v', 'in/gold.v.boxes']
  - ['in/net.v', 'in/gold.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: reset
reset: {rst_n: 0}
reset_cycles: 1
unset_registers: coupled
golden_x: free
coarse_cells: true
clock: ['clk']
budget_wall_s: 1200
report_json: equals.json
JOB

status=0
eqcheck --config implements.yaml > implements.log 2>&1 || status=$?
grep -m 1 'Verdict' implements.log || true
if [ "$status" -ne 0 ]; then
  exit "$status"
fi
eqcheck --config equals.yaml > equals.log 2>&1 || status=$?
grep -m 1 'Verdict' equals.log || true
exit "$status"
