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

run_one() {
  local name=$1; shift
  local log=$BUILD/logs/$name.log
  local start=$(date +%s)
  if (cd "$ROOT" && BUILD_DIR="$BUILD" timeout "${TEST_TIMEOUT:-1800}" bash -c "$*") >"$log" 2>&1; then
    echo "PASS $name $(( $(date +%s) - start ))s"
  else
    echo "FAIL $name $(( $(date +%s) - start ))s"
  fi
}
export -f run_one
export ROOT=$root BUILD=$build

results=$(for e in "${entries[@]}"; do
  name=${e%%[[:space:]]*}
  cmd=${e#*[[:space:]]}
  if [ -n "$filter" ] && [[ "$name" != *$filter* ]]; then continue; fi
  printf '%s\0%s\0' "$name" "$cmd"
done | xargs -0 -n 2 -P "$jobs" bash -c 'run_one "$0" "$1"')

pass=0; fail=0; xfail=0; xpass=0
while read -r verdict name secs; do
  [ -z "$verdict" ] && continue
  expected_fail=0
  if [ -f "$known" ] && grep -qx "$name" <(grep -v '^\s*#' "$known" | awk '{print $1}'); then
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
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
