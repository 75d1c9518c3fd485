#!/usr/bin/env bash
# =============================================================================
# formal.sh  Run every SymbiYosys proof in dv/formal
# =============================================================================
# Usage: scripts/formal.sh [output folder]   (default $AQ_BUILD/formal or build/formal)
# FORMAL_TIMEOUT sets the wall-clock limit of each proof folder in seconds.

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-${AQ_BUILD:-build}/formal}
limit=${FORMAL_TIMEOUT:-1800}
export FORMAL_JOBS=${FORMAL_JOBS:-2}

cd "$root"
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Value of an option in a task's resolved configuration
option() {
  awk -v key="$2" '$1 == key { print $2; exit }' "$1"
}

# -----------------------------------------------------------------------------
# Proof folders
# -----------------------------------------------------------------------------
scripts=(dv/formal/*/run_formal.sh)
if [ ! -f "${scripts[0]}" ]; then
  echo "formal: FAIL, no dv/formal/*/run_formal.sh found"
  exit 1
fi

failed=0
passed=0
started=$SECONDS

for script in "${scripts[@]}"; do
  folder=$(dirname "$script")
  unit=$(basename "$folder")
  target="$out/$unit"
  rm -rf "$target"
  mkdir -p "$target"

  # Run
  unit_started=$SECONDS
  timeout --kill-after=30 "$limit" bash "$script" "$target" > "$target.log" 2>&1
  code=$?
  seconds=$((SECONDS - unit_started))
  if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
    echo "formal $unit: TIMEOUT after $limit s, see $target.log"
    failed=1
  elif [ "$code" -ne 0 ]; then
    echo "formal $unit: $script exited with $code after $seconds s, see $target.log"
    failed=1
  fi

  # Task results, read from each task's own status file and not from the script's summary
  sby_files=("$folder"/*.sby)
  if [ ! -f "${sby_files[0]}" ]; then
    echo "formal $unit: no .sby file"
    failed=1
    continue
  fi
  for sby_file in "${sby_files[@]}"; do
    name=$(basename "$sby_file" .sby)
    tasks=$(cd "$folder" && sby --dumptasks "$name.sby" 2> /dev/null)
    if [ -z "$tasks" ]; then
      tasks="-"
    fi
    for task in $tasks; do
      if [ "$task" = "-" ]; then
        task_dir="$target/$name"
        label="$name"
      else
        task_dir="$target/${name}_$task"
        label="$name $task"
      fi
      result=MISSING
      mode="-"
      depth="-"
      if [ -f "$task_dir/status" ]; then
        read -r result _ < "$task_dir/status"
        result=${result:-MISSING}
      fi
      if [ -f "$task_dir/config.sby" ]; then
        mode=$(option "$task_dir/config.sby" mode)
        depth=$(option "$task_dir/config.sby" depth)
      fi
      printf 'formal %-10s %-32s %-6s depth %-4s %s\n' "$unit" "$label" "${mode:--}" \
        "${depth:--}" "$result"
      if [ "$result" = "PASS" ]; then
        passed=$((passed + 1))
      else
        failed=1
      fi
    done
  done
  echo "formal $unit: $seconds s"
done

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
echo "FIGURE: formal $passed tasks passed in $((SECONDS - started)) s"
if [ "$failed" -ne 0 ]; then
  echo "formal: FAIL"
  exit 1
fi
echo "formal: PASS"
