#!/usr/bin/env bash
# =============================================================================
# pnr_units.sh : small build laid out unit by unit
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=${NSK_FLOW_DIR:-/tmp/nsk_flow}/pnr_units

# yosys-abc hangs with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi
export NUM_CORES=${NUM_CORES:-$(nproc)}

: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"

# =============================================================================
# Units
# =============================================================================

# Name, unit and instance in nsk_top. Every lane of a kind has the same RTL
# and differs only in the index it reads, so lane 0 stands for the eleven
# downstream lanes.
units="
sc_fwd      nsk_sc_fwd    u_sc_fwd
regs        nsk_regs      u_regs
sc_merge    nsk_sc_merge  u_sc_merge
ddmtd       nsk_ddmtd     u_ddmtd
cal         nsk_cal       u_cal
fc_arb      nsk_fc_arb    u_fc_arb
agg         nsk_agg       u_agg
dom         nsk_dom       u_dom
time        nsk_time      u_time
tx_lane_dn  nsk_tx_lane   g_port[0].u_tx
tx_lane_up  nsk_tx_lane   u_up_tx
rx_lane_dn  nsk_rx_lane   g_port[0].u_rx
rx_lane_up  nsk_rx_lane   u_up_rx
"

# =============================================================================
# Source snapshot
# =============================================================================

# Make synthesizes again when an RTL file changes during the hours of a run,
# so the run works on a copy of rtl/ and syn/ taken when it starts.
if [ -z "${NSK_SNAPSHOT:-}" ]; then
  rm -rf "$work"
  mkdir -p "$work/src"
  tar -C "$root" -cf - rtl syn dv | tar -C "$work/src" -xf -
  NSK_SNAPSHOT=1 exec "$work/src/syn/pnr_units.sh" "$@"
fi
mkdir -p "$work"
cd "$work"

# =============================================================================
# Synthesis with the hierarchy kept
# =============================================================================

synth=$work/synth
small_config=$root/syn/config_small.mk
small_flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$small_config" WORK_HOME="$synth" "$@"
}
export SYNTH_HIERARCHICAL=1
mkdir -p "$synth"
small_flow synth > "$synth/synth.log" 2>&1 || {
  tail -40 "$synth/synth.log"
  echo "pnr: synthesis failed"
  exit 1
}
unset SYNTH_HIERARCHICAL
netlist=$synth/results/ihp-sg13g2/nsk_small/base/1_2_yosys.v
[ -f "$netlist" ] || { echo "pnr: no synthesized netlist"; exit 1; }

libs() {
  small_flow --no-print-directory print-"$1" | sed -n "s/^$1: //p"
}
typ_libs=$(libs LIB_FILES)
slow_libs=$(libs SLOW_LIB_FILES)
fast_libs=$(libs FAST_LIB_FILES)

# =============================================================================
# Gate level, in the background
# =============================================================================

# The whole synthesized netlist is started from X in Icarus and runs the
# top-level smoke test in Verilator, beside the unit layouts
(
  NSK_FLOW_DIR=$work "$root/syn/gate_sim.sh" small "$netlist" > "$work/gate_sim.log" 2>&1
  echo "exit $?" >> "$work/gate_sim.log"
) &
gate_sim_pid=$!
(
  BUILD_DIR=$work/gate_top "$root/syn/gate_top.sh" small "$netlist" > "$work/gate_top.log" 2>&1
  echo "exit $?" >> "$work/gate_top.log"
) &
gate_top_pid=$!

# =============================================================================
# Unit netlists
# =============================================================================

unit_dir=$work/netlists
mkdir -p "$unit_dir"
pairs=$(awk 'NF == 3 {printf "%s {%s$nsk_top.%s} ", $1, $2, $3}' <<< "$units")
NSK_NETLIST=$netlist NSK_LIBS="$typ_libs" NSK_UNITS="$pairs" NSK_UNIT_DIR=$unit_dir \
  yosys -c "$root/syn/unit_netlist.tcl" > "$unit_dir/yosys.log" 2>&1 || {
  tail -20 "$unit_dir/yosys.log"
  echo "pnr: unit netlists failed"
  exit 1
}

# Die edge in um, the largest of four lower bounds: the cells and macros at
# 30 % of the core, pins at about half the slots of the edges, a row of two of
# the widest macro with their halos, and the 100 um core of the power ring.
macro_width() {
  sed -n 's/^ *SIZE \([0-9.]*\) BY .*/\1/p' "$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lef/$1.lef"
}
die_edge() {
  local name=$1 count=$2 area pins widest
  area=$(sed -n "s/^ *Chip area for top module '.nsk_unit_$name': \([0-9.]*\)$/\1/p" "$unit_dir/$name.stat" | tail -1)
  pins=$(sed -n 's/^ *\([0-9]*\) *- port bits$/\1/p' "$unit_dir/$name.stat" | head -1)
  [ -n "$area" ] && [ -n "$pins" ] || return 1
  widest=0
  for macro in $(grep -o 'RM_IHPSG13_[0-9A-Za-z_]*' "$unit_dir/$name.v" | sort -u); do
    width=$(macro_width "$macro")
    widest=$(awk -v a="$widest" -v b="$width" 'BEGIN {print (b > a) ? b : a}')
  done
  awk -v area="$area" -v pins="$pins" -v widest="$widest" -v count="$count" 'BEGIN {
    edge = sqrt(area / 0.30)
    if (pins / 2 > edge) edge = pins / 2
    row = (count > 2 ? 2 : count) * (widest + 40)
    if (row > edge) edge = row
    if (edge < 100) edge = 100
    edge = 10 * int((edge + 40 + 9) / 10)
    print edge
  }'
}

# =============================================================================
# Layout of each unit
# =============================================================================

layout() {
  local name=$1 unit_work=$work/$1 config=$root/syn/config_unit.mk edge wrappers macros
  mkdir -p "$unit_work"
  macros=$(grep -c '^ *RM_IHPSG13_' "$unit_dir/$name.v" || true)
  edge=$(die_edge "$name" "$macros") || {
    printf 'pnr %s: no area or pin count\nexit 1\n' "$name" > "$unit_work/summary.txt"
    return 1
  }

  wrappers=""
  for wrapper in bit reset handshake; do
    if grep -q "^module .nsk_sync_$wrapper\\\$" "$unit_dir/$name.v"; then
      wrappers="$wrappers $wrapper"
    fi
  done

  export NSK_UNIT=$name NSK_UNIT_MODULE=nsk_unit_$name NSK_UNIT_NETLIST=$unit_dir/$name.v
  # A row of one or two macros lies along the bottom edge of the core, and
  # pins under it could leave only through the halo, where global routing
  # overflowed, so such a unit has no pins on that edge
  NSK_UNIT_PINS_ARGS=""
  if [ "$macros" -ge 1 ] && [ "$macros" -le 2 ]; then
    NSK_UNIT_PINS_ARGS="-exclude bottom:*"
  fi
  export NSK_UNIT_PINS_ARGS

  # The hold of the SRAM data pins (0.7 ns in the library) lost up to
  # 0.26 ns between the repair after global routing and the routed
  # extraction in nsk_sc_merge, so units with macros repair hold to 0.4 ns
  NSK_UNIT_HOLD_MARGIN=0.2
  if [ "$macros" -ge 1 ]; then
    NSK_UNIT_HOLD_MARGIN=0.4
  fi
  export NSK_UNIT_HOLD_MARGIN
  export NSK_UNIT_EDGE=$edge NSK_SYNC_WRAPPERS="$wrappers" NSK_UNIT_STAT=$unit_dir/$name.stat
  export NUM_CORES=$unit_cores
  cd "$unit_work"
  {
    echo "die edge (um):               $edge"
    echo "synchronizer wrappers:      ${wrappers:- none}"
    echo "pin placement options:      ${NSK_UNIT_PINS_ARGS:-none}"
    echo "hold repair margin (ns):    $NSK_UNIT_HOLD_MARGIN"
  } > setup.txt
  if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$unit_work" finish > flow.log 2>&1; then
    tail -40 flow.log > failed.txt
  fi
  "$root/syn/pnr_signoff.sh" "$unit_work" nsk_unit_$name "$slow_libs" "$fast_libs" \
    > signoff_run.log 2>&1 || true
  local rc=0
  "$root/syn/pnr_report.sh" "unit_$name" "$unit_work" > summary.txt 2>&1 || rc=$?
  echo "exit $rc" >> summary.txt
}

jobs=${PNR_JOBS:-$(( NUM_CORES >= 8 ? 4 : (NUM_CORES >= 4 ? 2 : 1) ))}
unit_cores=$(( NUM_CORES / jobs > 0 ? NUM_CORES / jobs : 1 ))
echo "pnr: $(awk 'NF == 3' <<< "$units" | wc -l) units, $jobs at a time on $unit_cores cores each"

running=0
for name in $(awk 'NF == 3 {print $1}' <<< "$units"); do
  layout "$name" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n || true
    running=$((running - 1))
  fi
done
while [ "$running" -gt 0 ]; do
  wait -n || true
  running=$((running - 1))
done
wait "$gate_sim_pid" "$gate_top_pid" || true

# =============================================================================
# Summary and pass criteria
# =============================================================================

status=0
{
  printf '%-12s %-9s %-10s %-8s %-8s %-8s %-8s %-8s %s\n' unit edge stage drc \
    setup_slow hold_slow setup_fast hold_fast verdict
  for name in $(awk 'NF == 3 {print $1}' <<< "$units"); do
    summary=$work/$name/summary.txt
    value() {
      sed -n "s/^$1: *//p" "$summary" 2>/dev/null | head -1
    }
    verdict=fail
    [ "$(tail -n 1 "$summary" 2>/dev/null)" = "exit 0" ] && verdict=pass
    [ "$verdict" = pass ] || status=1
    printf '%-12s %-9s %-10s %-8s %-8s %-8s %-8s %-8s %s\n' "$name" \
      "$(sed -n 's/^die edge (um): *//p' "$work/$name/setup.txt" 2>/dev/null)" \
      "$(value 'last stage written')" "$(value 'router DRC violations')" \
      "$(value 'setup slack slow (ns)')" "$(value 'hold slack slow (ns)')" \
      "$(value 'setup slack fast (ns)')" "$(value 'hold slack fast (ns)')" "$verdict"
  done
  for check in gate_sim gate_top; do
    if grep -q '^exit 0$' "$work/$check.log" 2>/dev/null; then
      echo "$check: pass"
    else
      echo "$check: fail"
      status=1
    fi
  done
} | tee "$work/summary.txt"
grep -q ': fail$\| fail$' "$work/summary.txt" && status=1
exit $status
