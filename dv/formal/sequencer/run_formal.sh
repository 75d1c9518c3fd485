#!/usr/bin/env bash
# =============================================================================
# run_formal.sh  Job order and completion proofs of the sequencer
# =============================================================================
# Usage: run_formal.sh [output folder]   (default build/formal/sequencer)
# Exits non-zero unless every task reports PASS.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${1:-$root/build/formal/sequencer}
jobs=${FORMAL_JOBS:-2}

for tool in sby yosys bitwuzla yices-smt2; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found"
    exit 1
  fi
done

mkdir -p "$out"
out=$(cd "$out" && pwd)
cd "$here"

tasks=$(sby --dumptasks aq_seq_job.sby)
if [ -z "$tasks" ]; then
  echo "FAIL: no tasks in aq_seq_job.sby"
  exit 1
fi

# Tasks
sby -f aq_seq_job.sby -j "$jobs" --prefix "$out/aq_seq_job" > "$out/sby.log" 2>&1
sby_code=$?

# Results
failed=0
for task in $tasks; do
  status_file="$out/aq_seq_job_$task/status"
  if [ -f "$status_file" ]; then
    read -r result _ < "$status_file"
  else
    result="MISSING"
  fi
  printf '%-8s %s\n' "$task" "$result"
  if [ "$result" != "PASS" ]; then
    failed=1
  fi
done

if [ "$sby_code" -ne 0 ] || [ "$failed" -ne 0 ]; then
  echo "formal sequencer: FAIL (sby exit $sby_code, log $out/sby.log)"
  exit 1
fi
echo "formal sequencer: PASS"
