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
  input logic frame_tpc_rx_valid,
  input logic rx_busy,
  input logic decision_sent,
  input logic all_voted,
  input logic vote_expired,
  input logic prepare_state
);
`ifndef SYNTHESIS

  // epoch changes only on an armed commit whose time has come
  a_flip_on_commit : assert property (@(posedge clk) disable iff (!rst_n)
    (tpc_key_epoch != tpc_csr_epoch) |-> (flip && act_q && time_reached));

  a_epoch_follows_flip : assert property (@(posedge clk) disable iff (!rst_n)
    $changed(tpc_csr_epoch) |-> $past(flip));

  // frame handshake
  a_tx_hold : assert property (@(posedge clk) disable iff (!rst_n)
    (tpc_frame_tx_valid && !frame_tpc_tx_ready) |=> (tpc_frame_tx_valid && $stable(tpc_frame_tx)));

  // frames arrive at most one every six cycles
  a_rx_spacing : assert property (@(posedge clk) disable iff (!rst_n)
    frame_tpc_rx_valid |-> !rx_busy);

  // no decision before every vote or the timeout
  a_decision_after_votes : assert property (@(posedge clk) disable iff (!rst_n)
    (decision_sent && $past(prepare_state)) |-> $past(all_voted || vote_expired, 1) || $past(all_voted || vote_expired, 2));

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
  .frame_tpc_rx_valid(frame_tpc_rx_valid),
  .rx_busy(u_link.rx_busy),
  .decision_sent(decision_sent),
  .all_voted(COORD_EN ? g_coord.u_coord.all_voted : 1'b0),
  .vote_expired(COORD_EN ? g_coord.u_coord.vote_expired : 1'b0),
  .prepare_state(COORD_EN ? (g_coord.u_coord.state_q inside {3'd2, 3'd3}) : 1'b0)
);
