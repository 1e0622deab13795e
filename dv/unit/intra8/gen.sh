#!/bin/sh
# Write the Intra 8x8 vectors into the build folder
set -e
echo "gen.sh: writing the Intra 8x8 vectors"
python3 "$(dirname "$0")/i8_model.py" "$1"
