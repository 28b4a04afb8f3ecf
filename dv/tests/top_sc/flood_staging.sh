#!/usr/bin/env bash
# =============================================================================
# flood_staging.sh : flood rise at the parent's longest staging time
# =============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

limit=8
jobs=${FLOOD_JOBS:-1}
seeds=${FLOOD_SEEDS:-"1 2 3 4 5"}
log_dir=${BUILD_DIR:-$root/build}/flood_staging
mkdir -p "$log_dir"
results=$log_dir/results.txt
: >"$results"

# One seed of top_sc_flood_staging on the small build at 100 m. Each seed
# has its own run.sh log, so seeds may run together.
run_seed() {
  local seed=$1 log rise alone flooded status start
  log=$log_dir/seed_${seed}.log
  start=$(date +%s)
  dv/tb/run.sh top_sc_flood_staging "$seed" >"$log" 2>&1
  status=$?
  rise=$(sed -n -E 's/^FLOOD_RISE .* rise=(-?[0-9.]+)$/\1/p' "$log" | tail -n 1)
  alone=$(sed -n -E 's/^FLOOD_RISE .* alone=(-?[0-9.]+) .*$/\1/p' "$log" | tail -n 1)
  flooded=$(sed -n -E 's/^FLOOD_RISE .* flooded=(-?[0-9.]+) .*$/\1/p' "$log" | tail -n 1)
  echo "$seed ${rise:-missing} $status ${alone:--} ${flooded:--} $(( $(date +%s) - start ))" >"$log_dir/seed_${seed}.result"
  printf 'seed %s  rise %s frames  (run.sh exit %s)\n' "$seed" "${rise:-missing}" "$status"
}
export -f run_seed
export log_dir

printf '%s\n' $seeds | xargs -P "$jobs" -I{} bash -c 'run_seed {}'

# Results in seed order. A seed without a result counts as missing.
for seed in $seeds; do
  if [ -f "$log_dir/seed_${seed}.result" ]; then
    cat "$log_dir/seed_${seed}.result" >>"$results"
    rm -f "$log_dir/seed_${seed}.result"
  else
    echo "$seed missing - - - -" >>"$results"
  fi
done

# =============================================================================
# Worst rise over the seeds
# =============================================================================

# A run without its figure or with failed checks fails the sweep
awk -v limit="$limit" '
  { if ($2 == "missing") missing++
    else if (!seen || $2 + 0 > worst) { worst = $2 + 0; seen = 1 }
    if ($3 != "0") failed++ }
  END {
    printf "worst rise %s frames over %d seeds, limit %d, %d runs with failed checks, %d without a figure\n",
           seen ? sprintf("%.1f", worst) : "none", NR, limit, failed, missing
    exit (missing > 0 || failed > 0 || !seen || worst > limit) }' "$results"
