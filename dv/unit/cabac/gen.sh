#!/bin/bash
# Token streams and expected NAL units for the CABAC coder testbench
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
out="$1"
mkdir -p "$out"
echo "gen: writing token streams and expected NAL units to $out"
python3 "$here/cabac_stim.py" --out "$out"
