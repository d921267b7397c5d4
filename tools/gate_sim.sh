#!/bin/sh
# Gate-level checks in Poppy of the top as gatesyn builds it for layout, or of a
# routed netlist of it from laypnr, with the platform's cell models and no timing,
# from unknown start values: the reset of every control output, and one top-level
# test.
# Usage: gate_sim.sh BUILD OUT_DIR [NETLIST]   (without NETLIST the top is synthesized into OUT_DIR)
set -e
build=$1
out=$2
netlist=$3
case=bg2_single
root=$(pwd)
errors_max=${ERRORS_MAX:-20}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

if [ -z "$netlist" ]; then
  sh tools/pnr.sh ly_top "rtl/ly_$build.f" "$out" synth
  netlist=$out/synth/ly_top.v
fi
if [ ! -f "$netlist" ]; then
  echo "gate: FAIL no netlist $netlist"
  exit 1
fi
netlist=$(cd "$(dirname "$netlist")" && pwd -P)/$(basename "$netlist")
mkdir -p "$out"
out=$(cd "$out" && pwd -P)

# Packages and defines of the build, the netlist in place of the RTL
{
  grep '^+define+' "rtl/ly_$build.f" || true
  grep '_pkg\.sv$' "rtl/ly_$build.f" | sed "s#^#$root/rtl/#"
  echo "$netlist"
  for model in "$cells"/*RVT*.v "$cells/empty.v"; do
    echo "-v $model"
  done
  sed "s#^#$root/dv/macros/#" dv/macros/ly_macros.f
} > "$out/gate.f"

check() {
  lines=$(grep -c . "$1" || true)
  if [ "$lines" -eq 0 ] || ! grep . "$1" | tail -1 | grep -q PASS || grep -q FAIL "$1"; then
    echo "gate: FAIL $2 ($1)"
    return 1
  fi
  echo "gate: $2 passed"
}

status=0

# Reset from unknown state
mkdir -p "$out/reset"
(cd "$out/reset" && poppy sim -f "$out/gate.f" "$root/dv/gate/tb_gate_reset.sv" --top tb_gate_reset \
  -nospecify --seed 1 --stop-after-errors "$errors_max" > log.txt 2>&1) || true
check "$out/reset/log.txt" "control outputs known after reset" || status=1

# One top-level test
mkdir -p "$out/top-$case"
"${PYTHON:-python3}" dv/top/gen.py "$out/top-$case" "$build" "$case" > "$out/top-$case/gen.txt" 2>&1 || status=1
(cd "$out/top-$case" && poppy sim -f "$out/gate.f" "$root"/dv/top/*.sv --top tb_top -nospecify --seed 1 \
  --stop-after-errors "$errors_max" "+cases=$out/top-$case" "+case=$case" > log.txt 2>&1) || true
check "$out/top-$case/log.txt" "top-level test $case" || status=1

exit $status
