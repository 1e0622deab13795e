#!/bin/sh
# Write the rate-control vectors into the build folder
set -e
echo "gen.sh: writing the rate-control vectors"
python3 "$(dirname "$0")/rc_vectors.py" "$1"
