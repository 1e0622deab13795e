#!/bin/sh
# Write the S3 vectors into the build folder
set -e
echo "gen.sh: writing the S3 vectors from the reference model"
python3 "$(dirname "$0")/intra_model.py" "$1"
