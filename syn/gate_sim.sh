#!/usr/bin/env bash
# =============================================================================
# gate_sim.sh : Icarus reset run of the synthesized netlist
# =============================================================================
set -euo pipefail

build=${1:-small}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_dir=${NSK_FLOW_DIR:-/tmp/nsk_flow}
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

# The routed netlist when a layout exists, the synthesized one otherwise
netlist=${2:-}
if [ -z "$netlist" ]; then
  for candidate in "$flow_dir/pnr_$build/results/ihp-sg13g2/nsk_$build/base/6_final.v" \
    "$flow_dir/$build/results/ihp-sg13g2/nsk_$build/base/1_2_yosys.v"; do
    if [ -f "$candidate" ]; then
      netlist=$candidate
      break
    fi
  done
fi
[ -n "$netlist" ] && [ -f "$netlist" ] || { echo "gate $build: no netlist, run syn/synth.sh $build first"; exit 1; }

if ! iverilog -V 2>/dev/null | grep -q 'version 13\.'; then
  echo "gate $build: Icarus Verilog 13 is required first on PATH"
  exit 1
fi

# The reduced build is the small build with the port count of its configuration
options=""
case $build in
  small)
    options="-DNSK_SMALL_BUILD"
    ;;
  reduced)
    ports=$(sed -n 's/^export VERILOG_TOP_PARAMS *= *.*NUM_PORTS \([0-9]*\).*/\1/p' "$root/syn/config_reduced.mk")
    [ -n "$ports" ] || { echo "gate reduced: no NUM_PORTS in syn/config_reduced.mk"; exit 1; }
    options="-DNSK_SMALL_BUILD -Pnsk_gate_tb.NUM_PORTS=$ports"
    ;;
esac

work=$flow_dir/gate_$build
mkdir -p "$work"
echo "gate $build: $netlist"

# =============================================================================
# Build and run
# =============================================================================

# Cell timing is left out (-gno-specify), so the run checks logic from X only
iverilog -g2012 -gno-specify $options -s nsk_gate_tb -o "$work/sim" \
  "$cells/sg13g2_udp.v" "$cells/sg13g2_stdcell.v" \
  $(sed "s|^|$root/|" "$root/syn/macros/nsk_macros.f") \
  "$root/syn/gate_tb.sv" "$netlist" > "$work/build.log" 2>&1 || {
  tail -20 "$work/build.log"
  echo "gate $build: build failed"
  exit 1
}

vvp -n "$work/sim" | tee "$work/run.log"
grep -q '^gate: PASS$' "$work/run.log"
