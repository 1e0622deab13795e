#!/bin/sh
# Generate pictures, cases and expected results for the pv_ime testbench
set -e
mkdir -p "$1"
exec python3 "$(dirname "$0")/ime_model.py" "$1"
