#!/usr/bin/env bash
# =============================================================================
# run.sh : build the top-level testbench and run one test
# =============================================================================
# Usage: dv/tb/run.sh [--large] <test> [seed] [plusargs...]
# INIT_SEED sets the initial-state seed (+verilator+seed), the stimulus seed
# unless set
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
size=small
if [ "${1:-}" = "--large" ]; then
  size=large
  shift
fi
test=${1:?usage: dv/tb/run.sh [--large] <test> [seed] [plusargs...]}
seed=${2:-1}
shift $(( $# >= 2 ? 2 : 1 ))
init_seed=${INIT_SEED:-$seed}

build=${BUILD_DIR:-$root/build}/tb_$size
cov_flags=""
cov_run=""
cov_file=""

# With NSK_TB_SHARED_COVERAGE=1 (set by CI) every small-build run uses the
# coverage model, so that the tests and the coverage run share one build
shared=0
[ "${NSK_TB_SHARED_COVERAGE:-0}" = 1 ] && [ "$size" = small ] && shared=1

# A separate coverage model, with one data file per run
if [ "${COVERAGE:-0}" = 1 ] || [ $shared = 1 ]; then
  build=${build}_cov
  cov_flags="--coverage-line --coverage-user"
fi
binary=$build/Vnsk_tb_top
mkdir -p "$build"
if [ "${COVERAGE:-0}" = 1 ]; then
  mkdir -p "${BUILD_DIR:-$root/build}/cov"
  cov_file=${BUILD_DIR:-$root/build}/cov/${test}_${seed}.dat
fi

# Runs on the shared model are kept by test, seed and plusargs. The model is
# seeded by +verilator+seed and has no other input, so a run repeated on the
# same binary gives the same log and coverage, and is taken from the store.
run_key=""
if [ $shared = 1 ]; then
  run_key=$build/runs/$test.$seed.$init_seed.$(printf '%s\n' "$@" | md5sum | cut -c1-12)
  mkdir -p "$build/runs"
  cov_run="+verilator+coverage+file+$run_key.dat"
elif [ -n "$cov_file" ]; then
  cov_run="+verilator+coverage+file+$cov_file"
fi
cd "$root"

# Bound checkers come from their own file list, when the design has one
checkers=""
[ -f rtl/nsk_chk.f ] && checkers="-f rtl/nsk_chk.f"

# Reference model and further top-level tests, when present
extra=""
[ -f dv/ref/nsk_ref_pkg.sv ] && extra="+incdir+dv/ref dv/ref/nsk_ref_pkg.sv"
[ -f dv/tests/top/nsk_top_tests.svh ] && extra="$extra +incdir+dv/tests/top +define+NSK_TOP_TESTS"
[ -f dv/tests/top_cal/nsk_top_cal_tests.svh ] && extra="$extra +incdir+dv/tests/top_cal +incdir+dv/tests/top_sc +define+NSK_TOP_CAL_TESTS"

# Upset tests, when the bound checkers carry the injection hook
[ -f rtl/chk/nsk_upset_pkg.sv ] && grep -q nsk_upset_pkg rtl/nsk_chk.f 2>/dev/null && extra="$extra +define+NSK_UPSET_HOOK"

sources="rtl/nsk_$size.f dv/tb/*.sv dv/tb/*.svh dv/tb/tests/*.svh $(ls dv/ref/* dv/tests/top/* dv/tests/top_cal/* dv/tests/top_sc/* 2>/dev/null)"

# Build once per size, again only when a source is newer than the binary.
# Runs started together wait on one lock so that only one of them builds.
exec 9>"$build/.build.lock"
flock 9
stale=1
if [ -x "$binary" ]; then
  stale=0
  lists="rtl/nsk_common.f $( [ -f rtl/nsk_chk.f ] && echo rtl/nsk_chk.f )"
  for file in $(cat $lists | sed -e '/^+/d' -e '/^-f/d') $lists $sources; do
    [ -f "$file" ] && [ "$file" -nt "$binary" ] && stale=1 && break
  done
fi

# The generated model is split into small files and functions, so that its
# C++ compiles in parallel. Verilator concatenates the pieces again into one
# file per build job, which on two cores left two files of 35 MB or more, so
# the number of files is fixed here instead.
#
# The large build compiles its fast path at -O1 rather than -Os. That halves
# its C++ time, which is far longer than its runs.
opt_flags=""
[ "$size" = large ] && opt_flags="-MAKEFLAGS OPT_FAST=-O1"

if [ $stale -eq 1 ]; then
  echo "run.sh: building the $size testbench in $build"
  if ! verilator --binary --timing --assert -j 0 --output-split 3000 --output-split-cfuncs 300 --output-groups 16 $opt_flags \
      -Wno-fatal -Wno-lint -Wno-style $cov_flags \
      --x-initial unique --x-assign unique --timescale 1ps/1fs \
      -Mdir "$build" -o Vnsk_tb_top --top-module nsk_tb_top +incdir+dv/tb -y rtl/units -y rtl/lib \
      -f "rtl/nsk_$size.f" $checkers $extra \
      dv/tb/nsk_tb_ctl_if.sv dv/tb/nsk_tb_pkg.sv dv/tb/nsk_tb_clocks.sv \
      dv/tb/nsk_tb_serdes_rx.sv dv/tb/nsk_tb_serdes_tx.sv dv/tb/nsk_tb_top.sv \
      >"$build/build.log" 2>&1; then
    tail -n 40 "$build/build.log"
    echo "$test: 0 passed, 1 failed"
    exit 1
  fi
fi

flock -u 9

# Runs of one test and seed with other plusargs can run at the same time,
# so their logs are kept apart by a key of the plusargs
tag=$test.$seed
[ "$init_seed" != "$seed" ] && tag=$tag.init$init_seed
log=$build/$tag.log
[ $# -gt 0 ] && log=$build/$tag.$(printf '%s\n' "$@" | md5sum | cut -c1-12).log
if [ -n "$run_key" ] && [ -f "$run_key.log" ] && [ -f "$run_key.dat" ] && [ "$run_key.log" -nt "$binary" ]; then
  echo "run.sh: $test seed $seed already run on this binary, log and coverage taken from $run_key.log"
  cp "$run_key.log" "$log"
  cat "$log"
else
  rm -f "$run_key.log" "$run_key.dat"
  echo "run.sh: $test stimulus seed $seed, initial-state seed $init_seed" | tee "$log"
  "$binary" +test="$test" +seed="$seed" +verilator+seed+"$init_seed" +verilator+rand+reset+2 \
    +verilator+error+limit+1000 $cov_run "$@" 2>&1 | tee -a "$log"
  [ -n "$run_key" ] && [ -f "$run_key.dat" ] && cp "$log" "$run_key.log"
fi
[ -n "$run_key" ] && [ -n "$cov_file" ] && [ -f "$run_key.dat" ] && cp "$run_key.dat" "$cov_file"

# Failed assertions count as failures; the run goes on after them
summary=$(grep -E "^checks of $test: [0-9]+ passed, [0-9]+ failed$" "$log" | tail -n 1)
asserts=$(grep -c "Assertion failed" "$log")
if [ -z "$summary" ]; then
  passed=0
  failed=$((asserts + 1))
else
  passed=$(echo "$summary" | sed -E 's/^.*: ([0-9]+) passed.*/\1/')
  failed=$(( $(echo "$summary" | sed -E 's/.* ([0-9]+) failed$/\1/') + asserts ))
fi
echo "$test: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
