#!/usr/bin/env bash
# Synthesis and timing through the OpenROAD flow
set -euo pipefail
cd "$(dirname "$0")/.."

step=${1:-synth}
work=$(realpath -m "${2:-build/syn}")
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"

# Keep ABC from hanging on a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
[ "${TERM:-dumb}" != dumb ] || export TERM=xterm

mkdir -p "$work"
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$work"
      FLOW_VARIANT=bry NUM_CORES="${NUM_CORES:-4}")

if [ "$step" = pnr ]; then
  echo "pnr: running the flow to a routed design"
  "${flow[@]}" finish
  exit 0
fi

echo "synth: running yosys through the flow"
"${flow[@]}" synth

results=$(find "$work/results" -type d -path '*bry_top/bry' | head -n 1)
reports=$(find "$work/reports" -type d -path '*bry_top/bry' | head -n 1)
netlist="$results/1_synth.v"
[ -s "$netlist" ] || netlist="$results/1_2_yosys.v"
stat="$reports/synth_stat.txt"
for f in "$netlist" "$stat"; do
  [ -s "$f" ] || { echo "synth: missing $f"; exit 1; }
done

echo "synth: timing the netlist at the slow corner"
libs=$("${flow[@]}" --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES[:=] *//p')
[ -n "$libs" ] || { echo "synth: no slow-corner libraries from the flow"; exit 1; }
STA_LIBS="$libs" STA_NETLIST="$netlist" STA_SDC="$PWD/syn/bry_top.sdc" \
  sta -no_init -exit syn/sta.tcl > "$work/sta.log" 2>&1 || { tail -20 "$work/sta.log"; exit 1; }

python3 syn/summary.py "$stat" "$work/sta.log"
