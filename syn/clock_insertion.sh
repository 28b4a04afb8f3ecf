#!/usr/bin/env bash
# =============================================================================
# clock_insertion.sh : clock insertion at the DDMTD samplers and crossings
# =============================================================================
set -euo pipefail

tool=insertion
build=${1:-reduced}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_dir=${NSK_FLOW_DIR:-/tmp/nsk_flow}
source "$root/syn/flow_env.sh"

layout_db "${2:-}" "${3:-}"
flow_work "insertion_$build"

# =============================================================================
# Insertion per corner
# =============================================================================

export NSK_ODB=$odb NSK_SPEF=$spef NSK_SDC=$root/syn/nsk.sdc
for corner in slow fast; do
  if [ "$corner" = slow ]; then
    NSK_LIBS=$(libs SLOW_LIB_FILES)
  else
    NSK_LIBS=$(libs FAST_LIB_FILES)
  fi
  export NSK_LIBS
  if ! openroad -no_init -no_splash -exit "$root/syn/clock_insertion.tcl" > insertion_$corner.log 2>&1; then
    tail -20 insertion_$corner.log
    echo "insertion $build: timing failed at the $corner corner"
    exit 1
  fi
  grep -q "^insertion done" insertion_$corner.log || { echo "insertion $build: report incomplete at the $corner corner"; exit 1; }
  echo "corner $corner"
  grep -E '^(sampler|lane) ' insertion_$corner.log
done

# =============================================================================
# Offset and bound
# =============================================================================

# DDMTD_OFFSET takes the centre of every lane's difference at both corners,
# in units of T/61184 modulo one period, and each difference must lie within
# the insertion bound of nsk.sdc around it
read -r period bound < <(sed -n 's/^core period \([0-9.]*\) ns, insertion bound \([0-9.]*\) ns$/\1 \2/p' insertion_slow.log)
[ -n "$bound" ] || { echo "insertion $build: no insertion bound in the report"; exit 1; }
awk -v period="$period" -v bound="$bound" '
  /^lane .* difference / {
    for (i = 1; i < NF; i++) {
      if ($i == "difference") {
        low = $(i + 1) + 0
        high = $(i + 3) + 0
        if (n == 0 || low < lowest) lowest = low
        if (n == 0 || high > highest) highest = high
        n++
        break
      }
    }
  }
  END {
    if (n == 0) { print "insertion: no lane difference"; exit 1 }
    centre = (lowest + highest) / 2
    spread = (highest - lowest) / 2
    units = 239 * 256
    code = centre * units / period
    code = int(code + (code < 0 ? -0.5 : 0.5))
    code = (code % units + units) % units
    printf "difference over lanes and corners: %+.3f to %+.3f ns, centre %+.3f ns\n", lowest, highest, centre
    printf "DDMTD_OFFSET from layout: %d\n", code
    printf "worst difference about the centre: %.3f ns, bound %.3f ns\n", spread, bound
    exit !(spread <= bound)
  }' insertion_slow.log insertion_fast.log || { echo "insertion $build: crossing insertion over its bound"; exit 1; }
exit 0
