#!/usr/bin/env bash
# Classify one simulation log
set -euo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 LOG EXIT_STATUS" >&2
  exit 2
fi
log=$1
status=$2

# Print pass, fail, build-error or timeout
if [ ! -s "$log" ]; then
  echo build-error
elif grep -q '^sim\.sh: .* timed out after' "$log"; then
  echo timeout
elif grep -qE '^[^ :]+:[0-9]+: error: ' "$log"; then
  echo build-error
elif [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
  echo pass
else
  echo fail
fi
