module bf_tpc_miter
  import bf_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [TIME_W-1:0] chassis_time,
  input logic [CARD_W-1:0] csr_tpc_card,
  input logic [BATCH_W-1:0] csr_tpc_coord_batch,
  input logic [CARDS-1:0] csr_tpc_coord_mask,
  input logic [31:0] csr_tpc_coord_timeout,
  input logic [31:0] csr_tpc_coord_ack_wait,
  input logic [TIME_W-1:0] csr_tpc_coord_lead,
  input logic csr_tpc_coord_start,
  input logic [31:0] csr_tpc_link_timeout,
  input logic build_tpc_prepared,
  input logic build_tpc_failed,
  input logic [BATCH_W-1:0] build_tpc_batch,
  input logic build_tpc_idle,
  input batch_state_e build_tpc_state,
  input fail_reason_e build_tpc_reason,
  input logic frame_tpc_tx_ready,
  input logic frame_tpc_rx_valid,
  input frame_t frame_tpc_rx
);

  bf_tpc clean (
    .clk, .rst_n, .chassis_time, .csr_tpc_card, .csr_tpc_coord_batch, .csr_tpc_coord_mask,
    .csr_tpc_coord_timeout, .csr_tpc_coord_ack_wait, .csr_tpc_coord_lead, .csr_tpc_coord_start,
    .csr_tpc_link_timeout, .build_tpc_prepared, .build_tpc_failed, .build_tpc_batch, .build_tpc_idle,
    .build_tpc_state, .build_tpc_reason, .frame_tpc_tx_ready, .frame_tpc_rx_valid, .frame_tpc_rx
  );

  bf_tpc mutant (
    .clk, .rst_n, .chassis_time, .csr_tpc_card, .csr_tpc_coord_batch, .csr_tpc_coord_mask,
    .csr_tpc_coord_timeout, .csr_tpc_coord_ack_wait, .csr_tpc_coord_lead, .csr_tpc_coord_start,
    .csr_tpc_link_timeout, .build_tpc_prepared, .build_tpc_failed, .build_tpc_batch, .build_tpc_idle,
    .build_tpc_state, .build_tpc_reason, .frame_tpc_tx_ready, .frame_tpc_rx_valid, .frame_tpc_rx
  );

  // reset in the first cycle only, because a later reset starts both copies from equal state again
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;

  // registers of the coordinator block without a reset start from the same unknown value
  always_comb begin
    assume (rst_n == !first_q);
    if (first_q) begin
      assume (clean.g_coord.own_reply_kind_q == mutant.g_coord.own_reply_kind_q);
      assume (clean.g_coord.own_reply_info_q == mutant.g_coord.own_reply_info_q);
      assume (clean.g_coord.own_reply_time_q == mutant.g_coord.own_reply_time_q);
      assume (clean.g_coord.u_coord.rec_commit_batch_q == mutant.g_coord.u_coord.rec_commit_batch_q);
      assume (clean.g_coord.u_coord.rec_abort_batch_q == mutant.g_coord.u_coord.rec_abort_batch_q);
      assume (clean.g_coord.u_coord.rec_vote_batch_q == mutant.g_coord.u_coord.rec_vote_batch_q);
      assume (clean.g_coord.u_coord.rec_commit_time_q == mutant.g_coord.u_coord.rec_commit_time_q);
      assume (clean.g_coord.u_coord.time_commit_q == mutant.g_coord.u_coord.time_commit_q);
      assume (clean.g_coord.u_coord.time_low_q == mutant.g_coord.u_coord.time_low_q);
    end
  end

  // The script cuts these outputs of the link, the participant and the time register in both copies.
  // They are shared here, which is sound while every input of that logic is equal in both copies.
  always_comb begin
    assume (clean.reply_valid == mutant.reply_valid);
    assume (clean.reply_internal == mutant.reply_internal);
    assume (clean.reply_kind == mutant.reply_kind);
    assume (clean.reply_info == mutant.reply_info);
    assume (clean.reply_time == mutant.reply_time);
    assume (clean.deliver_valid == mutant.deliver_valid);
    assume (clean.deliver_frame == mutant.deliver_frame);
    assume (clean.link_pending == mutant.link_pending);
    assume (clean.time_q == mutant.time_q);
  end

  // the copies keep the same state, but for the hold flag while the coordinator is idle (C_IDLE is 0)
  always_comb begin
    assert (clean.g_coord.own_reply_hold_q == mutant.g_coord.own_reply_hold_q || clean.g_coord.u_coord.state_q == '0);
    assert (clean.g_coord.own_reply_info_q == mutant.g_coord.own_reply_info_q);
    assert (clean.g_coord.own_reply_kind_q == mutant.g_coord.own_reply_kind_q);
    assert (clean.g_coord.own_reply_time_q == mutant.g_coord.own_reply_time_q);
    assert (clean.g_coord.u_coord.ack_timed_out_q == mutant.g_coord.u_coord.ack_timed_out_q);
    assert (clean.g_coord.u_coord.ack_wait_q == mutant.g_coord.u_coord.ack_wait_q);
    assert (clean.g_coord.u_coord.after_recovery_q == mutant.g_coord.u_coord.after_recovery_q);
    assert (clean.g_coord.u_coord.batch_q == mutant.g_coord.u_coord.batch_q);
    assert (clean.g_coord.u_coord.cancel_mask == mutant.g_coord.u_coord.cancel_mask);
    assert (clean.g_coord.u_coord.catch_up_q == mutant.g_coord.u_coord.catch_up_q);
    assert (clean.g_coord.u_coord.decision_q == mutant.g_coord.u_coord.decision_q);
    assert (clean.g_coord.u_coord.event_ack_timeout == mutant.g_coord.u_coord.event_ack_timeout);
    assert (clean.g_coord.u_coord.event_recovery_wait == mutant.g_coord.u_coord.event_recovery_wait);
    assert (clean.g_coord.u_coord.event_vote_timeout == mutant.g_coord.u_coord.event_vote_timeout);
    assert (clean.g_coord.u_coord.fin_batch_q == mutant.g_coord.u_coord.fin_batch_q);
    assert (clean.g_coord.u_coord.fin_decision_q == mutant.g_coord.u_coord.fin_decision_q);
    assert (clean.g_coord.u_coord.fin_time_q == mutant.g_coord.u_coord.fin_time_q);
    assert (clean.g_coord.u_coord.fin_valid_q == mutant.g_coord.u_coord.fin_valid_q);
    assert (clean.g_coord.u_coord.got_q == mutant.g_coord.u_coord.got_q);
    assert (clean.g_coord.u_coord.lead_q == mutant.g_coord.u_coord.lead_q);
    assert (clean.g_coord.u_coord.mask_q == mutant.g_coord.u_coord.mask_q);
    assert (clean.g_coord.u_coord.nack_q == mutant.g_coord.u_coord.nack_q);
    assert (clean.g_coord.u_coord.outcome_q == mutant.g_coord.u_coord.outcome_q);
    assert (clean.g_coord.u_coord.own_valid == mutant.g_coord.u_coord.own_valid);
    assert (clean.g_coord.u_coord.rec_abort_batch_q == mutant.g_coord.u_coord.rec_abort_batch_q);
    assert (clean.g_coord.u_coord.rec_abort_q == mutant.g_coord.u_coord.rec_abort_q);
    assert (clean.g_coord.u_coord.rec_commit_batch_q == mutant.g_coord.u_coord.rec_commit_batch_q);
    assert (clean.g_coord.u_coord.rec_commit_q == mutant.g_coord.u_coord.rec_commit_q);
    assert (clean.g_coord.u_coord.rec_commit_time_q == mutant.g_coord.u_coord.rec_commit_time_q);
    assert (clean.g_coord.u_coord.rec_vote_batch_q == mutant.g_coord.u_coord.rec_vote_batch_q);
    assert (clean.g_coord.u_coord.rec_vote_q == mutant.g_coord.u_coord.rec_vote_q);
    assert (clean.g_coord.u_coord.send == mutant.g_coord.u_coord.send);
    assert (clean.g_coord.u_coord.send_kind == mutant.g_coord.u_coord.send_kind);
    assert (clean.g_coord.u_coord.send_mask == mutant.g_coord.u_coord.send_mask);
    assert (clean.g_coord.u_coord.state_q == mutant.g_coord.u_coord.state_q);
    assert (clean.g_coord.u_coord.synced_q == mutant.g_coord.u_coord.synced_q);
    assert (clean.g_coord.u_coord.time_commit_q == mutant.g_coord.u_coord.time_commit_q);
    assert (clean.g_coord.u_coord.time_low_q == mutant.g_coord.u_coord.time_low_q);
    assert (clean.g_coord.u_coord.timed_out_q == mutant.g_coord.u_coord.timed_out_q);
    assert (clean.g_coord.u_coord.timeout_q == mutant.g_coord.u_coord.timeout_q);
    assert (clean.g_coord.u_coord.timer_q == mutant.g_coord.u_coord.timer_q);
    assert (clean.g_coord.u_coord.unacked_q == mutant.g_coord.u_coord.unacked_q);
    assert (clean.g_coord.u_coord.waiting_q == mutant.g_coord.u_coord.waiting_q);
    assert (clean.g_coord.u_coord.want_batch_q == mutant.g_coord.u_coord.want_batch_q);
    assert (clean.g_coord.u_coord.yes_q == mutant.g_coord.u_coord.yes_q);
  end

  // the changed reset value is seen by the coordinator
  always_comb cover (clean.g_coord.own_reply_hold_q != mutant.g_coord.own_reply_hold_q && rst_n);

  // every output of the coordinator, which with the ports is every input of the cut logic
  always_comb begin
    assert (clean.coord_send == mutant.coord_send);
    assert (clean.coord_send_mask == mutant.coord_send_mask);
    assert (clean.coord_kind == mutant.coord_kind);
    assert (clean.coord_batch == mutant.coord_batch);
    assert (clean.coord_time == mutant.coord_time);
    assert (clean.coord_last_batch == mutant.coord_last_batch);
    assert (clean.coord_last_decision == mutant.coord_last_decision);
    assert (clean.coord_cancel_mask == mutant.coord_cancel_mask);
    assert (clean.coord_own_valid == mutant.coord_own_valid);
    assert (clean.tpc_csr_coord_status == mutant.tpc_csr_coord_status);
    assert (clean.tpc_csr_coord_votes == mutant.tpc_csr_coord_votes);
    assert (clean.tpc_csr_coord_unacked == mutant.tpc_csr_coord_unacked);
    assert (clean.tpc_csr_coord_silent == mutant.tpc_csr_coord_silent);
    assert (clean.decision_sent == mutant.decision_sent);
    assert (clean.event_vote_timeout == mutant.event_vote_timeout);
    assert (clean.event_ack_timeout == mutant.event_ack_timeout);
    assert (clean.event_recovery_wait == mutant.event_recovery_wait);
  end

endmodule

config bf_tpc_miter_config;
  design work.bf_tpc_miter;
  default liblist work;
  instance bf_tpc_miter.mutant liblist mutant work;
endconfig
