#!/bin/bash
# Build the register table from the C header
set -euo pipefail
out="$1"
src="$(cd "$(dirname "$0")/../../.." && pwd)"
mkdir -p "$out"
echo "gen: compiling the register table from sw/pv_regs.h"
cc -std=c99 -O1 -Wall -Werror -I"$src/sw" -o "$out/regs_dump" "$src/dv/unit/ctl/regs_dump.c"
"$out/regs_dump" "$out/regs.txt"
