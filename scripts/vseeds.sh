#!/usr/bin/env bash
# =============================================================================
# vseeds.sh  Run a Verilator binary on several seeds
# =============================================================================
#
# Usage: scripts/vseeds.sh BINARY "SEED ..." [plusargs ...]
# Each run gets random initial state from its seed (+verilator+seed) and the
# seed itself as +seed=N. Runs after the first add +no_figures, so figures
# are reported once.

set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 BINARY \"SEED ...\" [plusargs ...]" >&2
  exit 2
fi

binary=$1
seeds=$2
shift 2

first=1
for seed in $seeds; do
  extra=()
  [ "$first" -eq 1 ] || extra=(+no_figures)
  echo "run $(basename "$binary") seed $seed"
  "$binary" +verilator+rand+reset+2 "+verilator+seed+$seed" "+seed=$seed" "${extra[@]}" "$@"
  first=0
done
