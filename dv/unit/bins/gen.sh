#!/bin/sh
# Macroblocks as S3 chooses them and the model's bins of each
set -e
echo "gen.sh: writing the bin counter vectors from the reference model"
python3 "$(dirname "$0")/bins_model.py" --seed 3 --out "$1"
