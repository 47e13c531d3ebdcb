#!/usr/bin/env bash
# =============================================================================
# run_models.sh : check the update Murphi models with Rumur
# =============================================================================

set -euo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
out="${MODEL_BUILD:-$root/build/model}"
limit="${MODEL_TIMEOUT:-900}"
mkdir -p "$out"

if ! command -v rumur >/dev/null 2>&1; then
  echo "rumur not found (Debian package rumur)" >&2
  exit 2
fi

failures=0

# Print one failed check and count it
fail() {
  printf '%-32s FAIL  %s\n' "$1" "$2"
  failures=$((failures + 1))
}

# ---------------------------------------------------------------------------
# Build and run one model
# ---------------------------------------------------------------------------

# The third argument is "pass" or the report line of the property that must
# fail, as Rumur prints it with leading blanks and the assertion location
# removed. A fourth argument names a cover that must be hit.
check() {
  local name="$1"
  local source="$2"
  local expect="$3"
  local cover="${4:-}"
  local log="$out/$name.log"
  local reported
  local states
  local note

  if ! rumur --deadlock-detection off --quiet --output "$out/$name.c" "$source" >"$log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >>"$log" 2>&1; then
    fail "$name" "build failed, see $log"
    return
  fi
  timeout "$limit" "$out/$name" >"$log" 2>&1 || true

  reported="$(sed -e 's/^[[:space:]]*//' -e 's/^Assertion failed: [^ ]*: /Assertion failed: /' "$log")"
  states="$(grep -Eo '[0-9]+ states' "$log" | tail -1 || true)"

  if [ "$expect" = "pass" ]; then
    if ! grep -qxF 'No error found.' <<<"$reported" || grep -qE '^[0-9]+ error\(s\) found\.$' <<<"$reported"; then
      fail "$name" "no clean pass, see $log"
      return
    fi
    note="no error"
  else
    if grep -qF 'No error found' <<<"$reported" || ! grep -qxF -- "$expect" <<<"$reported"; then
      fail "$name" "expected \"$expect\", see $log"
      return
    fi
    note="found: $expect"
  fi

  if [ -n "$cover" ]; then
    if ! grep -qE "^cover \"$cover\" hit [1-9][0-9]* times\$" <<<"$reported"; then
      fail "$name" "cover \"$cover\" not hit, see $log"
      return
    fi
    note="$note, cover hit: $cover"
  fi
  printf '%-32s PASS  %s, %s\n' "$name" "$states" "$note"
}

# Turn one design switch of a model off, drop one invariant or append extra
# properties, and check
check_off() {
  local name="$1"
  local source="$2"
  local switch="$3"
  local expect="$4"
  local cover="${5:-}"
  local extra="${6:-}"
  local drop="${7:-}"
  local target="$out/${name}.m"

  sed "s/^\(  $switch *: *\)true;/\1false;/" "$source" >"$target"
  if ! grep -q "^  $switch *: *false;" "$target"; then
    fail "$name" "switch $switch not found in $source"
    return
  fi
  if [ -n "$drop" ]; then
    if grep -q "^invariant \"$drop\"" "$target"; then
      sed -i "/^invariant \"$drop\"/,/^  end;/d" "$target"
    else
      fail "$name" "invariant \"$drop\" not found in $source"
      return
    fi
    if grep -qF "\"$drop\"" "$target"; then
      fail "$name" "invariant \"$drop\" not dropped"
      return
    fi
  fi
  if [ -n "$extra" ]; then
    printf '\n%s\n' "$extra" >>"$target"
  fi
  check "$name" "$target" "$expect" "$cover"
}

# ---------------------------------------------------------------------------
# Models as designed
# ---------------------------------------------------------------------------

msg="$root/dv/model/update_msg.m"
pipe="$root/dv/model/update_pipe.m"

check update_msg  "$msg"  pass
check update_pipe "$pipe" pass "commit meets a pending drain"

# ---------------------------------------------------------------------------
# Each switch turned off must bring its hazard back
# ---------------------------------------------------------------------------

check_off pipe_no_move_one_slot    "$pipe" MOVE_ONE_SLOT \
  "Assertion failed: moved entry not found exactly once"
check_off pipe_no_wb_dirty_check   "$pipe" WB_DIRTY_CHECK \
  "Assertion failed: scrub write-back undoes a newer write"
check_off pipe_no_one_read         "$pipe" ONE_READ \
  "Assertion failed: two read returns in one cycle"
check_off pipe_no_head_first       "$pipe" HEAD_FIRST \
  'liveness property "every command completes" violated:'
check_off pipe_no_grant_cycle_bind "$pipe" GRANT_CYCLE_BIND \
  "Assertion failed: header reads another generation"
check_off pipe_no_drain_guard      "$pipe" DRAIN_GUARD \
  'invariant "no older header after the drain" failed'

check_off msg_no_one_read          "$msg"  ONE_READ \
  "read return collides with another"
check_off msg_no_wb_dirty_check    "$msg"  WB_DIRTY_CHECK \
  "Assertion failed: scrub write-back undoes a newer write"
check_off msg_no_move_one_slot     "$msg"  MOVE_ONE_SLOT \
  "Assertion failed: moved entry not found exactly once"

# ---------------------------------------------------------------------------
# Writes after a commit need no drain, so these copies are expected to pass
# ---------------------------------------------------------------------------

# Without the drain wait only the drain-end invariant fails. The copy without
# it shows that lookups still never mix versions.
check_off pipe_no_drain_guard_lookups "$pipe" DRAIN_GUARD pass \
  "commit meets a pending drain" "" "no older header after the drain"

# The cover shows that a reused word is rewritten while a header that read it
# is still in flight, so the clean pass is not for want of the case.
reuse_cover="copy-on-write word rewritten under a header that read it"
check_off pipe_reuse_at_commit_passes "$pipe" REUSE_AFTER_NEXT_COMMIT pass "$reuse_cover" \
"cover \"$reuse_cover\"
  exists i : stage_t do
    i > bank_stage(B_COW) & pipe[i].kind = S_HDR &
    mem[B_COW][pipe[i].va.a].b != pipe[i].va.b
  end;"

if [ "$failures" -ne 0 ]; then
  echo "$failures model check(s) failed"
  exit 1
fi
echo "all model checks passed"
