#!/usr/bin/env bash
# The mutant line draw: one shuf of every candidate line with a fixed random source, then the first
# lines in that order up to each unit's quota (2 control + 2 datapath, trl_fmt 1 + 1: 15 + 15).
set -euo pipefail
rtl_dir=${1:-rtl}
seed_text=${SEED_TEXT:-trelleborg-ae mutants 2026-12-19}
here=$(dirname "$0")
python3 "$here/candidates.py" "$rtl_dir" |
  shuf --random-source=<(yes "$seed_text") |
  awk -F'\t' '{ quota = ($1 == "trl_fmt") ? 1 : 2; key = $1 "/" $2
                if (taken[key] < quota) { taken[key]++; print } }'
