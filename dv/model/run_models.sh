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

# ---------------------------------------------------------------------------
# Build and run one model, expecting a clean pass or a given error
# ---------------------------------------------------------------------------

check() {
  local name="$1"
  local source="$2"
  local expect="$3"
  local log="$out/$name.log"

  rumur --deadlock-detection off --quiet --output "$out/$name.c" "$source"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  timeout "$limit" "$out/$name" >"$log" 2>&1 || true

  local states
  states="$(grep -Eo '[0-9]+ states' "$log" | tail -1 || true)"
  if [ "$expect" = "pass" ]; then
    if grep -q 'No error found' "$log"; then
      printf '%-32s PASS  %s\n' "$name" "$states"
      return
    fi
  elif grep -qF "$expect" "$log"; then
    printf '%-32s PASS  %s, found "%s"\n' "$name" "$states" "$expect"
    return
  fi
  printf '%-32s FAIL  see %s\n' "$name" "$log"
  failures=$((failures + 1))
}

# Turn one design switch of a model off
variant() {
  local source="$1"
  local switch="$2"
  local target="$out/$(basename "$source" .m)_no_$switch.m"
  sed "s/^\(  $switch *: *\)true;/\1false;/" "$source" >"$target"
  grep -q "^  $switch *: *false;" "$target"
  echo "$target"
}

# ---------------------------------------------------------------------------
# Models as designed
# ---------------------------------------------------------------------------

msg="$root/dv/model/update_msg.m"
pipe="$root/dv/model/update_pipe.m"

check update_msg  "$msg"  pass
check update_pipe "$pipe" pass

# ---------------------------------------------------------------------------
# Each switch turned off must bring its hazard back
# ---------------------------------------------------------------------------

check pipe_no_move_one_slot    "$(variant "$pipe" MOVE_ONE_SLOT)"    "moved entry not found exactly once"
check pipe_no_wb_dirty_check   "$(variant "$pipe" WB_DIRTY_CHECK)"   "scrub write-back undoes a newer write"
check pipe_no_one_read         "$(variant "$pipe" ONE_READ)"         "two read returns in one cycle"
check pipe_no_head_first       "$(variant "$pipe" HEAD_FIRST)"       "violated"
check pipe_no_grant_cycle_bind "$(variant "$pipe" GRANT_CYCLE_BIND)" "error"
check pipe_no_drain_guard      "$(variant "$pipe" DRAIN_GUARD)"      pass
check pipe_early_reuse         "$(variant "$pipe" REUSE_AFTER_NEXT_COMMIT)" pass

check msg_no_one_read          "$(variant "$msg" ONE_READ)"          "error"
check msg_no_wb_dirty_check    "$(variant "$msg" WB_DIRTY_CHECK)"    "scrub write-back undoes a newer write"
check msg_no_move_one_slot     "$(variant "$msg" MOVE_ONE_SLOT)"     "moved entry not found exactly once"

if [ "$failures" -ne 0 ]; then
  echo "$failures model check(s) failed"
  exit 1
fi
echo "all model checks passed"
