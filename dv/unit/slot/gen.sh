#!/bin/sh
# Write the coder costs and escape decisions into the build folder
set -e
echo "gen.sh: writing the escape vectors"
python3 "$(dirname "$0")/escape_model.py" "$1"
