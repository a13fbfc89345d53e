#!/usr/bin/env bash
# Synthesis, layout and timing through the OpenROAD flow
set -euo pipefail
cd "$(dirname "$0")/.."

step=${1:-synth}
work=$(realpath -m "${2:-build/syn}")
unit=${3:-}
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"

# Keep ABC from hanging on a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
[ "${TERM:-dumb}" != dumb ] || export TERM=xterm

mkdir -p "$work"
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$work"
      NUM_CORES="${NUM_CORES:-4}")

# Print one variable as the flow sees it
flow_var() {
  "${flow[@]}" --no-print-directory "print-$1" | sed -n "s/^$1[:=] *//p"
}

# Time a netlist at one corner with OpenSTA and the project's SDC
run_sta() {
  local corner=$1 netlist=$2 top=$3 spef=$4 log=$5 libs boundary
  libs=$(flow_var "${corner}_LIB_FILES")
  [ -n "$libs" ] || { echo "$step: no $corner libraries from the flow"; exit 1; }
  boundary=$(flow_var BRY_BOUNDARY_PORTS)
  [ -n "$boundary" ] || { echo "$step: no BRY_BOUNDARY_PORTS from the flow"; exit 1; }
  echo "$step: timing $top at corner $corner"
  STA_LIBS="$libs" STA_NETLIST="$netlist" STA_TOP="$top" STA_SPEF="$spef" \
    STA_SDC="$PWD/syn/bry_top.sdc" STA_CORNER="$corner" BRY_BOUNDARY_PORTS="$boundary" \
    sta -no_init -exit syn/sta.tcl > "$log" 2>&1 || { tail -20 "$log"; exit 1; }
}

# Lay out one unit through its flat-port wrapper and time the routed netlist
# with the routed parasitics at both corners
layout_unit() {
  local unit=$1 results logs corner
  [ -f "syn/${unit}_flat.sv" ] || { echo "pnr: no flat-port wrapper syn/${unit}_flat.sv"; return 1; }
  flow+=(BRY_UNIT="$unit" FLOW_VARIANT="$unit")
  results="$work/results/asap7/bry_top/$unit"
  logs="$work/logs/asap7/bry_top/$unit"
  # A timing log left by an earlier run must not stand for this one
  rm -f "$logs/sta_WC.log" "$logs/sta_BC.log"

  echo "pnr: running the flow on $unit to a routed design"
  "${flow[@]}" finish || { echo "pnr: the flow stopped on $unit"; return 1; }
  for corner in WC BC; do
    run_sta "$corner" "$results/6_final.v" "${unit}_flat" "$results/6_final.spef" \
      "$logs/sta_$corner.log"
  done
}

if [ "$step" = pnr ]; then
  # With no unit named, lay out every layout unit of a release in turn
  read -r -a units <<< "$unit"
  if [ "${#units[@]}" -eq 0 ]; then
    read -r -a units <<< "$(flow_var BRY_LAYOUT_PARTS)"
    [ "${#units[@]}" -gt 0 ] || { echo "pnr: no BRY_LAYOUT_PARTS from the flow"; exit 1; }
    echo "pnr: laying out the ${#units[@]} layout units one after another"
  fi
  # Go on past a unit that fails, so that one run reports on every unit
  stopped=()
  for u in "${units[@]}"; do
    ( layout_unit "$u" ) || stopped+=("$u")
  done
  status=0
  python3 syn/pnr_report.py "$work" "${units[@]}" || status=1
  if [ "${#stopped[@]}" -gt 0 ]; then
    echo "pnr: fail: no complete layout of ${stopped[*]}"
    status=1
  fi
  exit $status
fi

flow+=(FLOW_VARIANT=bry)
echo "synth: running yosys through the flow"
"${flow[@]}" synth

results="$work/results/asap7/bry_top/bry"
reports="$work/reports/asap7/bry_top/bry"
netlist="$results/1_synth.v"
[ -s "$netlist" ] || netlist="$results/1_2_yosys.v"
stat="$reports/synth_stat.txt"
for f in "$netlist" "$stat"; do
  [ -s "$f" ] || { echo "synth: missing $f"; exit 1; }
done

# Setup at the slow corner and hold at the fast one, from the same netlist
run_sta WC "$netlist" bry_top "" "$work/sta.log"
run_sta BC "$netlist" bry_top "" "$work/sta_bc.log"

python3 syn/summary.py "$stat" "$work/sta.log" "$work/sta_bc.log"
