#!/usr/bin/env bash
# =============================================================================
# check_header.sh : header is current and compiles cleanly
# =============================================================================
set -euo pipefail
out=${BUILD_DIR:-build}/sw
mkdir -p "$out"
python3 scripts/gen_regs_header.py "$out/nsk_regs.h"
diff -u sw/nsk_regs.h "$out/nsk_regs.h"
gcc -Wall -Wextra -Werror -std=c99 -Isw -c sw/test_regs_header.c -o "$out/test_regs_header.o"
echo "PASS header"
