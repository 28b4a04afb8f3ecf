# =============================================================================
# flow_env.sh : shared set-up of the timing scripts
# =============================================================================
# Sourced after the caller has set tool, build, root and flow_dir.

config=$root/syn/config_$build.mk

export TMPDIR=/tmp
if [ -z "${TERM:-}" ] || [ "$TERM" = dumb ]; then
  export TERM=xterm
fi

: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"
[ -f "$config" ] || { echo "$tool: no configuration for build '$build'"; exit 1; }

# Synthesized netlist: the one given, else the layout run's or the synthesis
# run's
synth_netlist() {
  odb=${1:-}
  if [ -z "$odb" ]; then
    for candidate in "$flow_dir/$build/results/ihp-sg13g2/nsk_$build/base/1_synth.odb" \
      "$flow_dir/pnr_$build/results/ihp-sg13g2/nsk_$build/base/1_synth.odb"; do
      if [ -f "$candidate" ]; then
        odb=$candidate
        break
      fi
    done
  fi
  [ -n "$odb" ] && [ -f "$odb" ] || { echo "$tool $build: no synthesized netlist"; exit 1; }
}

# Layout database and its parasitics, the SPEF beside it when none is given
layout_db() {
  odb=${1:-}
  spef=${2:-}
  [ -n "$odb" ] && [ -f "$odb" ] || { echo "$tool $build: no database given (4_cts.odb or 6_final.odb)"; exit 1; }
  odb=$(realpath "$odb")
  if [ -z "$spef" ] && [ -f "${odb%.odb}.spef" ]; then
    spef=${odb%.odb}.spef
  fi
  [ -z "$spef" ] || spef=$(realpath "$spef")
}

flow_work() {
  work=$flow_dir/$1
  mkdir -p "$work"
  cd "$work"
}

libs() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" --no-print-directory \
    print-"$1" | sed -n "s/^$1: //p"
}

# Liberty files of both corners, and the OpenSTA lines that read them
flow_libs() {
  slow_libs=$(libs SLOW_LIB_FILES)
  fast_libs=$(libs FAST_LIB_FILES)
  liberty_tcl="define_corners slow fast
foreach lib {$slow_libs} { read_liberty -corner slow \$lib }
foreach lib {$fast_libs} { read_liberty -corner fast \$lib }"
}
