#!/bin/bash
# Macroblock records, coefficients and expected NAL bits for the syntax testbench
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
echo "gen: writing stimulus and expected bits to $1"
mkdir -p "$1"
python3 "$here/syn_model.py" --seed 5 --out "$1"
python3 "$here/syn_model.py" --seed 5 --out "$1/main" --main
python3 "$here/syn_model.py" --seed 9 --out "$1/high" --high
