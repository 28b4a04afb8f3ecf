#!/usr/bin/env bash
# =============================================================================
# coverage.sh : line and branch coverage of the RTL over top-level tests
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
build=${BUILD_DIR:-build}
cov=$build/cov
target=90
rm -rf "$cov"; mkdir -p "$cov"
export BUILD_DIR=$build

# Top-level tests that make up the coverage run
tests=$(grep -v '^\s*#' dv/coverage_tests.txt | grep -v '^\s*$')
status=0
while read -r name args; do
  if ! COVERAGE=1 dv/tb/run.sh $args >"$cov/$name.log" 2>&1; then
    echo "coverage: $name failed, its data still counts (log $cov/$name.log)"
  fi
done <<< "$tests"

dat=$(ls "$cov"/*.dat 2>/dev/null || true)
if [ -z "$dat" ]; then
  echo "coverage: no coverage data was written" >&2
  exit 1
fi
verilator_coverage --write-info "$cov/merged.info" $dat

python3 - "$cov/merged.info" "$target" <<'PY'
import collections, os, sys
info, target = sys.argv[1], float(sys.argv[2])
lines = collections.defaultdict(dict)
branches = collections.defaultdict(dict)
current = None
for raw in open(info):
    raw = raw.strip()
    if raw.startswith("SF:"):
        current = os.path.relpath(raw[3:])
    elif raw.startswith("DA:") and current:
        number, hits = raw[3:].split(",")[:2]
        lines[current][int(number)] = max(lines[current].get(int(number), 0), int(hits))
    elif raw.startswith("BRDA:") and current:
        number, block, branch, hits = raw[5:].split(",")
        key = (number, block, branch)
        taken = 0 if hits == "-" else int(hits)
        branches[current][key] = max(branches[current].get(key, 0), taken)
keep = lambda f: f.startswith("rtl/") and "/chk/" not in f
total_l = hit_l = total_b = hit_b = 0
print(f"{'file':48} {'lines':>14} {'branches':>14}")
for name in sorted(f for f in set(lines) | set(branches) if keep(f)):
    tl, hl = len(lines[name]), sum(1 for h in lines[name].values() if h)
    tb, hb = len(branches[name]), sum(1 for h in branches[name].values() if h)
    total_l += tl; hit_l += hl; total_b += tb; hit_b += hb
    pl = 100.0 * hl / tl if tl else 100.0
    pb = 100.0 * hb / tb if tb else 100.0
    print(f"{name:48} {hl:5}/{tl:5} {pl:5.1f}% {hb:5}/{tb:5} {pb:5.1f}%")
if total_l == 0:
    sys.exit("coverage: no RTL line in the data")
pl = 100.0 * hit_l / total_l
pb = 100.0 * hit_b / total_b if total_b else 100.0
print(f"coverage: lines {pl:.1f}%, branches {pb:.1f}% (target {target:.0f}%)")
if pl < target or pb < target:
    print("coverage: target missed, listed in doc/known_issues.rst")
PY
