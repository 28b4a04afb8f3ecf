#!/usr/bin/env bash
# =============================================================================
# latency_runs.sh : hub latency relocks split over several seeds
# =============================================================================
# Usage: dv/tests/top/latency_runs.sh [--large] [runs] [relocks per run] [parallel] [plusargs...]
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

size=small
option=""
if [ "${1:-}" = "--large" ]; then
  size=large
  option=--large
  shift
fi
runs=${1:-8}
per_run=${2:-25}
parallel=${3:-2}
shift $(( $# < 3 ? $# : 3 ))
plusargs="$*"
required=200
log_dir=${BUILD_DIR:-$root/build}/latency_$size
mkdir -p "$log_dir"

# Relock counts must add up to the requirement
if [ $((runs * per_run)) -ne $required ]; then
  echo "latency_runs.sh: $runs runs of $per_run relocks make $((runs * per_run)), not $required"
  exit 1
fi

# Runs on seeds 1 to runs, a few at a time
run_seed() {
  dv/tb/run.sh $option top_latency "$1" +relocks="$per_run" +watchdog=100000000 $plusargs \
    >"$log_dir/seed$1.log" 2>&1
  echo "$?" >"$log_dir/seed$1.status"
}
export -f run_seed
export option per_run log_dir plusargs
rm -f "$log_dir"/seed*.log "$log_dir"/seed*.status
seq 1 "$runs" | xargs -P "$parallel" -I{} bash -c 'run_seed {}'

# Results per seed
up_total=0
down_total=0
min_all=999
max_all=-1
bad=0
phase_totals=(0 0 0 0)
printf '%-5s %9s %11s %7s %7s %9s  %s\n' seed upstream downstream min max unmatched result
for seed in $(seq 1 "$runs"); do
  log=$log_dir/seed$seed.log
  status=$(cat "$log_dir/seed$seed.status" 2>/dev/null || echo missing)
  counts=$(sed -n -E 's/^.*latency: ([0-9]+) upstream relocks, ([0-9]+) relocks per downstream port$/\1 \2/p' "$log" | tail -n 1)
  up=${counts% *}
  down=${counts#* }
  range=$(awk '/^latency: +[0-9]+ +[0-9]+ +[0-9]+ +[0-9]+$/ {
                 if ($3 == 0) none = 1
                 if (min == "" || $4 < min) min = $4
                 if (max == "" || $5 > max) max = $5 }
               END { if (min == "" || none) print "missing"; else print min, max }' "$log")
  unmatched=$(sed -n -E 's/^latency: .* ([0-9]+) unmatched, .*$/\1/p' "$log" | tail -n 1)
  phases=$(sed -n -E 's/^.*relock phases: ([0-9]+) new upstream, ([0-9]+) new downstream, path switches ([0-9]+) upstream, ([0-9]+) downstream$/\1 \2 \3 \4/p' "$log" | tail -n 1)
  result=pass
  if [ "$status" != 0 ] || [ -z "$counts" ] || [ "$range" = missing ] || [ -z "$unmatched" ] ||
     [ -z "$phases" ]; then
    result="FAIL (run.sh exit $status)"
    bad=1
    up=${up:-0}
    down=${down:-0}
    range="- -"
    unmatched=${unmatched:--}
  else
    [ "$range" != "16 16" ] && result=FAIL && bad=1
    [ "${range% *}" -lt $min_all ] && min_all=${range% *}
    [ "${range#* }" -gt $max_all ] && max_all=${range#* }
    read -r -a counts_of_phases <<< "$phases"
    for index in 0 1 2 3; do
      phase_totals[index]=$((phase_totals[index] + counts_of_phases[index]))
    done
  fi
  up_total=$((up_total + up))
  down_total=$((down_total + down))
  printf '%-5s %9s %11s %7s %7s %9s  %s\n' "$seed" "$up" "$down" "${range% *}" "${range#* }" "$unmatched" "$result"
done

# Totals against the requirement
echo
echo "upstream relocks $up_total, relocks per downstream port $down_total, required $required each"
echo "latency over every port and run: min $min_all, max $max_all cycles, required 16"
echo "new phases ${phase_totals[0]} upstream, ${phase_totals[1]} downstream, path switches ${phase_totals[2]} upstream, ${phase_totals[3]} downstream"

# With +new_phase=1 every upstream relock must have moved the parent's phase
new_phase_wanted=0
[[ " $plusargs " == *" +new_phase=1 "* ]] && new_phase_wanted=1
if [ $bad -ne 0 ] || [ $up_total -ne $required ] || [ $down_total -ne $required ] ||
   [ $min_all -ne 16 ] || [ $max_all -ne 16 ] ||
   { [ $new_phase_wanted -eq 1 ] && [ "${phase_totals[0]}" -ne $up_total ]; }; then
  echo "latency_$size: FAIL"
  exit 1
fi
echo "latency_$size: pass"
