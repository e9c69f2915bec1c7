#!/usr/bin/env bash
# Fails if gatesyn passed over a constraint (SDC-002) in the log given. The
# one warning taken is that -reference_pin is read as the clock at the pin,
# which is exact under the ideal clocks of synthesis.
#   sdc_check.sh LOG
set -euo pipefail

log=$1
[ -f "$log" ] || { echo "sdc_check: missing $log" >&2; exit 1; }
dropped=$(grep 'SDC-002' "$log" | grep -v -e '-reference_pin is read as the clock at that pin' || true)
if [ -n "$dropped" ]; then
  echo "$dropped" >&2
  exit 1
fi
