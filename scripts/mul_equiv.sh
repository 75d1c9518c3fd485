#!/usr/bin/env bash
# =============================================================================
# mul_equiv.sh  Equivalence of aq_mul against an earlier revision
# =============================================================================
#
# Usage: scripts/mul_equiv.sh REVISION OUT_DIR [SETS_FILE]
# Proves rtl/common/aq_mul.sv sequentially equivalent to the file of REVISION
# for every parameter set that aq_top instantiates in the nb and wb builds, or
# for the sets of SETS_FILE (A_W B_W TERMS NEGATE DROP_W OUT_W a line).

set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 REVISION OUT_DIR [SETS_FILE]" >&2
  exit 2
fi

revision=$1
out=$2
sets_file=${3:-}
mkdir -p "$out"
export TMPDIR=/tmp

gold=$out/aq_mul_gold.sv
gate=$out/aq_mul_gate.sv
git show "$revision:rtl/common/aq_mul.sv" > "$gold"
cp rtl/common/aq_mul.sv "$gate"

# -----------------------------------------------------------------------------
# Parameter sets
# -----------------------------------------------------------------------------
# The builds are elaborated with aq_mul as a black box, so that its instances
# keep their parameters
sets=$out/sets.txt
if [ -n "$sets_file" ]; then
  cp "$sets_file" "$sets"
else
  : > "$sets.all"
  for build in nb wb; do
    yosys -q -l "$out/instances_$build.log" -p "
      read_slang -f rtl/aq_$build.f --top aq_top --blackboxed-module aq_mul;
      dump t:aq_mul" > /dev/null
    awk '
      /^  cell \\aq_mul / { inside = 1; delete value; next }
      inside && /^    parameter / { name = substr($2, 2); value[name] = $3; next }
      inside && /^  end/ {
        negate = value["NEGATE"]
        sub(/'\''/, "'\''b", negate)
        print value["A_W"], value["B_W"], value["TERMS"], negate, value["DROP_W"], value["OUT_W"]
        inside = 0
      }
    ' "$out/instances_$build.log" >> "$sets.all"
  done
  sort -u "$sets.all" > "$sets"
fi

count=$(grep -c . "$sets" || true)
if [ "$count" -eq 0 ]; then
  echo "mul_equiv: no parameter sets found"
  exit 1
fi

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# The registers keep their names, so equiv_make pairs them, and every output
# and register input is proven from the paired registers and inputs
passed=0
failed=0
while read -r a_w b_w terms negate drop_w out_w; do
  [ -n "$a_w" ] || continue
  name="A${a_w}_B${b_w}_T${terms}_N${negate//\'/}_D${drop_w}_O${out_w}"
  params="-G A_W=$a_w -G B_W=$b_w -G TERMS=$terms -G NEGATE=$negate"
  params="$params -G DROP_W=$drop_w -G OUT_W=$out_w"
  status=0
  yosys -q -l "$out/$name.log" -p "
    read_slang $gold --top aq_mul $params;
    rename aq_mul gold;
    design -stash gold_design;
    read_slang $gate --top aq_mul $params;
    rename aq_mul gate;
    design -stash gate_design;
    design -copy-from gold_design -as gold gold;
    design -copy-from gate_design -as gate gate;
    proc;
    opt_clean;
    equiv_make gold gate equiv;
    hierarchy -top equiv;
    techmap;
    opt_expr -fine;
    opt_clean;
    equiv_simple -seq 2;
    equiv_induct -seq 2;
    equiv_status -assert" > /dev/null 2>&1 || status=$?
  result=$(grep -E "Of those cells" "$out/$name.log" | tail -1 | sed 's/^ *//')
  if [ "$status" -eq 0 ] && grep -q "Equivalence successfully proven" "$out/$name.log"; then
    passed=$((passed + 1))
    echo "PASS $name: $result"
  else
    failed=$((failed + 1))
    echo "FAIL $name: ${result:-no result}, see $out/$name.log"
  fi
done < "$sets"

echo "mul_equiv: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
