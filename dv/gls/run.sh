#!/usr/bin/env bash
# Gate-level simulation of the synthesized netlist in Icarus
set -euo pipefail
cd "$(dirname "$0")/../.."

work=$(realpath -m "${1:-build/gls}")
netlist=${2:-build/syn/results/asap7/bry_top/bry/1_2_yosys.v}
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

[ -s "$netlist" ] || { echo "gls: no netlist at $netlist (run make synth first)"; exit 1; }
mkdir -p "$work"

# Compile the netlist with the cell and macro models. The sequential cells'
# specify blocks are not supported by Icarus and only draw warnings.
echo "gls: compiling $netlist"
start=$SECONDS
iverilog -g2012 -o "$work/gls.vvp" -s bry_gls_tb "$cells"/*RVT*.v "$cells/empty.v" \
  dv/macro/*.sv "$netlist" dv/tb/bry_regs_pkg.sv dv/gls/bry_gls_side.sv dv/gls/bry_gls_tb.sv \
  > "$work/compile.log" 2>&1 ||
  { grep -v "sorry: ifnone" "$work/compile.log" | tail -20; exit 1; }
echo "gls: compiled in $((SECONDS - start)) s"

# Run from unknown state and require the bench's own verdict
start=$SECONDS
stdbuf -oL vvp -n "$work/gls.vvp" 2>&1 | tee "$work/sim.log"
echo "gls: simulated in $((SECONDS - start)) s"
grep -q "^gls: PASS" "$work/sim.log" || { echo "gls: fail"; exit 1; }
