#!/bin/sh
# Build and check both commit models. Exits non-zero when a model finds an
# error, does not finish within its limit, or a deliberately broken variant
# is not caught.
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-${MODEL_BUILD:-${TMPDIR:-/tmp}/bf_model}}
limit=${MODEL_LIMIT:-300}
threads=${MODEL_THREADS:-0}
mkdir -p "$out"
command -v rumur >/dev/null 2>&1 || { echo "FAIL rumur not found"; exit 1; }
status=0

# build NAME SOURCE [sed expressions...]
build() {
  name=$1
  src=$2
  shift 2
  cp "$src" "$out/$name.m"
  for expr in "$@"; do
    sed -i "$expr" "$out/$name.m"
  done
  rumur --quiet --threads "$threads" --deadlock-detection stuck "$out/$name.m" -o "$out/$name.c" &&
    cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
}

# check NAME SOURCE EXPECT [sed expressions...], EXPECT is pass or fail; MODEL_ONLY limits the runs to names
# that contain it
check() {
  name=$1
  case "$name" in *"${MODEL_ONLY:-}"*) ;; *) return ;; esac
  src=$2
  expect=$3
  shift 3
  if ! build "$name" "$src" "$@"; then
    echo "FAIL $name: does not build"
    status=1
    return
  fi
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  rc=$?
  states=$(grep -o '[0-9]* states, [0-9]* rules fired in [0-9]*s' "$out/$name.log" | tail -1)
  reason=$(grep -A2 'error trace for the error' "$out/$name.log" | sed -n 3p | sed 's/^[[:space:]]*//')
  if [ $rc -eq 124 ]; then
    echo "FAIL $name: not finished in ${limit}s"
    status=1
  elif [ $rc -eq 0 ] && [ "$expect" = pass ]; then
    echo "PASS $name: $states"
  elif [ $rc -eq 1 ] && [ -n "$reason" ] && [ "$expect" = fail ]; then
    echo "PASS $name: caught as expected ($reason)"
  elif [ $rc -eq 0 ]; then
    echo "FAIL $name: expected an error, none found ($states)"
    status=1
  else
    echo "FAIL $name: ${reason:-exit $rc} (log $out/$name.log)"
    status=1
  fi
}

messages=$here/commit_messages.m
pipeline=$here/commit_pipeline.m

# fault budgets of the message model, one configuration a run
faults() {
  printf 's/^  MAX_COORD_RESETS: .*/  MAX_COORD_RESETS: %s;/;' "$1"
  printf 's/^  MAX_PART_RESETS: .*/  MAX_PART_RESETS: %s;/;' "$2"
  printf 's/^  MAX_LOSSES: .*/  MAX_LOSSES: %s;/;' "$3"
  printf 's/^  MAX_DUPS: .*/  MAX_DUPS: %s;/;' "$4"
  printf 's/^  MAX_FAILS: .*/  MAX_FAILS: %s;/;' "$5"
  printf 's/^  LOSE_ANY: .*/  LOSE_ANY: %s;/;' "$6"
  printf 's/^  DUP_ANY: .*/  DUP_ANY: %s;/;' "$7"
  printf 's/^  MAX_DOWNS: .*/  MAX_DOWNS: %s;/' "${8:-0}"
}
single_status='s/^  SPLIT_STATUS: true;/  SPLIT_STATUS: false;/'
no_peer_check='s/^  PEER_INC_CHECK: true;/  PEER_INC_CHECK: false;/'
ack_wait='s/^  ACK_WAIT: false;/  ACK_WAIT: true;/'
no_lag_hold='s/^  LAG_HOLD: true;/  LAG_HOLD: false;/'
recovery_timeout='s/^  RECOVERY_TIMEOUT: false;/  RECOVERY_TIMEOUT: true;/'
down_only='s/^  ACK_WAIT_LIVE: true;/  ACK_WAIT_LIVE: false;/'
lag_focus='s/^  LAG_FOCUS: false;/  LAG_FOCUS: true;/'
old_recovery='s/^  OLD_RECOVERY: false;/  OLD_RECOVERY: true;/'
one_lag='s/^  MAX_ACK_TIMEOUTS: .*/  MAX_ACK_TIMEOUTS: 1;/'
no_finished='s/^  FINISHED_RECORD: true;/  FINISHED_RECORD: false;/'
no_refused_commit='s/^  REFUSED_COMMIT: true;/  REFUSED_COMMIT: false;/'
rewrite='s/^  REWRITE_AFTER_RESET: false;/  REWRITE_AFTER_RESET: true;/'
no_stale_commit='s/^  STALE_COMMIT: true;/  STALE_COMMIT: false;/'
held_stale_abort='s/^  STALE_ABORT: true;/  STALE_ABORT: false;/'
stale_abort_probe='s/^        assert co.resets > 0 "stale ABORT without a coordinator reset";/        error "stale ABORT delivered";/'

# coordinator resets, participant resets, losses, duplicates, failed builds, any frame lost, any frame duplicated,
# participants held down
loss_reset=$(faults 1 0 1 0 0 false true)
dup_reset=$(faults 1 0 0 1 0 true false)
part_reset=$(faults 0 1 0 0 1 true true)
loss_dup=$(faults 0 0 1 1 1 true true)
down_fail=$(faults 0 0 0 0 1 true true 1)
down_reset=$(faults 1 0 0 0 0 true true 1)
lag_live=$(faults 0 0 0 0 0 true true)
lag_reset=$(faults 1 0 0 0 0 true true)

check messages_loss_reset "$messages" pass "$loss_reset" "$recovery_timeout"
check messages_loss_reset_single_status "$messages" fail "$loss_reset" "$single_status"
check messages_loss_reset_old_recovery "$messages" fail "$loss_reset" "$recovery_timeout" "$old_recovery"
check messages_dup_reset "$messages" pass "$dup_reset"
check messages_part_reset "$messages" pass "$part_reset"
check messages_part_reset_no_peer_incarnation "$messages" fail "$part_reset" "$no_peer_check"
check messages_part_reset_rewrite "$messages" pass "$part_reset" "$rewrite"
check messages_part_reset_rewrite_no_refused_commit "$messages" fail "$part_reset" "$rewrite" "$no_refused_commit"
check messages_loss_dup "$messages" pass "$loss_dup"
check messages_down_fail "$messages" pass "$down_fail" "$ack_wait" "$down_only"
check messages_down_fail_no_lag_hold "$messages" fail "$down_fail" "$ack_wait" "$down_only" "$no_lag_hold"
check messages_down_reset "$messages" pass "$down_reset" "$ack_wait" "$down_only" "$lag_focus" "$recovery_timeout"
check messages_down_reset_rewrite "$messages" fail "$down_reset" "$ack_wait" "$down_only" "$lag_focus" "$recovery_timeout" "$rewrite"
check messages_lag_live "$messages" pass "$lag_live" "$ack_wait" "$one_lag"
check messages_lag_live_no_finished_record "$messages" fail "$lag_live" "$ack_wait" "$one_lag" "$no_finished"
check messages_lag_reset "$messages" pass "$lag_reset" "$ack_wait" "$one_lag" "$lag_focus"
check messages_lag_reset_no_stale_commit "$messages" fail "$lag_reset" "$ack_wait" "$one_lag" "$lag_focus" "$no_stale_commit"
check messages_lag_reset_stale_abort_reached "$messages" fail "$lag_reset" "$ack_wait" "$one_lag" "$lag_focus" "$stale_abort_probe"
check messages_lag_reset_held_stale_abort "$messages" pass "$lag_reset" "$ack_wait" "$one_lag" "$lag_focus" "$held_stale_abort"
check messages_lag_reset_no_finished_record "$messages" fail "$lag_reset" "$ack_wait" "$one_lag" "$lag_focus" "$no_finished"
check commit_pipeline "$pipeline" pass
check commit_pipeline_earliest_retire "$pipeline" pass 's/^  RETIRE_FROM: 2;/  RETIRE_FROM: 0;/'
check commit_pipeline_no_drain "$pipeline" fail 's/^  WAIT_FOR_DRAIN: true;/  WAIT_FOR_DRAIN: false;/'
exit $status
