#!/bin/sh
# Synthesis with gatesyn, layout with laypnr under the OpenROAD flow, and the
# eqcheck proof of the routed netlist, for one unit or top.
# Usage: pnr.sh TOP FILE_LIST OUT_DIR [STAGE]   (STAGE: all, synth, layout or equiv)
set -e
top=$1
file_list=$2
out=$3
stage=${4:-all}
root=$(pwd)
platform=$FLOW_HOME/platforms/asap7
mkdir -p "$out"
out=$(cd "$out" && pwd -P)

macros="fakeregfile_32x46 fakeregfile_64x64 fakeram_64x22 fakeram_256x64 fakeram7_64x256"
lefs="$platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef"
libs=""
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs="$libs $platform/lib/NLDM/asap7sc7p5t_$name"
done
for macro in $macros; do
  lefs="$lefs $platform/lef/$macro.lef"
  libs="$libs $platform/lib/NLDM/$macro.lib"
done

# Synthesis
if [ "$stage" = all ] || [ "$stage" = synth ]; then
  rm -rf "$out/synth"
  gatesyn tools/pnr_synth.tcl "$top" "$file_list" pnr/constraints.sdc "$out/synth" "$lefs" $libs \
    > "$out/synth.log" 2>&1 || { tail -20 "$out/synth.log"; exit 1; }
  grep '^pnr_synth:' "$out/synth.log"
fi

# Layout, from the netlist of gatesyn; -o keeps make from running the flow's own synthesis
flow_results=$out/flow/results/asap7/$top/base
if [ "$stage" = all ] || [ "$stage" = layout ]; then
  rm -rf "$out/flow"
  mkdir -p "$flow_results"
  cp "$out/synth/$top.v" "$flow_results/1_2_yosys.v"
  cp pnr/constraints.sdc "$flow_results/1_2_yosys.sdc"
  make -C "$out" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/pnr/config.mk" DESIGN_NAME="$top" \
    WORK_HOME="$out/flow" FLOW_HOME="$FLOW_HOME" OPENROAD_EXE="$(command -v laypnr)" PNR_TOOL=laypnr \
    SYNTH_NETLIST_FILES="$out/synth/$top.v" NUM_CORES="${PNR_CORES:-4}" \
    -o "$flow_results/1_2_yosys.v" -o "$flow_results/1_2_yosys.sdc" finish \
    > "$out/flow.log" 2>&1 || { tail -30 "$out/flow.log"; exit 1; }
  echo "pnr: $top routed, figures in $out/flow/reports/asap7/$top/base/ly_layout.rpt"
fi

# Equivalence of the routed netlist with the RTL, macros compared at their pins
if [ "$stage" = all ] || [ "$stage" = equiv ]; then
  rm -rf "$out/equiv"
  mkdir -p "$out/equiv/in"
  cp "$out/synth/ref.v" "$out/synth/ref.v.boxes" "$out/equiv/in/"
  cp "$flow_results/6_final.v" "$out/equiv/in/net.v"
  cp -r "$out/synth/stages" "$out/equiv/in/stages"
  # An x of the RTL may take any value in the netlist only where the RAM
  # wrappers read x words, with HOLD_READ and READ_OLD off (ly_tbcrc, ly_wr,
  # ly_uci, ly_sched and the top that holds them), and in ly_uci also where a class
  # table of six rows is read at an index that its checker keeps below six.
  # Every other unit must match whatever an x holds.
  case $top in
    ly_tbcrc | ly_wr | ly_uci | ly_sched | ly_top) golden_x=dont_care ;;
    *) golden_x=free ;;
  esac
  if [ "$golden_x" = free ] && grep -Eq '^(x|undriven|full_case|parallel_case) ' "$out/synth/ref.found"; then
    echo "pnr: the reference of $top holds an x, which the proof takes as free (ref.found)"
  fi
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "liberty_files:"
    for lib in $libs; do
      echo "  - '$lib'"
    done
  } > "$out/equiv/job.yaml"
  cat >> "$out/equiv/job.yaml" <<JOB
verilog_design1_top: '$top'
verilog_design2_top: '$top'
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 4
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: 3600
JOB
  status=0
  (cd "$out/equiv" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
  tail -3 "$out/equiv/run.log"
  if [ $status -ne 0 ]; then
    echo "pnr: FAIL $top routed netlist against the RTL, exit $status"
    exit 1
  fi
  echo "pnr: $top routed netlist equal to the RTL"
fi
