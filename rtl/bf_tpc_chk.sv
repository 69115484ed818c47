module bf_tpc_chk
  import bf_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic tpc_key_epoch,
  input logic tpc_csr_epoch,
  input logic flip,
  input logic act_q,
  input logic time_reached,
  input logic tpc_frame_tx_valid,
  input frame_t tpc_frame_tx,
  input logic frame_tpc_tx_ready,
  input logic tpc_frame_rx_ready,
  input logic frame_tpc_rx_valid,
  input logic rx_busy,
  // only the coordinator's assertions read it
  /* verilator lint_off UNUSEDSIGNAL */
  input logic decision_sent,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic build_prepared,
  input logic build_failed,
  input logic build_idle,
  input logic [BATCH_W-1:0] build_batch,
  input logic [BATCH_W-1:0] last_batch,
  input decision_e last_decision,
  input logic vote_given,
  input logic build_decide,
  input logic prepare_taken,
  input logic [BATCH_W-1:0] prepare_batch,
  input logic asked,
  input logic [BATCH_W-1:0] asked_batch
);
`ifndef SYNTHESIS

  // epoch changes only on an armed commit whose time has come
  a_flip_on_commit : assert property (@(posedge clk) disable iff (!rst_n)
    (tpc_key_epoch != tpc_csr_epoch) |-> (flip && act_q && time_reached));

  a_epoch_follows_flip : assert property (@(posedge clk) disable iff (!rst_n)
    $changed(tpc_csr_epoch) |-> $past(flip));

  // the builder takes a decision only while it shows a batch
  a_decide_when_open : assert property (@(posedge clk) disable iff (!rst_n)
    build_decide |-> (build_prepared || build_failed));

  // a vote needs a batch shown by the builder, so an idle builder is waited for
  a_no_vote_when_idle : assert property (@(posedge clk) disable iff (!rst_n)
    vote_given |-> (build_prepared || build_failed) && !build_idle);

  // no vote while the builder shows a batch the card has decided: the last decided batch, a held ABORT included, an
  // armed commit, or a batch whose decision pulse the builder has had
  logic pulsed_q;
  logic [BATCH_W-1:0] pulsed_batch_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulsed_q <= 1'b0;
      pulsed_batch_q <= '0;
    end else if (build_decide) begin
      pulsed_q <= 1'b1;
      pulsed_batch_q <= build_batch;
    end else if (!build_prepared && !build_failed) begin
      pulsed_q <= 1'b0;
    end
  end

  wire shows_decided = (build_prepared || build_failed)
                       && ((last_decision != DECISION_NONE && build_batch == last_batch) || act_q
                           || (pulsed_q && build_batch == pulsed_batch_q));

  a_no_vote_on_decided : assert property (@(posedge clk) disable iff (!rst_n)
    vote_given |-> !shows_decided);

  // a decision in the vote's own cycle shows as its pulse or an armed commit in the next
  a_no_vote_with_decision : assert property (@(posedge clk) disable iff (!rst_n)
    vote_given |=> !build_decide && !act_q);

  // a batch gets one decision, so none is taken while the builder still shows a batch after its pulse
  wire shows_pulsed = (build_prepared || build_failed) && (build_decide || (pulsed_q && build_batch == pulsed_batch_q));

  a_one_decision : assert property (@(posedge clk) disable iff (!rst_n)
    (build_decide || $rose(act_q)) |-> !$past(shows_pulsed));

  // a PREPARE is open from the cycle after it is delivered, whatever is decided in that cycle
  a_prepare_opens : assert property (@(posedge clk) disable iff (!rst_n)
    prepare_taken |=> asked && asked_batch == $past(prepare_batch));

  // no vote on an asked batch once the card has decided it, also after a held ABORT was replaced
  logic asked_decided_q;
  wire asked_decided = asked && ((last_decision != DECISION_NONE && last_batch == asked_batch)
                                 || ((build_prepared || build_failed) && build_batch == asked_batch && (build_decide || act_q)));
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) asked_decided_q <= 1'b0;
    else if (prepare_taken) asked_decided_q <= 1'b0;
    else if (asked_decided) asked_decided_q <= 1'b1;
  end

  a_no_vote_on_asked_decided : assert property (@(posedge clk) disable iff (!rst_n)
    vote_given |-> !asked_decided && !asked_decided_q);

  // frame handshake
  a_tx_hold : assert property (@(posedge clk) disable iff (!rst_n)
    (tpc_frame_tx_valid && !frame_tpc_tx_ready) |=> (tpc_frame_tx_valid && $stable(tpc_frame_tx)));

  // a frame takes four cycles to handle and the frame port delivers at most one in six, so none is dropped
  int unsigned rx_dropped;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rx_dropped <= 0;
    else if (frame_tpc_rx_valid && rx_busy) rx_dropped <= rx_dropped + 1;
  end

  a_rx_no_drop : assert property (@(posedge clk) disable iff (!rst_n)
    frame_tpc_rx_valid |-> !rx_busy);

  a_rx_when_ready : assert property (@(posedge clk) disable iff (!rst_n)
    frame_tpc_rx_valid |-> tpc_frame_rx_ready);

  // no decision before every vote or the timeout, looked up in the coordinator of the bound instance
  if (COORD_EN) begin : g_coord_chk
    a_decision_after_votes : assert property (@(posedge clk) disable iff (!rst_n)
      (decision_sent && $past(g_coord.u_coord.state_q == 3'd2))
      |-> $past(g_coord.u_coord.all_voted || g_coord.u_coord.vote_expired));

    a_commit_after_votes : assert property (@(posedge clk) disable iff (!rst_n)
      (decision_sent && $past(g_coord.u_coord.state_q == 3'd3)) |-> $past(g_coord.u_coord.all_yes, 2));

    // recovery decides only once every card in its mask has reported, because a silent card may hold the COMMIT
    a_recovery_waits_for_reports : assert property (@(posedge clk) disable iff (!rst_n)
      (decision_sent && $past(g_coord.u_coord.state_q == 3'd1)) |-> $past(g_coord.u_coord.all_status));

    // a card that owes an acknowledgement gets no new frame, and it owes one only while its frame is outstanding
    a_no_send_to_unacked : assert property (@(posedge clk) disable iff (!rst_n)
      g_coord.u_coord.send |-> (g_coord.u_coord.send_mask & g_coord.u_coord.unacked_q) == '0);

    a_unacked_outstanding : assert property (@(posedge clk) disable iff (!rst_n)
      (g_coord.u_coord.unacked_q & ~$past(g_coord.u_coord.link_pending)) == '0);

    // a card taken out of the mask in recovery gets no further coordinator frame
    a_cancel_stops_retransmit : assert property (@(posedge clk) disable iff (!rst_n)
      (g_coord.u_coord.cancel_mask != '0)
      |=> (u_link.pending_q & ~u_link.owner_part_q & $past(g_coord.u_coord.cancel_mask)) == '0);

    a_no_send_after_cancel : assert property (@(posedge clk) disable iff (!rst_n)
      (g_coord.u_coord.cancel_mask != '0) |-> (g_coord.u_coord.mask_q & g_coord.u_coord.cancel_mask) == '0);
  end

`endif
endmodule

bind bf_tpc bf_tpc_chk u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .tpc_key_epoch(tpc_key_epoch),
  .tpc_csr_epoch(tpc_csr_epoch),
  .flip(u_part.flip),
  .act_q(u_part.act_q),
  .time_reached(u_part.time_reached),
  .tpc_frame_tx_valid(tpc_frame_tx_valid),
  .tpc_frame_tx(tpc_frame_tx),
  .frame_tpc_tx_ready(frame_tpc_tx_ready),
  .tpc_frame_rx_ready(tpc_frame_rx_ready),
  .frame_tpc_rx_valid(frame_tpc_rx_valid),
  .rx_busy(rx_busy),
  .decision_sent(decision_sent),
  .build_prepared(build_tpc_prepared),
  .build_failed(build_tpc_failed),
  .build_idle(build_tpc_idle),
  .build_batch(build_tpc_batch),
  .last_batch(tpc_csr_part_status[31:16]),
  .last_decision(decision_e'(tpc_csr_part_status[1:0])),
  .vote_given(u_part.vote_ready),
  .build_decide(tpc_build_decide),
  .prepare_taken(u_part.is_prepare),
  .prepare_batch(u_part.msg_batch),
  .asked(u_part.ask_q),
  .asked_batch(u_part.ask_batch_q)
);
