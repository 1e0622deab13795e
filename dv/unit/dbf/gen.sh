#!/bin/bash
# Write deblocking vectors from the reference model
set -euo pipefail
out="$1"
mkdir -p "$out"
echo "gen: deblocking model into $out"
python3 "$(dirname "$0")/dbf_model.py" "$out"
