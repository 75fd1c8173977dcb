#!/usr/bin/env bash
set -euo pipefail
work=${1:?usage: run.sh WORK [SEED]}
here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
python3 "$here/../../model/gctp_model.py" "$work/stim.log" "$work/out.log" \
  --mismatches "$work/mismatches.txt" --counters "$work/counters.json" \
  --cover-out "$work/cover.${2:-0}.json"
echo "TEST PASSED"
