#!/bin/bash
# Plant one fault at a time in a copy of the commit unit and check that the named assertion or
# testbench check fails. The faults are deliberate test bugs, never switches in the design.
# plant.sh [BUILD_DIR]; exits 1 when a check stays silent or a copy does not build.
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-${TMPDIR:-/tmp}/bf_tpc_plant}
status=0

# NAME ASSERTION DEFINES FILE OLD NEW [OLD NEW]...
plant() {
  local name=$1 assertion=$2 defines=$3 file=$4
  shift 4
  local dir=$out/$name
  rm -rf "$dir"
  mkdir -p "$dir/rtl" "$dir/dv/unit/tpc"
  cp "$root"/rtl/bf_pkg.sv "$root"/rtl/bf_tpc*.sv "$dir/rtl/"
  cp "$root"/dv/unit/tpc/files.f "$root"/dv/unit/tpc/tb_tpc.sv "$dir/dv/unit/tpc/"
  if ! python3 - "$dir/$file" "$@" <<'EOF'
import sys
path = sys.argv[1]
text = open(path).read()
pairs = sys.argv[2:]
for old, new in zip(pairs[0::2], pairs[1::2]):
    if text.count(old) != 1:
        sys.exit(1)
    text = text.replace(old, new)
open(path, "w").write(text)
EOF
  then
    echo "FAIL $name: fault site not found in $file"
    status=1
    return
  fi
  local args=(-D BF_REDUCED)
  for d in $defines; do args+=(-D "$d"); done
  (cd "$dir" && "$root"/tools/sim.sh -t tb_tpc -s 1 -r bf_tpc "${args[@]}" -f dv/unit/tpc/files.f dv/unit/tpc/tb_tpc.sv) > "$dir/sim.log" 2>&1
  if grep -q "$assertion" "$dir/sim.log"; then
    echo "PASS $name: $assertion fails"
  elif grep -q "RESULT: PASS" "$dir/sim.log"; then
    echo "FAIL $name: $assertion silent and the test passes"
    status=1
  else
    echo "FAIL $name: $assertion silent (log $dir/sim.log)"
    status=1
  fi
}

plant abort_not_held a_decide_when_open "" rtl/bf_tpc_part.sv \
  "if (abort_now || deferred_hit) begin" "if (abort_now || abort_defer || deferred_hit) begin"
plant epoch_on_abort a_epoch_follows_flip "" rtl/bf_tpc_part.sv \
  "        event_abort <= 1'b1;" "        event_abort <= 1'b1;
        epoch_q <= !epoch_q;"
plant flip_unarmed a_flip_on_commit "" rtl/bf_tpc_part.sv \
  "assign key_epoch = epoch_q ^ flip;" "assign key_epoch = epoch_q ^ (act_q && time_reached);"
plant tx_valid_dropped a_tx_hold "" rtl/bf_tpc_link.sv \
  "else if (tx_ready) tx_valid <= 1'b0;" "else tx_valid <= 1'b0;"
plant rx_too_close a_rx_no_drop "" dv/unit/tpc/tb_tpc.sv \
  "localparam int GAP = 6;" "localparam int GAP = 2;"
plant rx_before_ready a_rx_when_ready "" dv/unit/tpc/tb_tpc.sv \
  "if (direct_frame[c].size() > 0 && busy_until[c] <= cycle && rx_ready[c]) begin" \
  "if (direct_frame[c].size() > 0 && busy_until[c] <= cycle && rst_n[c]) begin"
plant early_decision a_decision_after_votes "" rtl/bf_tpc_coord.sv \
  "if (all_voted || vote_expired) begin" "if (all_voted || vote_expired || yes_q != '0) begin"
plant commit_without_votes a_commit_after_votes "" rtl/bf_tpc_coord.sv \
  "state_q <= all_yes ? C_TIME : C_DECIDE;" "state_q <= C_TIME;"
plant send_to_unacked a_no_send_to_unacked "" rtl/bf_tpc_coord.sv \
  "send_mask <= cfg_mask & ~own_bit & ~unacked_q;" "send_mask <= cfg_mask & ~own_bit;"
plant unacked_kept a_unacked_outstanding "" rtl/bf_tpc_coord.sv \
  "unacked_q <= unacked_q & link_pending;" "unacked_q <= unacked_q;"
plant abort_not_held_minimal a_decide_when_open BF_MINIMAL rtl/bf_tpc_part.sv \
  "if (abort_now || deferred_hit) begin" "if (abort_now || abort_defer || deferred_hit) begin"
plant vote_on_decided a_no_vote_on_decided "" rtl/bf_tpc_part.sv \
  "!settle && !shown_decided &&" "!settle &&"
plant vote_with_decision a_no_vote_with_decision "" rtl/bf_tpc_part.sv \
  "!settle && !shown_decided &&" "!settle &&"
plant prepare_erased_at_flip a_prepare_opens "" rtl/bf_tpc_part.sv \
  "        reply_kind <= FRM_STATUS;
      end" "        reply_kind <= FRM_STATUS;
      end
      if (flip && ask_batch_q == last_batch_q) ask_q <= 1'b0;"
plant prepare_erased_at_flip_minimal a_prepare_opens BF_MINIMAL rtl/bf_tpc_part.sv \
  "        reply_kind <= FRM_STATUS;
      end" "        reply_kind <= FRM_STATUS;
      end
      if (flip && ask_batch_q == last_batch_q) ask_q <= 1'b0;"
plant commit_copy_taken a_one_decision "" rtl/bf_tpc_part.sv \
  "build_batch == msg_batch && !act_q && !passed;" "build_batch == msg_batch && !act_q;"
plant prepare_open_behind_held_abort a_no_vote_on_asked_decided "" rtl/bf_tpc_part.sv \
  "(commit_new || abort_now || abort_defer) && ask_batch_q == msg_batch" "(commit_new || abort_now) && ask_batch_q == msg_batch"

# the earlier rules: recovery decides at its timeout, no settling from the finished record, no
# catch-up for a card that leaves the lag, and an activation one cycle early
plant recovery_decides_at_timeout "ABORT sent while card 1 was silent" "" rtl/bf_tpc_coord.sv \
  "end else if (!all_status && vote_expired) begin" "end else if (1'b0) begin" \
  "end else if (all_status) begin" "end else if (all_status || vote_expired) begin"
plant recovery_decides_at_timeout_checker a_recovery_waits_for_reports "" rtl/bf_tpc_coord.sv \
  "end else if (!all_status && vote_expired) begin" "end else if (1'b0) begin" \
  "end else if (all_status) begin" "end else if (all_status || vote_expired) begin"
plant no_settle "did not abort 27 after its lag" "" rtl/bf_tpc_part.sv \
  "wire settle = fin_valid_q && held" "wire settle = 1'b0 && held"
plant no_settle_minimal "did not abort 38 from the record of 39" BF_MINIMAL rtl/bf_tpc_part.sv \
  "wire settle = fin_valid_q && held" "wire settle = 1'b0 && held"
plant no_catch_up "did not abort 27 after its lag" "" rtl/bf_tpc_coord.sv \
  "if (!fsm_send && catch_up_q != '0) begin" "if (1'b0) begin"
plant arm_one_cycle_early "COMMIT with lead" "" rtl/bf_tpc_part.sv \
  "wire flip = act_q && arm_q == 2'd2 && time_reached;" "wire flip = act_q && arm_q != 2'd0 && time_reached;"
exit $status
