#!/usr/bin/env bash
# =============================================================================
# elab.sh  Yosys elaboration checks
# =============================================================================
#
# Usage: scripts/elab.sh FILELIST TOP LOG [NAME=VALUE ...]
# Fails on a latch, an asynchronous reset or load, a combinational loop, and
# an undriven or multiply driven net.

set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 FILELIST TOP LOG [NAME=VALUE ...]" >&2
  exit 2
fi

filelist=$1
top=$2
log=$3
shift 3
params=()
for param in "$@"; do
  params+=(-G "$param")
done
rtlil=${log%.log}.il
mkdir -p "$(dirname "$log")"

# abc hangs with a long TMPDIR
export TMPDIR=/tmp

status=0
yosys -q -l "$log" -p "
  read_slang -f $filelist --top $top ${params[*]};
  hierarchy -check -top $top;
  proc;
  write_rtlil $rtlil;
  flatten;
  opt_clean;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  select -assert-none t:\$adff t:\$adffe t:\$aldff t:\$aldffe t:\$dffsr t:\$dffsre;
  check -assert;
  scc -select;
  select -assert-none %;
  select -clear;
  stat" >/dev/null || status=$?

if [ "$status" -ne 0 ]; then
  echo "elab $top: yosys failed, see $log"
  grep -E 'ERROR|Warning' "$log" | head -20
  exit 1
fi

# read_slang drives a variable, or bits of one, that nothing assigns from an
# x constant, which check does not report
undriven=$(awk '
  /^module /   { module = $2 }
  /^  cell /   { type = $2; from_x = 0 }
  type == "$buf" && /^    connect \\A / && /[0-9]+'\''[01xz-]*x/ { from_x = 1 }
  type == "$buf" && /^    connect \\Y / && from_x { print module ": " substr($0, index($0, "\\Y") + 3) }
  /^  end/     { type = "" }
' "$rtlil")
if [ -n "$undriven" ]; then
  echo "elab $top: undriven nets"
  echo "$undriven" | head -20
  exit 1
fi

cells=$(grep -E '^ +[0-9]+ +cells$' "$log" | tail -1 | awk '{ print $1 }')
echo "elab $top ${*:-}: clean, $cells cells"
