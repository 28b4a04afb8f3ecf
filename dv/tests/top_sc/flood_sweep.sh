#!/usr/bin/env bash
# =============================================================================
# flood_sweep.sh : reply latency rise under a flood, per uplink length
# =============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

limit=8
jobs=${FLOOD_JOBS:-1}
seeds=${FLOOD_SEEDS:-"1 2 3 4 5"}
small_lengths=${FLOOD_LENGTHS:-"1 20 50 73.5 100"}
large_lengths=${FLOOD_LARGE_LENGTHS:-"100"}
log_dir=${BUILD_DIR:-$root/build}/flood_sweep
mkdir -p "$log_dir"
results=$log_dir/results.txt
: >"$results"

# =============================================================================
# One run
# =============================================================================

# run.sh logs to build/tb_<size>/top_sc_flood.<seed>.log whatever the length,
# so runs of one build and seed hold a lock to keep their logs apart when
# FLOOD_JOBS is above 1.
run_case() {
  local size=$1 meters=$2 seed=$3 option="" log rise alone flooded status start
  [ "$size" = large ] && option=--large
  log=$log_dir/${size}_${meters}m_${seed}.log
  start=$(date +%s)
  flock "$log_dir/.${size}_seed${seed}.lock" \
    dv/tb/run.sh $option top_sc_flood "$seed" +uplink_m="$meters" >"$log" 2>&1
  status=$?

  rise=$(sed -n -E 's/^FLOOD_RISE .* rise=(-?[0-9.]+)$/\1/p' "$log" | tail -n 1)
  alone=$(sed -n -E 's/^FLOOD_RISE .* alone=(-?[0-9.]+) .*$/\1/p' "$log" | tail -n 1)
  flooded=$(sed -n -E 's/^FLOOD_RISE .* flooded=(-?[0-9.]+) .*$/\1/p' "$log" | tail -n 1)
  echo "$size $meters $seed ${rise:-missing} $status ${alone:--} ${flooded:--} $(( $(date +%s) - start ))" \
    >"$log_dir/${size}_${meters}m_${seed}.result"
  printf '%-6s %6s m  seed %s  rise %s frames  (run.sh exit %s)\n' "$size" "$meters" "$seed" "${rise:-missing}" "$status"
}
export -f run_case
export log_dir

# =============================================================================
# Every build, length and seed
# =============================================================================

cases=()
for meters in $small_lengths; do
  for seed in $seeds; do cases+=("small $meters $seed"); done
done
for meters in $large_lengths; do
  for seed in $seeds; do cases+=("large $meters $seed"); done
done

printf '%s\n' "${cases[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_case "$@"' run_case

# Results in case order. A run that left no result counts as missing.
for entry in "${cases[@]}"; do
  set -- $entry
  file=$log_dir/${1}_${2}m_${3}.result
  if [ -f "$file" ]; then
    cat "$file" >>"$results"
    rm -f "$file"
  else
    echo "$1 $2 $3 missing - - - -" >>"$results"
  fi
done

# =============================================================================
# Worst rise per build and length
# =============================================================================

# A run without its figure fails the sweep. Runs that failed other checks
# are counted beside the figure.
echo
printf '%-6s %8s %12s %8s %12s  %s\n' build uplink "worst rise" limit "exit not 0" result
awk -v limit="$limit" '
  { key = $1 " " $2
    if (!(key in worst)) { order[++n] = key; worst[key] = -1e9; missing[key] = 0; failed[key] = 0 }
    if ($5 != "0") failed[key]++
    if ($4 == "missing") missing[key]++
    else if ($4 + 0 > worst[key]) worst[key] = $4 + 0 }
  END {
    bad = 0
    for (i = 1; i <= n; i++) {
      split(order[i], part, " ")
      if (missing[order[i]] > 0) { result = "FAIL (" missing[order[i]] " runs without a figure)"; bad = 1 }
      else if (worst[order[i]] > limit) { result = "FAIL"; bad = 1 }
      else result = "pass"
      printf "%-6s %6s m %12.1f %8d %12d  %s\n", part[1], part[2], worst[order[i]], limit, failed[order[i]], result
    }
    exit bad
  }' "$results"
