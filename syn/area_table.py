#!/usr/bin/env python3
# =============================================================================
# area_table.py : cells and flops per unit from a hierarchical synth_stat.txt
# =============================================================================

import re
import sys
from collections import defaultdict

HEADER = re.compile(r"^=== (\S+) ===$")
CELL = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+)$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+(\S+\$\S+|\S+)$")


def base_name(module):
    return module.split("$")[0]


def parse(path):
    cells = defaultdict(dict)
    subs = defaultdict(list)
    module = None
    in_subs = False
    with open(path) as stat:
        for line in stat:
            match = HEADER.match(line.rstrip())
            if line.startswith("===") and not match:
                # The design hierarchy summary at the end is not a module
                module = None
                continue
            if match:
                # A later report of the same module replaces an earlier one
                module = match.group(1)
                cells[module] = {}
                subs[module] = []
                in_subs = False
                continue
            if module is None:
                continue
            if re.match(r"^\s+\d+\s+-\s+submodules$", line):
                in_subs = True
                continue
            if in_subs:
                match = SUBMODULE.match(line.rstrip())
                if match:
                    subs[module].extend([match.group(2)] * int(match.group(1)))
                    continue
                in_subs = False
            match = CELL.match(line.rstrip())
            if match and match.group(2).startswith(("sg13g2_", "RM_IHPSG13_")):
                cells[module][match.group(2)] = int(match.group(1))
    return cells, subs


def totals(cells, subs, module, cache):
    if module not in cache:
        count = defaultdict(int)
        for cell, n in cells[module].items():
            if cell.startswith("RM_IHPSG13_"):
                count["macros"] += n
                continue
            count["cells"] += n
            if re.match(r"sg13g2_(dfrbp|dfrbpq|sdfbbp|dllr|dlhq|dlhr|dlhrq|dllrq)_", cell):
                count["flops"] += n
            if re.match(r"sg13g2_buf_\d+$", cell):
                count["buffers"] += n
        for sub in subs[module]:
            for key, n in totals(cells, subs, sub, cache).items():
                count[key] += n
        cache[module] = count
    return cache[module]


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: area_table.py <synth_stat.txt>")
    cells, subs = parse(sys.argv[1])
    if "nsk_top" not in subs:
        sys.exit(f"area_table: no nsk_top hierarchy in {sys.argv[1]}")

    cache = {}
    units = defaultdict(lambda: defaultdict(int))
    for sub in subs["nsk_top"]:
        unit = units[base_name(sub)]
        unit["instances"] += 1
        for key, n in totals(cells, subs, sub, cache).items():
            unit[key] += n
    glue = totals(cells, defaultdict(list), "nsk_top", {})
    units["(top level)"]["cells"] += glue["cells"]

    grand = totals(cells, subs, "nsk_top", cache)
    print(f"{'Unit':<16} {'Copies':>6} {'Cells':>9} {'No ABC buf':>10} {'Flops':>7} {'Macros':>6}")
    for name in sorted(units, key=lambda k: -units[k]["cells"]):
        u = units[name]
        print(f"{name:<16} {u['instances']:>6} {u['cells']:>9} {u['cells'] - u['buffers']:>10} "
              f"{u['flops']:>7} {u['macros']:>6}")
    print(f"{'Total':<16} {'':>6} {grand['cells']:>9} {grand['cells'] - grand['buffers']:>10} "
          f"{grand['flops']:>7} {grand['macros']:>6}")


if __name__ == "__main__":
    main()
