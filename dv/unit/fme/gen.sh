#!/bin/sh
# Generate pictures, macroblock sequences and expected decisions for the pv_fme testbench
set -e
mkdir -p "$1"
exec python3 "$(dirname "$0")/fme_cases.py" "$1"
