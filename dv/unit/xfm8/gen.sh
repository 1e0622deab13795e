#!/bin/sh
# Write the 8x8 engine vectors into the build folder
set -e
echo "gen.sh: writing the 8x8 block vectors"
python3 "$(dirname "$0")/xfm8_vectors.py" "$1"
