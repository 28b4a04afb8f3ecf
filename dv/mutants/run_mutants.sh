#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : apply each table row to a copy and run its test
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

table=dv/mutants/mutants.tsv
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
  if ! (cd "$work" && verilator --lint-only -Wno-fatal -f rtl/nsk_small.f --top-module nsk_top) >"$work/lint.log" 2>&1; then
    echo "$id nobuild"; return
  fi
  local cmd
  cmd=$(grep -v '^\s*#' "$ROOT/dv/tests.list" | awk -v t="$test" '$1 == t {$1=""; print substr($0, 2)}')
  if [ -z "$cmd" ]; then echo "$id notest"; return; fi
  # The first failing check kills the mutant, so the rest of the test is cut
  (cd "$work" && BUILD_DIR="$work/build" exec setsid timeout "${MUTANT_TIMEOUT:-900}" bash -c "$cmd") >"$work/test.log" 2>&1 &
  local pid=$! rc
  while kill -0 "$pid" 2>/dev/null; do
    if grep -qE '^(\[[^]]*\] )?FAIL|Assertion failed|%Fatal' "$work/test.log"; then
      kill -- -"$pid" 2>/dev/null
      wait "$pid" 2>/dev/null
      echo "$id killed"
      return
    fi
    sleep 2
  done
  wait "$pid"
  rc=$?
  if [ $rc -eq 124 ]; then echo "$id timeout"
  elif [ $rc -ne 0 ]; then echo "$id killed"
  else echo "$id survived"
  fi
}
export -f run_one
export ROOT=$root BUILD=$build

results=$(tail -n +2 "$table" | while IFS=$'\t' read -r id unit kind file line old new test; do
  selected "$unit" "$id" || continue
  printf '%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$test"
done | xargs -0 -n 5 -P "$jobs" bash -c 'run_one "$0" "$1" "$2" "$3" "$4"' | sort)

if [ -z "$results" ]; then
  echo "mutants: no row selected (mode $mode)"
  [ "$mode" = ci ] && exit 0
  exit 1
fi

killed=0; survived=0; other=0
while read -r id verdict; do
  case $verdict in
    killed) killed=$((killed + 1)); echo "KILLED   $id" ;;
    survived)
      if grep -v '^\s*#' "$waivers" 2>/dev/null | awk '{print $1}' | grep -qx "$id"; then
        echo "WAIVED   $id ($(grep "^$id" "$waivers" | cut -f2-))"
      else
        survived=$((survived + 1)); echo "SURVIVED $id"
      fi ;;
    *) other=$((other + 1)); echo "NOKILL   $id ($verdict)" ;;
  esac
done <<< "$results"
echo "mutants: $killed killed, $survived survived, $other without a verdict (build error, time-out or missing test)"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
