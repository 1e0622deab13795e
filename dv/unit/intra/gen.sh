#!/bin/sh
# Write the S3 vectors into the build folder
set -e
echo "gen.sh: running the S3 reference model"
python3 "$(dirname "$0")/intra_model.py" "$1"
