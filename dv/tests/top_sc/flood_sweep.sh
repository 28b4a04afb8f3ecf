#!/usr/bin/env bash
# =============================================================================
# flood_sweep.sh : reply latency rise under a flood, per uplink length
# =============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

limit=8
seeds=${FLOOD_SEEDS:-"1 2 3 4 5"}
small_lengths=${FLOOD_LENGTHS:-"1 20 50 73.5 100"}
large_lengths=${FLOOD_LARGE_LENGTHS:-"100"}
log_dir=${BUILD_DIR:-$root/build}/flood_sweep
mkdir -p "$log_dir"
results=$log_dir/results.txt
: >"$results"

# One run per build, length and seed, one at a time
run_case() {
  local size=$1 meters=$2 seed=$3 option="" log rise
  [ "$size" = large ] && option=--large
  log=$log_dir/${size}_${meters}m_${seed}.log
  dv/tb/run.sh $option top_sc_flood "$seed" +uplink_m="$meters" >"$log" 2>&1
  local status=$?
  rise=$(sed -n -E 's/^FLOOD_RISE .* rise=(-?[0-9.]+)$/\1/p' "$log" | tail -n 1)
  if [ -z "$rise" ]; then
    rise=missing
  fi
  echo "$size $meters $seed $rise $status" >>"$results"
  printf '%-6s %6s m  seed %s  rise %s frames  (run.sh exit %s)\n' "$size" "$meters" "$seed" "$rise" "$status"
}

for meters in $small_lengths; do
  for seed in $seeds; do run_case small "$meters" "$seed"; done
done
for meters in $large_lengths; do
  for seed in $seeds; do run_case large "$meters" "$seed"; done
done

# Worst rise per build and length. A run without its figure fails the sweep.
echo
printf '%-6s %8s %12s %8s  %s\n' build uplink "worst rise" limit result
awk -v limit="$limit" '
  { key = $1 " " $2
    if (!(key in worst)) { order[++n] = key; worst[key] = -1e9; missing[key] = 0 }
    if ($4 == "missing") missing[key]++
    else if ($4 + 0 > worst[key]) worst[key] = $4 + 0 }
  END {
    bad = 0
    for (i = 1; i <= n; i++) {
      split(order[i], part, " ")
      if (missing[order[i]] > 0) { result = "FAIL (" missing[order[i]] " runs without a figure)"; bad = 1 }
      else if (worst[order[i]] > limit) { result = "FAIL"; bad = 1 }
      else result = "pass"
      printf "%-6s %6s m %12.1f %8d  %s\n", part[1], part[2], worst[order[i]], limit, result
    }
    exit bad
  }' "$results"
