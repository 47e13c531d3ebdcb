#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : run every SymbiYosys proof and report each
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")"

BUILD=../../build/formal
LIMIT=${FORMAL_TIME_LIMIT:-300}

# ---------------------------------------------------------------------------
# Proofs, as <sby file> <task>
# ---------------------------------------------------------------------------

PROOFS=(
  "order.sby prove"
  "order.sby cover"
  "version.sby prove"
  "version.sby cover"
  "bank.sby prove"
  "bank.sby cover_short"
  "bank.sby cover_long"
)

mkdir -p "$BUILD"
passed=0
failed=0

for proof in "${PROOFS[@]}"; do
  read -r file task <<<"$proof"
  name="${file%.sby}_${task}"
  start=$(date +%s)
  timeout "$LIMIT" sby -f -d "$BUILD/$name" "$file" "$task" >"$BUILD/$name.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))

  # only a PASS status counts, so a time-out or an unknown result fails
  if [ "$code" -eq 0 ] && grep -q "DONE (PASS" "$BUILD/$name.log"; then
    echo "PASS $name (${seconds} s)"
    passed=$((passed + 1))
  else
    echo "FAIL $name (${seconds} s, see build/formal/$name.log)"
    failed=$((failed + 1))
  fi
done

echo "${passed} passed, ${failed} failed"
[ "$failed" -eq 0 ]
