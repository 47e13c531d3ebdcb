#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines across the units and pick their faults
# =============================================================================
# Usage: dv/mutants/draw.sh COUNT SEED-NAME
# Prints rows of file, line, kind, old text, new text and the test that
# must catch the fault. Lines are drawn with
# shuf from a fixed random source, half of them from control logic.
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:-30}
seed=${2:-bilgewater-mutants}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
head -c 1048576 < <(yes "$seed") > "$work/random"

grep -E '^rtl/(hdr_parse|key_build|lpm|em|acl_walk|acl_bucket|resolve|ecmp|update|ecc|csr_stats|top)/' rtl/bw_top.f \
  > "$work/files"
python3 dv/mutants/operator.py --candidates $(cat "$work/files") > "$work/all"

awk -F'\t' '$3 == "control"' "$work/all" > "$work/control"
awk -F'\t' '$3 == "data"' "$work/all" > "$work/data"

half=$((count / 2))
{
  shuf -n "$half" --random-source="$work/random" "$work/control"
  shuf -n "$((count - half))" --random-source="$work/random" "$work/data"
} | while IFS=$'\t' read -r file line kind old new; do
  test=$(awk -v f="$file" '!/^#/ && index(f, $1) == 1 { print $2; exit }' dv/mutants/tests.map)
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$file" "$line" "$kind" "$old" "$new" "$test"
done
