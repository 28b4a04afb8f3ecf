#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : apply each table row to a copy and run its test
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=dv/mutants/waivers.txt
build=${BUILD_DIR:-$root/build}/mutants
mode=${1:-all}
jobs=${MUTANT_JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}
mkdir -p "$build"

if [ ! -s "$table" ]; then
  echo "mutants: table $table is missing" >&2
  exit 1
fi

# In CI only the units listed in ci_units.txt, whose own tests pass
selected() {
  if [ -n "${MUTANT_IDS:-}" ]; then
    case " $MUTANT_IDS " in *" $2 "*) ;; *) return 1 ;; esac
  fi
  [ "$mode" = all ] && return 0
  grep -v '^\s*#' dv/mutants/ci_units.txt | awk '{print $1}' | grep -qx "$1"
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 test=$5
  local work=$BUILD/$id
  rm -rf "$work"; mkdir -p "$work"
  (cd "$ROOT" && tar --exclude=./build --exclude=./.git -cf - .) | (cd "$work" && tar -xf -)
  if ! python3 "$ROOT/dv/mutants/mutate.py" apply "$ROOT/$file" "$line" "$old" "$work/$file" 2>"$work/apply.log"; then
    echo "$id gone"; return
  fi
  local cmd
  cmd=$(grep -v '^\s*#' "$ROOT/dv/tests.list" | awk -v t="$test" '$1 == t {$1=""; print substr($0, 2)}')
  if [ -z "$cmd" ]; then echo "$id notest"; return; fi
  # The first failing check kills the mutant, so the rest of the test is cut
  : >"$work/test.log"
  (cd "$work" && BUILD_DIR="$work/build" exec setsid timeout "${MUTANT_TIMEOUT:-900}" bash -c "$cmd") >"$work/test.log" 2>&1 &
  local pid=$! rc
  local self=$BASHPID
  # Bash reaps an ended job at once, so its id can be reused: the group is
  # signalled only while the id still names this shell's own child
  while [ "$(ps -o ppid= -p "$pid" 2>/dev/null | tr -d ' ')" = "$self" ]; do
    if grep -qE "$KILL_PATTERN" "$work/test.log"; then
      [ "$(ps -o ppid= -p "$pid" 2>/dev/null | tr -d ' ')" = "$self" ] && kill -- -"$pid" 2>/dev/null
      wait "$pid" 2>/dev/null
      break
    fi
    sleep 2
  done
  wait "$pid" 2>/dev/null
  rc=$?
  verdict "$work" "$rc"
}

# A mutant is killed only by a failing check seen in the logs: a test case
# reported as failed, a testbench error line (the cycle watchdogs print one),
# or a failed assertion. A build error, a crash, a time-out or a non-zero
# exit with no failing check gives no verdict. A fatal watchdog aborts the
# simulator after its error line, so a failing check outranks a crash.
KILL_PATTERN='^(\[[^]]*\] )?(FAIL |ERROR[ :])|Assertion failed'
BUILD_PATTERN='build failed|^(\[[^]]*\] )?FAIL .*(\(build\)| build)$'
CRASH_PATTERN='Segmentation fault|core dumped|Aborted|terminate called|Bus error|Floating point exception|Internal Error|%Error: .*[Ii]nternal'

verdict() {
  local work=$1 rc=$2 logs
  logs=$(find "$work/build" -name '*.log' ! -name 'build.log' 2>/dev/null)
  if grep -qs '%Error' $(find "$work/build" -name build.log 2>/dev/null) /dev/null ||
     grep -qE "$BUILD_PATTERN" "$work/test.log"; then
    echo "${work##*/} nobuild"
  elif grep -qsE "$KILL_PATTERN" "$work/test.log" $logs; then
    echo "${work##*/} killed"
  elif grep -qsE "$CRASH_PATTERN" "$work/test.log" $logs; then
    echo "${work##*/} crash"
  elif [ "$rc" -eq 124 ]; then
    echo "${work##*/} timeout"
  elif [ "$rc" -ne 0 ]; then
    echo "${work##*/} exit$rc"
  else
    echo "${work##*/} survived"
  fi
}
export -f verdict
export KILL_PATTERN BUILD_PATTERN CRASH_PATTERN
export -f run_one
export ROOT=$root BUILD=$build

# Waived rows survive, so their tests run to the end. They start first to
# keep them out of the tail of the run.
waived_ids=$(grep -v '^\s*#' "$waivers" 2>/dev/null | cut -f1 | tr '\n' ' ')
ordered_rows() {
  tail -n +2 "$table" | awk -F'\t' -v ids="$waived_ids" '
    BEGIN { count = split(ids, list, " "); for (i = 1; i <= count; i++) waived[list[i]] = 1 }
    { print ($1 in waived ? 0 : 1) "\t" NR "\t" $0 }' | sort -t $'\t' -k1,1n -k2,2n | cut -f3-
}

results=$(ordered_rows | while IFS=$'\t' read -r id unit kind file line old new test; do
  selected "$unit" "$id" || continue
  printf '%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$test"
done | xargs -0 -n 5 -P "$jobs" bash -c 'run_one "$0" "$1" "$2" "$3" "$4"' | sort)

if [ -z "$results" ]; then
  echo "mutants: no row selected (mode $mode)"
  [ "$mode" = ci ] && exit 0
  exit 1
fi

# A proved row must pass its proof again; at most two rest on argument alone
waived_only=$(grep -v '^\s*#' "$waivers" 2>/dev/null | grep -v $'^[^\t]*\tProved equivalent' | grep -c .)
if [ "$waived_only" -gt 2 ]; then
  echo "mutants: $waived_only waivers without a proof in $waivers, at most two allowed"
  exit 1
fi

killed=0; survived=0; proved=0; other=0
while read -r id verdict; do
  case $verdict in
    killed) killed=$((killed + 1)); echo "KILLED   $id" ;;
    survived)
      reason=$(grep -v '^\s*#' "$waivers" 2>/dev/null | awk -F'\t' -v id="$id" '$1 == id {print $2}')
      proof=$(echo "$reason" | sed -nE 's/^Proved equivalent \(prove_equivalent\.sh ([A-Z0-9]+) ([0-9]+)\).*/\1 \2/p')
      if [ -n "$proof" ]; then
        if dv/mutants/prove_equivalent.sh $proof; then
          proved=$((proved + 1)); echo "PROVED   $id (equivalent, proof repeated)"
        else
          survived=$((survived + 1)); echo "SURVIVED $id (its equivalence proof failed)"
        fi
      elif [ -n "$reason" ]; then
        echo "WAIVED   $id ($reason)"
      else
        survived=$((survived + 1)); echo "SURVIVED $id"
      fi ;;
    *) other=$((other + 1)); echo "NOKILL   $id ($verdict)" ;;
  esac
done <<< "$results"
echo "mutants: $killed killed, $proved proved equivalent, $survived survived, $other without a verdict (build error, crash, time-out, exit without a failing check or missing test)"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
