#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run every test in dv/tests.list and summarize
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}
list=$root/dv/tests.list
known=$root/dv/known_failures.txt
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p "$build/logs"

filter=${1:-}

# Each line: test name, then the command that runs it from the repository root
mapfile -t entries < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')
if [ "${#entries[@]}" -eq 0 ]; then
  echo "run_tests: no tests listed in dv/tests.list" >&2
  exit 1
fi

# With INIT_SEEDS set, each top-level test runs once per initial-state seed
# instead, its stimulus seed and plusargs kept
if [ -n "${INIT_SEEDS:-}" ]; then
  expanded=()
  for e in "${entries[@]}"; do
    name=${e%%[[:space:]]*}
    cmd=$(echo "${e#*[[:space:]]}" | sed 's/^[[:space:]]*//')
    [[ "$cmd" == dv/tb/run.sh* ]] || continue
    for init in $INIT_SEEDS; do
      expanded+=("$name.init$init INIT_SEED=$init $cmd")
    done
  done
  entries=("${expanded[@]}")
fi

# CPU time (user and system, build included) goes beside the wall time, so
# that the cost of each test on a smaller machine can be read from the log
run_one() {
  local name=$1; shift
  local log=$BUILD/logs/$name.log
  local cpu_file=$BUILD/logs/$name.cpu
  local start=$(date +%s)
  local verdict=FAIL
  if (cd "$ROOT" && BUILD_DIR="$BUILD" /usr/bin/time -f '%U %S' -o "$cpu_file" \
        timeout "${TEST_TIMEOUT:-1800}" bash -c "$*") >"$log" 2>&1; then
    verdict=PASS
  fi
  local cpu
  cpu=$(awk 'END { if (NF == 2) printf "%.0f", $1 + $2; else print "?" }' "$cpu_file" 2>/dev/null)
  echo "$verdict $name $(( $(date +%s) - start ))s ${cpu:-?}"
}
export -f run_one
export ROOT=$root BUILD=$build

results=$(for e in "${entries[@]}"; do
  name=${e%%[[:space:]]*}
  cmd=${e#*[[:space:]]}
  if [ -n "$filter" ] && [[ "$name" != *$filter* ]]; then continue; fi
  printf '%s\0%s\0' "$name" "$cmd"
done | xargs -0 -n 2 -P "$jobs" bash -c 'run_one "$0" "$1"')

pass=0; fail=0; xfail=0; xpass=0; cpu_total=0
while read -r verdict name secs cpu; do
  [ -z "$verdict" ] && continue
  [[ "$cpu" =~ ^[0-9]+$ ]] && cpu_total=$((cpu_total + cpu))
  secs="$secs, cpu ${cpu}s"
  expected_fail=0
  if [ -f "$known" ] && grep -qx "${name%.init*}" <(grep -v '^\s*#' "$known" | awk '{print $1}'); then
    expected_fail=1
  fi
  if [ "$verdict" = PASS ]; then
    pass=$((pass + 1))
    [ $expected_fail -eq 1 ] && { xpass=$((xpass + 1)); echo "PASS  $name ($secs, listed as a known failure)"; } || echo "PASS  $name ($secs)"
  elif [ $expected_fail -eq 1 ]; then
    xfail=$((xfail + 1))
    echo "XFAIL $name ($secs, known issue, log $build/logs/$name.log)"
  else
    fail=$((fail + 1))
    echo "FAIL  $name ($secs, log $build/logs/$name.log)"
    tail -n 20 "$build/logs/$name.log" | sed 's/^/      /'
  fi
done <<< "$results"

if [ $((pass + fail + xfail)) -eq 0 ]; then
  echo "run_tests: no test ran" >&2
  exit 1
fi
echo "known issues: $xfail listed test(s) failed as expected (see doc/known_issues.rst)"
echo "cpu time of the tests run: ${cpu_total}s"
[ -n "${INIT_SEEDS:-}" ] && echo "initial-state seeds $INIT_SEEDS: $((pass + fail + xfail)) runs"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
