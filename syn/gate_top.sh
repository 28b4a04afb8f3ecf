#!/usr/bin/env bash
# =============================================================================
# gate_top.sh : top-level smoke test on the synthesized netlist
# =============================================================================
# Usage: syn/gate_top.sh [small|large] [netlist]
set -euo pipefail

build=${1:-small}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_dir=${NSK_FLOW_DIR:-/tmp/nsk_flow}
test=top_smoke
seed=1
run_limit=${NSK_GATE_TIMEOUT:-14400}

# The testbench knows the two shipped builds only
case $build in
  small)
    size_define=+define+NSK_SMALL_BUILD
    ;;
  large)
    size_define=""
    ;;
  *)
    echo "gate_top: no top-level testbench for build '$build'"
    exit 1
    ;;
esac

netlist=${2:-$flow_dir/$build/results/ihp-sg13g2/nsk_$build/base/1_2_yosys.v}
[ -f "$netlist" ] || { echo "gate_top $build: no netlist at $netlist, run syn/synth.sh $build first"; exit 1; }

: "${PDK_ROOT:?PDK_ROOT must point to the PDK}"
liberty=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
[ -f "$liberty" ] || { echo "gate_top $build: no cell library at $liberty"; exit 1; }
for tool in yosys verilator timeout; do
  command -v $tool >/dev/null 2>&1 || { echo "gate_top $build: $tool is not installed"; exit 1; }
done

work=${BUILD_DIR:-$root/build}/gate_top_$build
rm -rf "$work"
mkdir -p "$work"
echo "gate_top $build: $netlist"

# =============================================================================
# Cell models
# =============================================================================

# Macros as black boxes
macro_libs=""
for name in $(sed -n 's|^.*/\(RM_IHPSG13_.*\)\.sv$|\1|p' "$root/syn/macros/nsk_macros.f"); do
  view=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib/${name}_typ_1p20V_25C.lib
  [ -f "$view" ] || { echo "gate_top $build: no Liberty view of $name"; exit 1; }
  macro_libs="$macro_libs $view"
done

# Verilator gave a wrong flop output with the UDP models of the PDK, so every
# cell is rebuilt from its Liberty function and flattened into the netlist.
# Only opt_clean runs after the flatten. It drops the port names of every
# cell and the unused inverted-output flop of each cell model, and never
# merges cells, which would merge the copies of the triplicated registers.
# A hierarchical netlist marks every module keep_hierarchy. The mark is
# cleared and the design modules are flattened first, down to the cells, so
# the statistics of nsk_top count every cell of the netlist. A kept module
# also keeps flops whose output its parent leaves open. They are removed and
# counted before the cells are flattened, and a flat netlist must have none.
cat > "$work/flatten.ys" <<YOSYS
read_liberty -ignore_miss_func $liberty
read_liberty -lib $macro_libs
read_verilog $netlist
hierarchy -check -top nsk_top
setattr -mod -unset keep_hierarchy
setattr -unset keep_hierarchy
setattr -mod -set keep_hierarchy 1 sg13g2_*
flatten
select -assert-none t:nsk_*
stat

# Cells without a load
opt_clean
stat

# Cell models
setattr -mod -unset keep_hierarchy sg13g2_*
flatten
select -assert-none t:sg13g2_*
opt_clean -purge
stat
write_verilog -noattr $work/nsk_top_flat.v
YOSYS

start=$(date +%s)
yosys -q -l "$work/flatten.log" "$work/flatten.ys" > /dev/null 2>&1 || {
  tail -n 20 "$work/flatten.log"
  echo "gate_top $build: netlist flatten failed"
  exit 1
}
flatten_seconds=$(( $(date +%s) - start ))

# Statistics of nsk_top: the netlist, then without unloaded cells, then flat
stat_count=$(grep -c '^=== nsk_top ===$' "$work/flatten.log" || true)
[ "$stat_count" -eq 3 ] || { echo "gate_top $build: report section missing: $stat_count of 3 statistics of nsk_top"; exit 1; }
stat_top() {
  awk -v want="$1" '/^=== / {top = ($0 == "=== nsk_top ===") && ++seen == want} top' "$work/flatten.log"
}
cell_flops() {
  awk '$2 ~ /^sg13g2_(s?dfr|sdfbb|dl[hl])/ {n += $1} END {print n + 0}'
}
stat_netlist=$(stat_top 1)
cells=$(awk '/ submodules$/ {print $1; exit}' <<< "$stat_netlist")
flops=$(cell_flops <<< "$stat_netlist")
macro_count=$(awk '$2 ~ /^RM_IHPSG13_/ {n += $1} END {print n + 0}' <<< "$stat_netlist")
[ -n "$cells" ] || { echo "gate_top $build: report section missing: cell count of nsk_top"; exit 1; }
[ "$flops" -gt 0 ] || { echo "gate_top $build: no flop found in nsk_top"; exit 1; }
loaded_flops=$(stat_top 2 | cell_flops)
open_flops=$((flops - loaded_flops))
modules=$(grep -c '^module ' "$netlist" || true)
if [ "$modules" -le 1 ] && [ "$open_flops" -ne 0 ]; then
  echo "gate_top $build: $open_flops flops without a load in a flat netlist"
  exit 1
fi

# Every flop with a load must still be there after the clean
flat_flops=$(stat_top 3 | awk '$2 ~ /^\$_(DFF|DLATCH|SR)/ {n += $1} END {print n + 0}')
if [ "$flat_flops" -ne "$loaded_flops" ]; then
  echo "gate_top $build: $loaded_flops flops with a load in the netlist, $flat_flops after the flatten"
  exit 1
fi

# =============================================================================
# Testbench build
# =============================================================================

# The bound checkers, coverage collectors and upset hook of rtl/nsk_chk.f,
# the reference model and the tests outside dv/tb all name RTL signals, so
# only the harness and its own tests are compiled. NSK_GATE drops the
# parameter list of nsk_top, which the netlist no longer has.
cd "$root"
start=$(date +%s)
# The flat netlist gives about 60 MB of C++. Verilator's default of one file
# group per job joins it back into a few large files, so it is compiled in
# 64 groups at -O1.
if ! verilator --binary --timing --assert -j "$(nproc)" --output-split 3000 --output-split-cfuncs 300 \
    --output-groups 64 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 \
    -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique --timescale 1ps/1fs \
    -Mdir "$work/obj" -o Vnsk_tb_top --top-module nsk_tb_top +incdir+dv/tb \
    $size_define +define+NSK_GATE \
    $(sed "s|^|$root/|" syn/macros/nsk_macros.f) "$work/nsk_top_flat.v" \
    dv/tb/nsk_tb_ctl_if.sv dv/tb/nsk_tb_pkg.sv dv/tb/nsk_tb_clocks.sv \
    dv/tb/nsk_tb_serdes_rx.sv dv/tb/nsk_tb_serdes_tx.sv dv/tb/nsk_tb_top.sv \
    > "$work/build.log" 2>&1; then
  tail -n 40 "$work/build.log"
  echo "gate_top $build: testbench build failed"
  echo "$test: 0 passed, 1 failed"
  exit 1
fi
build_seconds=$(( $(date +%s) - start ))

# =============================================================================
# Run
# =============================================================================

log=$work/$test.$seed.log
start=$(date +%s)
status=0
timeout "$run_limit" "$work/obj/Vnsk_tb_top" +test=$test +seed=$seed +verilator+seed+$seed \
  +verilator+rand+reset+2 +verilator+error+limit+1000 > "$log" 2>&1 || status=$?
run_seconds=$(( $(date +%s) - start ))
cat "$log"
if [ $status -eq 124 ]; then
  echo "gate_top $build: run stopped after $run_limit s"
fi

# Failed assertions count as failures, as in dv/tb/run.sh
summary=$(grep -E "^checks of $test: [0-9]+ passed, [0-9]+ failed$" "$log" | tail -n 1 || true)
asserts=$(grep -c "Assertion failed" "$log" || true)
if [ -z "$summary" ]; then
  passed=0
  failed=$((asserts + 1))
else
  passed=$(sed -E 's/^.*: ([0-9]+) passed.*/\1/' <<< "$summary")
  failed=$(( $(sed -E 's/.* ([0-9]+) failed$/\1/' <<< "$summary") + asserts ))
fi

# =============================================================================
# Summary
# =============================================================================

{
  echo "netlist:                    $netlist"
  echo "standard cells:             $cells"
  echo "flops and latches:          $flops"
  echo "of which without a load:    $open_flops"
  echo "SRAM macros:                $macro_count"
  echo "flatten time (s):           $flatten_seconds"
  echo "build time (s):             $build_seconds"
  echo "run time (s):               $run_seconds"
  echo "exit status of the run:     $status"
} | tee "$work/summary.txt"
echo "$test: $passed passed, $failed failed"
[ $status -eq 0 ] && [ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
