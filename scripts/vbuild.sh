#!/usr/bin/env bash
# =============================================================================
# vbuild.sh  Verilator simulation build
# =============================================================================
#
# Usage: scripts/vbuild.sh TOP FILELIST BUILD_DIR [verilator options ...]
# Extra options (-DNAME=VALUE, -GNAME=VALUE, ...) go straight to Verilator.
# The binary is BUILD_DIR/V<TOP>. VBUILD_JOBS sets the compile jobs (2).

set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 TOP FILELIST BUILD_DIR [verilator options ...]" >&2
  exit 2
fi

top=$1
filelist=$2
build_dir=$3
shift 3
jobs=${VBUILD_JOBS:-2}

mkdir -p "$build_dir"

# Assertions on, X values randomized at run time (+verilator+rand+reset+2)
verilator --binary --timing \
  --top-module "$top" \
  -f "$filelist" \
  --Mdir "$build_dir" \
  -o "V$top" \
  -O2 -CFLAGS -O2 \
  --assert \
  --x-assign unique --x-initial unique \
  --timescale 1ps/1ps \
  -j "$jobs" --build-jobs "$jobs" \
  "$@"
