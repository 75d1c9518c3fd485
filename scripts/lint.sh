#!/usr/bin/env bash
# =============================================================================
# lint.sh  Verilator and slang lint of one top
# =============================================================================
#
# Usage: scripts/lint.sh FILELIST CHECKERS TOP [NAME=VALUE ...]
# Lints the file list alone, as shipped, then with the checker list added.

set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 FILELIST CHECKERS TOP [NAME=VALUE ...]" >&2
  exit 2
fi

filelist=$1
checker_list=$2
top=$3
shift 3
verilator_params=()
slang_params=()
for param in "$@"; do
  verilator_params+=("-G$param")
  slang_params+=(-G "$param")
done

for checkers in "" "$checker_list"; do
  extra=()
  label="lint $top ${*:-}"
  if [ -n "$checkers" ]; then
    extra=(-f "$checkers")
    label="$label with checkers"
  fi
  echo "$label"
  verilator --lint-only --quiet -Wall --timing rtl/lint/aq_lint.vlt \
    -f "$filelist" "${extra[@]}" --top-module "$top" "${verilator_params[@]}"
  slang -f rtl/lint/aq_slang.f -q \
    -f "$filelist" "${extra[@]}" --top "$top" "${slang_params[@]}"
done
