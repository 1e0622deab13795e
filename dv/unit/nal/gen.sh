#!/bin/bash
# Token streams and expected NAL units for the NAL packer testbench
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
out="$1"
mkdir -p "$out"
echo "gen: writing token stream and expected NAL units to $out"
python3 "$here/nal_model.py" --seed 11 --out "$out"
