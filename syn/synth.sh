#!/usr/bin/env bash
# =============================================================================
# synth.sh : ORFS synthesis and corner timing of one build
# =============================================================================
set -euo pipefail

build=${1:-large}
root=$(cd "$(dirname "$0")/.." && pwd)
work=${NSK_FLOW_DIR:-/tmp/nsk_flow}/$build
config=$root/syn/config_$build.mk

# yosys-abc hangs with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi
export NUM_CORES=${NUM_CORES:-$(nproc)}

: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"
[ -f "$config" ] || { echo "synth: no configuration for build '$build'"; exit 1; }

# =============================================================================
# Synthesis
# =============================================================================

mkdir -p "$work"
cd "$work"
rm -rf results/ihp-sg13g2/nsk_$build logs/ihp-sg13g2/nsk_$build reports/ihp-sg13g2/nsk_$build
flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" "$@"
}
flow synth > synth.log 2>&1 || { tail -40 synth.log; echo "synth $build: synthesis failed"; exit 1; }

results=$work/results/ihp-sg13g2/nsk_$build/base
reports=$work/reports/ihp-sg13g2/nsk_$build/base
netlist=$results/1_2_yosys.v

# =============================================================================
# Corner timing
# =============================================================================

libs() {
  flow --no-print-directory print-"$1" | sed -n "s/^$1: //p"
}
slow_libs=$(libs SLOW_LIB_FILES)
fast_libs=$(libs FAST_LIB_FILES)

cat > sta.tcl <<TCL
define_corners slow fast
foreach lib {$slow_libs} { read_liberty -corner slow \$lib }
foreach lib {$fast_libs} { read_liberty -corner fast \$lib }
read_db $results/1_synth.odb
read_sdc $root/syn/nsk.sdc
foreach corner {slow fast} {
  set slack [sta::worst_slack_scene [sta::find_scene \$corner] max]
  if {abs(\$slack) < 1e-3} {
    puts [format "worst setup slack %s: %.3f ns" \$corner [expr {\$slack * 1e9}]]
  } else {
    puts "worst setup slack \$corner: no constrained path"
  }
}
report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} -digits 3
TCL
openroad -no_init -no_splash -exit sta.tcl > sta.log 2>&1 || { tail -20 sta.log; echo "synth $build: timing failed"; exit 1; }

# =============================================================================
# Summary
# =============================================================================

stat=$reports/synth_stat.txt
[ -f "$stat" ] || { echo "synth $build: no statistics report"; exit 1; }

# A hierarchical report lists every module on its own and the totals last,
# under "design hierarchy"
hierarchical=$(flow --no-print-directory print-SYNTH_HIERARCHICAL | sed -n 's/^SYNTH_HIERARCHICAL: //p')
if [ "$hierarchical" = 1 ]; then
  totals=$(sed -n '/^=== design hierarchy ===$/,$p' "$stat")
  [ -n "$totals" ] || { echo "synth $build: report section missing: design hierarchy"; exit 1; }
else
  totals=$(cat "$stat")
fi

cells=$(awk '/ cells$/ {print $1; exit}' <<< "$totals")
[ -n "$cells" ] || { echo "synth $build: report section missing: cell count"; exit 1; }
macros=$(awk '/ RM_IHPSG13_/ {n += $1} END {print n + 0}' <<< "$totals")
buffers=$(awk '/ sg13g2_buf_[0-9]+$/ {n += $1} END {print n + 0}' <<< "$totals")
area=$(sed -n "s/^ *Chip area for \\(top \\)\\?module '.nsk_top': //p" <<< "$totals")
macro_area=$(awk '/ RM_IHPSG13_/ {a += $2} END {printf "%.0f", a}' <<< "$totals")

# Flops are named after their register, behind the instance path in a flat
# netlist and at the start of the name inside a kept nsk_tmr_reg
copies() {
  grep -cE "[\\\\.]copy_$1(\\[[0-9]+\\])?\\\$_" "$netlist" || true
}
tmr="$(copies a) / $(copies b) / $(copies c)"

summary=$work/summary.txt
{
  echo "build:                      $build"
  echo "hierarchy kept:             $([ "$hierarchical" = 1 ] && echo yes || echo no)"
  echo "standard cells:             $((cells - macros))"
  echo "without ABC buffers:        $((cells - macros - buffers))"
  echo "SRAM macros:                $macros"
  echo "cell area (um2):            $area"
  echo "of which macros (um2):      $macro_area"
  echo "nsk_tmr_reg copies a/b/c:   $tmr"
  grep '^worst ' sta.log
} > "$summary"
cat "$summary"

# Every figure must be present
for item in "standard cells" "cell area" "worst setup slack slow" "worst setup slack fast"; do
  if ! grep -qE "^$item.*: *-?[0-9]" "$summary"; then
    echo "synth $build: report section missing: $item"
    exit 1
  fi
done

# Equal counts show that no copy of a triplicated register was merged away
if [ "$(copies a)" -eq 0 ]; then
  echo "synth $build: no nsk_tmr_reg copy found in the netlist"
  exit 1
fi
if [ "$(copies a)" != "$(copies b)" ] || [ "$(copies a)" != "$(copies c)" ]; then
  echo "synth $build: triplicated register copies were merged ($tmr)"
  exit 1
fi
