#!/usr/bin/env bash
# =============================================================================
# pnr_report.sh : sign-off figures and pass criteria of a layout run
# =============================================================================
set -uo pipefail

build=${1:-small}
work=${2:-${NSK_FLOW_DIR:-/tmp/nsk_flow}/pnr_$build}
results=$work/results/ihp-sg13g2/nsk_$build/base
reports=$work/reports/ihp-sg13g2/nsk_$build/base
logs=$work/logs/ihp-sg13g2/nsk_$build/base

status=0
missing() {
  printf '%-28s missing (%s)\n' "$1:" "$2"
  status=1
}
figure() {
  printf '%-28s %s\n' "$1:" "$2"
}
fail() {
  echo "pnr_report $build: $1"
  status=1
}

# =============================================================================
# Stage reached
# =============================================================================

stage=none
for step in 1_synth 2_1_floorplan 2_2_floorplan_macro 2_3_floorplan_tapcell 2_4_floorplan_pdn \
  3_1_place_gp_skip_io 3_2_place_iop 3_3_place_gp 3_4_place_resized 3_5_place_dp 4_1_cts \
  5_1_grt 5_2_route 5_3_fillcell 6_1_fill 6_final; do
  [ -f "$results/$step.odb" ] && stage=$step
done
running=$(ls -t "$logs"/*.log 2>/dev/null | head -1)
figure "build" "$build"
figure "last stage written" "$stage"
figure "newest log" "$(basename "${running:-none}")"

# =============================================================================
# Synthesis
# =============================================================================

# A unit was cut out of a netlist with the hierarchy kept, and its totals
# follow "design hierarchy" in the statistics of its cut
if [ -n "${NSK_UNIT_STAT:-}" ]; then
  stat=$NSK_UNIT_STAT
  totals=$(sed -n '/^=== design hierarchy ===$/,$p' "$stat" 2>/dev/null)
else
  stat=$reports/synth_stat.txt
  totals=$(cat "$stat" 2>/dev/null)
fi
cells=$(awk '/ cells$/ {n = $1} END {print n}' <<< "$totals")
if [ -n "$cells" ]; then
  macros=$(awk '/RM_IHPSG13_/ {n += $1} END {print n + 0}' <<< "$totals")
  buffers=$(awk '/ sg13g2_buf_[0-9]+$/ {n += $1} END {print n + 0}' <<< "$totals")
  figure "standard cells (synthesis)" "$((cells - macros))"
  figure "without ABC buffers" "$((cells - macros - buffers))"
  figure "SRAM macros" "$macros"
else
  missing "standard cells (synthesis)" "$stat"
fi

# =============================================================================
# Routing
# =============================================================================

# Global routing prints one congestion table per run, and the last one stands
grt_log=$logs/5_1_grt.log
overflow=$(awk '/^Total +[0-9]+ +[0-9]+/ {n = $NF} END {print n}' "$grt_log" 2>/dev/null)
if [ -n "$overflow" ]; then
  figure "global routing overflow" "$overflow"
  [ "$overflow" = 0 ] || fail "global routing overflow"
else
  missing "global routing overflow" "$grt_log"
fi

# The router runs again after antenna repair, and its last count stands
route_json=$logs/5_2_route.json
drc=$(grep -o '"detailedroute__route__drc_errors": *[0-9]*' "$route_json" 2>/dev/null | grep -o '[0-9]*$' | tail -1)
if [ -n "$drc" ]; then
  figure "router DRC violations" "$drc"
  [ "$drc" = 0 ] || fail "router DRC violations"
else
  missing "router DRC violations" "$route_json"
fi

# =============================================================================
# Sign-off timing
# =============================================================================

signoff=$work/signoff.log
for corner in slow fast; do
  for check in setup hold; do
    slack=$(sed -n "s/^worst $check slack $corner: \(-\?[0-9.]*\) ns$/\1/p" "$signoff" 2>/dev/null)
    if [ -z "$slack" ]; then
      missing "$check slack $corner (ns)" "$signoff"
      continue
    fi
    figure "$check slack $corner (ns)" "$slack"
    if awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
      fail "$check slack at the $corner corner is negative"
    fi

    # An unconstrained design reports an infinite slack
    if awk -v s="$slack" 'BEGIN {exit !(s > 1000)}'; then
      fail "no constrained $check path at the $corner corner"
    fi
  done
done

for item in "unrouted nets" "ports without delay"; do
  count=$(sed -n "s/^$item: \([0-9]*\)$/\1/p" "$signoff" 2>/dev/null)
  if [ -z "$count" ]; then
    missing "$item" "$signoff"
    continue
  fi
  figure "$item" "$count"
  [ "$count" = 0 ] || fail "$item"
done

# =============================================================================
# Crossing insertion
# =============================================================================

# The receive crossing is timed without clock latency, which holds only while
# every lane stays within the insertion bound of nsk.sdc around DDMTD_OFFSET
# A unit laid out on its own has no receive lane beside its samplers, so the
# check belongs to the layouts of the whole hub
if [ "${build#unit_}" = "$build" ]; then
  insertion=$work/insertion.log
  offset=$(sed -n 's/^DDMTD_OFFSET from layout: \([0-9]*\)$/\1/p' "$insertion" 2>/dev/null)
  read -r spread bound < <(sed -n 's/^worst difference about the centre: \([0-9.]*\) ns, bound \([0-9.]*\) ns$/\1 \2/p' "$insertion" 2>/dev/null)
  if [ -n "$offset" ] && [ -n "${bound:-}" ]; then
    figure "DDMTD_OFFSET from layout" "$offset"
    figure "crossing insertion (ns)" "+/-$spread about the offset, bound $bound"
    if awk -v s="$spread" -v b="$bound" 'BEGIN {exit !(s > b)}'; then
      fail "crossing insertion over its bound"
    fi
  else
    missing "crossing insertion (ns)" "$insertion"
  fi
fi

# =============================================================================
# Triplicated registers
# =============================================================================

# The path is joined with dots after flat synthesis, with slashes in a
# layout of a netlist with the hierarchy kept, and a unit netlist names the
# flop inside its nsk_tmr_reg. The tie cell of a flop takes its name with a
# number added, which the trailing underscore leaves out.
copies() {
  grep -cE "[\\\\./]copy_$1(\\[[0-9]+\\])?\\\$_[A-Z0-9_]*_ " "$2" || true
}
netlist=$results/6_final.v
if [ -f "$netlist" ]; then
  figure "nsk_tmr_reg copies a/b/c" "$(copies a "$netlist") / $(copies b "$netlist") / $(copies c "$netlist")"
  if [ -n "${NSK_UNIT_NETLIST:-}" ]; then
    # A unit keeps every copy of its synthesized netlist, which may have none
    for copy in a b c; do
      if [ "$(copies $copy "$netlist")" != "$(copies $copy "$NSK_UNIT_NETLIST")" ]; then
        fail "register copies $copy: $(copies $copy "$NSK_UNIT_NETLIST") synthesized, $(copies $copy "$netlist") laid out"
      fi
    done
  elif [ "$(copies a "$netlist")" -eq 0 ]; then
    fail "no nsk_tmr_reg copy found in the netlist"
  elif [ "$(copies a "$netlist")" != "$(copies b "$netlist")" ] || [ "$(copies a "$netlist")" != "$(copies c "$netlist")" ]; then
    fail "triplicated register copies were merged"
  fi
else
  missing "nsk_tmr_reg copies a/b/c" "$netlist"
fi

exit $status
