#!/bin/sh
# Equivalence of a mutated unit to the original: the original RTL is written as
# the reference, the mutated copy is synthesized, and the checker compares them.
# Arguments: original root, mutated root, top module, work folder.
set -e
gold=$(realpath "$1")
mutant=$(realpath "$2")
top=$3
work=$4
libs_dir=${FLOW_HOME:?FLOW_HOME must name the flow scripts}/platforms/asap7/lib/NLDM
libs="$libs_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $libs_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
$libs_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $libs_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
$libs_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"

rm -rf "$work"
mkdir -p "$work/in"
cd "$work"
gatesyn ref --top "$top" --blackbox ly_ram_1r1w --blackbox ly_ram_1rw --boxes-by-parameters \
  -o in/ref.v -F "$gold/rtl/ly_large.f" > ref.log 2>&1
lib_args=""
lib_list=""
for lib in $libs; do
  lib_args="$lib_args --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
# shellcheck disable=SC2086
gatesyn --top "$top" $lib_args --threads 4 --same-polarity --blackbox ly_ram_1r1w --blackbox ly_ram_1rw \
  --boxes-by-parameters --stages in/stages -o in/net.v -F "$mutant/rtl/ly_large.f" > synth.log 2>&1
cat > job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: report.json
log_file: check.log
budget_wall_s: 600
JOB
eqcheck --config job.yaml > verdict.log 2>&1
