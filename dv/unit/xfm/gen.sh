#!/bin/sh
# Write the xfm test vectors into the build folder
set -e
echo "gen.sh: writing the transform vectors from the reference model"
python3 "$(dirname "$0")/xfm_model.py" "$1"
