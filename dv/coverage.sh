#!/usr/bin/env bash
# =============================================================================
# coverage.sh : line, branch and cover-point coverage of the RTL
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
build=${BUILD_DIR:-build}
cov=$build/cov
target=90
jobs=${COV_JOBS:-2}
rm -rf "$cov"; mkdir -p "$cov"
export BUILD_DIR=$build

# Top-level tests that make up the coverage run
tests=$(grep -v '^\s*#' dv/coverage_tests.txt | grep -v '^\s*$')
first=$(head -n 1 <<< "$tests")

# Build with the first test alone, so that parallel runs find the model made
run_one() {
  local name=$1; shift
  if ! COVERAGE=1 dv/tb/run.sh "$@" >"$cov/$name.log" 2>&1; then
    echo "coverage: $name failed, its data still counts (log $cov/$name.log)"
  fi
}
export -f run_one
export cov

# shellcheck disable=SC2086
run_one $first
tail -n +2 <<< "$tests" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

# Every test must leave its data file
missing=0
while read -r name test seed _; do
  if [ ! -s "$cov/${test}_${seed}.dat" ]; then
    echo "coverage: $name wrote no coverage data (log $cov/$name.log)"
    missing=1
  fi
done <<< "$tests"
[ "$missing" -eq 0 ] || exit 1

verilator_coverage --write "$cov/merged.dat" "$cov"/*.dat
verilator_coverage --write-info "$cov/merged.info" "$cov/merged.dat"

python3 - "$cov/merged.info" "$cov/merged.dat" "$target" dv/cov_exclusions.txt dv/cov_known_unhit.txt <<'PY'
import collections, os, re, sys
info, dat, target, excl_file, known_file = sys.argv[1], sys.argv[2], float(sys.argv[3]), sys.argv[4], sys.argv[5]
failed = False

# ============================================================================
# Lines and branches
# ============================================================================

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
if total_l == 0 or total_b == 0:
    sys.exit("coverage: no RTL line or branch in the data")
pl = 100.0 * hit_l / total_l
pb = 100.0 * hit_b / total_b
print(f"coverage: lines {pl:.1f}%, branches {pb:.1f}% (target {target:.0f}%)")
if pl < target or pb < target:
    print("coverage: line or branch target missed")
    failed = True

# ============================================================================
# Cover points
# ============================================================================

# Records are C '<key>' <count>, the key made of \x01-separated name\x02value
bins = {}
kinds = {}
for raw in open(dat, encoding="latin-1"):
    match = re.match(r"C '(.*)' (\d+)$", raw.rstrip("\n"))
    if not match:
        continue
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
    if fields.get("t") != "covergroup":
        continue
    name = fields["h"]
    bins[name] = bins.get(name, 0) + int(match.group(2))
    kinds[name] = fields.get("bin_type", "")
if not bins:
    sys.exit("coverage: no cover point in the data")

def read_list(path, what):
    global failed
    entries = {}
    for number, raw in enumerate(open(path), 1):
        raw = raw.strip()
        if not raw or raw.startswith("#"):
            continue
        parts = raw.split(None, 1)
        if len(parts) < 2:
            print(f"coverage: {path}:{number}: {what} without a reason")
            failed = True
            continue
        entries[parts[0]] = parts[1]
    for name in sorted(set(entries) - set(bins)):
        print(f"coverage: {what} {name} names no bin")
        failed = True
    return entries

# Excluded bins cannot be reached at the top level. Known unhit bins are
# wanted but no test hits them yet, so they are reported as open and listed
# in doc/known_issues.rst, as the known failing tests are.
exclusions = read_list(excl_file, "exclusion")
known = read_list(known_file, "known unhit bin")

unhit = 0
known_unhit = 0
print(f"\n{'cover point bin':56} {'count':>10}  result")
for name in sorted(bins):
    count, kind = bins[name], kinds[name]
    if kind == "ignore":
        continue
    if kind == "illegal":
        result = "ILLEGAL" if count else "ok"
        failed = failed or count > 0
    elif count and name in exclusions:
        # An exclusion says the bin cannot be reached, so a hit refutes it
        result = "HIT, BUT EXCLUDED AS UNREACHABLE"
        failed = True
    elif count and name in known:
        # A hit bin left on the list would hide the next regression
        result = "HIT, BUT LISTED AS KNOWN UNHIT"
        failed = True
    elif count:
        result = "hit"
    elif name in exclusions:
        result = "excluded: " + exclusions[name]
    elif name in known:
        result = "KNOWN UNHIT: " + known[name]
        known_unhit += 1
    else:
        result = "UNHIT"
        unhit += 1
    print(f"{name:56} {count:10}  {result}")
counted = [n for n in bins if kinds[n] not in ("ignore", "illegal")]
hit = sum(1 for n in counted if bins[n])
excluded = sum(1 for n in counted if not bins[n] and n in exclusions)
print(f"coverage: {hit} of {len(counted)} bins hit, {excluded} excluded, {known_unhit} known unhit, "
      f"{unhit} unhit and not listed")
if known_unhit:
    print(f"coverage: {known_unhit} wanted bins unhit, listed in dv/cov_known_unhit.txt")
if unhit:
    failed = True
sys.exit(1 if failed else 0)
PY
