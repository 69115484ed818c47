module bf_tpc
  import bf_pkg::*;
(
  input  logic clk,
  // the bound checker disables its assertions with the reset
  /* verilator lint_off SYNCASYNCNET */
  input  logic rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [TIME_W-1:0] chassis_time,
  input  logic [CARD_W-1:0] csr_tpc_card,
  input  logic [BATCH_W-1:0] csr_tpc_coord_batch,
  input  logic [CARDS-1:0] csr_tpc_coord_mask,
  input  logic [31:0] csr_tpc_coord_timeout,
  input  logic [31:0] csr_tpc_coord_ack_wait,
  input  logic [TIME_W-1:0] csr_tpc_coord_lead,
  input  logic csr_tpc_coord_start,
  input  logic [31:0] csr_tpc_link_timeout,
  output logic [31:0] tpc_csr_coord_status,
  output logic [31:0] tpc_csr_coord_votes,
  output logic [CARDS-1:0] tpc_csr_coord_unacked,
  output logic [CARDS-1:0] tpc_csr_coord_silent,
  output logic [31:0] tpc_csr_part_status,
  output logic [TIME_W-1:0] tpc_csr_part_time,
  output logic tpc_key_epoch,
  output logic tpc_csr_epoch,
  output logic tpc_build_epoch,
  input  logic build_tpc_prepared,
  input  logic build_tpc_failed,
  input  logic [BATCH_W-1:0] build_tpc_batch,
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic build_tpc_idle,
  /* verilator lint_on UNUSEDSIGNAL */
  input  batch_state_e build_tpc_state,
  input  fail_reason_e build_tpc_reason,
  output logic tpc_build_decide,
  output logic tpc_build_commit,
  output logic tpc_frame_tx_valid,
  output frame_t tpc_frame_tx,
  input  logic frame_tpc_tx_ready,
  output logic tpc_frame_rx_ready,
  input  logic frame_tpc_rx_valid,
  input  frame_t frame_tpc_rx,
  output logic tpc_csr_retransmit,
  output logic [IRQ_W-1:0] tpc_csr_irq_event
);

  // chassis time and incarnation
  logic [TIME_W-1:0] time_q;
  logic time_valid_q;
  logic [TIME_W-1:0] incarnation_q;
  logic incarnation_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
      time_valid_q <= 1'b0;
      incarnation_q <= '0;
      incarnation_valid_q <= 1'b0;
    end else begin
      time_q <= chassis_time;
      time_valid_q <= 1'b1;
      // zero means unknown on the wire, so the lowest bit is forced
      if (time_valid_q && !incarnation_valid_q) begin
        incarnation_q <= time_q | TIME_W'(1);
        incarnation_valid_q <= 1'b1;
      end
    end
  end

  // every received frame is checked against the incarnation, so the port waits for it
  assign tpc_frame_rx_ready = incarnation_valid_q;

  // link
  logic coord_send;
  logic [CARDS-1:0] coord_send_mask;
  frame_kind_e coord_kind;
  logic [BATCH_W-1:0] coord_batch;
  logic [TIME_W-1:0] coord_time;
  logic [BATCH_W-1:0] coord_last_batch;
  decision_e coord_last_decision;
  logic [CARDS-1:0] coord_cancel_mask;
  logic coord_own_valid;
  logic [CARDS-1:0] link_pending;
  logic deliver_valid;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic rx_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  // the link has used both incarnations by the time a frame is delivered
  /* verilator lint_off UNUSEDSIGNAL */
  frame_t deliver_frame;
  /* verilator lint_on UNUSEDSIGNAL */

  logic reply_valid;
  frame_kind_e reply_kind;
  frame_info_t reply_info;
  logic [TIME_W-1:0] reply_time;
  logic [CARD_W-1:0] reply_peer;
  logic reply_internal;

  bf_tpc_link u_link (
    .clk(clk),
    .rst_n(rst_n),
    .card(csr_tpc_card),
    .incarnation(incarnation_q),
    .incarnation_valid(incarnation_valid_q),
    .link_timeout(csr_tpc_link_timeout),
    .coord_send(coord_send),
    .coord_send_mask(coord_send_mask),
    .coord_kind(coord_kind),
    .coord_batch(coord_batch),
    .coord_time(coord_time),
    .coord_last_batch(coord_last_batch),
    .coord_last_decision(coord_last_decision),
    .coord_cancel_mask(coord_cancel_mask),
    .part_send(reply_valid && !reply_internal),
    .part_peer(reply_peer),
    .part_kind(reply_kind),
    .part_info(reply_info),
    .part_time(reply_time),
    .link_pending(link_pending),
    .deliver_valid(deliver_valid),
    .deliver_frame(deliver_frame),
    .tx_valid(tpc_frame_tx_valid),
    .tx_frame(tpc_frame_tx),
    .tx_ready(frame_tpc_tx_ready),
    .rx_valid(frame_tpc_rx_valid),
    .rx_frame(frame_tpc_rx),
    .retransmit(tpc_csr_retransmit),
    .rx_busy(rx_busy)
  );

  // frames for the participant role, from the fabric or the internal path
  wire fabric_to_part = deliver_valid && deliver_frame.header.kind inside {FRM_PREPARE, FRM_COMMIT, FRM_ABORT, FRM_STATUS_REQ};
  wire fabric_to_coord = deliver_valid && deliver_frame.header.kind inside {FRM_VOTE, FRM_STATUS};

  // the internal path waits one cycle when a fabric frame is delivered at once
  logic own_hold_q;
  frame_kind_e own_kind_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_hold_q <= 1'b0;
      own_kind_q <= FRM_PREPARE;
    end else begin
      own_hold_q <= coord_own_valid && fabric_to_part;
      if (coord_own_valid) own_kind_q <= coord_kind;
    end
  end

  wire own_now = (coord_own_valid && !fabric_to_part) || own_hold_q;
  wire part_msg_valid = fabric_to_part || own_now;
  frame_kind_e part_msg_kind;
  logic [BATCH_W-1:0] part_msg_batch;
  logic [TIME_W-1:0] part_msg_time;
  logic [BATCH_W-1:0] part_msg_last_batch;
  decision_e part_msg_last_decision;
  logic [CARD_W-1:0] part_msg_peer;

  always_comb begin
    if (fabric_to_part) begin
      part_msg_kind = deliver_frame.header.kind;
      part_msg_batch = deliver_frame.info.batch;
      part_msg_time = deliver_frame.time_ns;
      part_msg_last_batch = deliver_frame.info.last_batch;
      part_msg_last_decision = deliver_frame.info.last_decision;
      part_msg_peer = deliver_frame.header.src;
    end else begin
      part_msg_kind = own_hold_q ? own_kind_q : coord_kind;
      part_msg_batch = coord_batch;
      part_msg_time = coord_time;
      part_msg_last_batch = coord_last_batch;
      part_msg_last_decision = coord_last_decision;
      part_msg_peer = csr_tpc_card;
    end
  end

  logic key_epoch;
  logic epoch_q;
  logic event_commit, event_abort, event_late, event_protocol, event_out_of_sync;

  bf_tpc_part u_part (
    .clk(clk),
    .rst_n(rst_n),
    .chassis_time(chassis_time),
    .time_q(time_q),
    .msg_valid(part_msg_valid),
    .msg_kind(part_msg_kind),
    .msg_batch(part_msg_batch),
    .fabric_batch(deliver_frame.info.batch),
    .own_batch(coord_batch),
    .msg_time(part_msg_time),
    .msg_last_batch(part_msg_last_batch),
    .msg_last_decision(part_msg_last_decision),
    .msg_peer(part_msg_peer),
    .msg_internal(!fabric_to_part),
    .reply_valid(reply_valid),
    .reply_kind(reply_kind),
    .reply_info(reply_info),
    .reply_time(reply_time),
    .reply_peer(reply_peer),
    .reply_internal(reply_internal),
    .key_epoch(key_epoch),
    .epoch_q(epoch_q),
    .build_prepared(build_tpc_prepared),
    .build_failed(build_tpc_failed),
    .build_batch(build_tpc_batch),
    .build_state(build_tpc_state),
    .build_reason(build_tpc_reason),
    .build_decide(tpc_build_decide),
    .build_commit(tpc_build_commit),
    .part_status(tpc_csr_part_status),
    .part_time(tpc_csr_part_time),
    .event_commit(event_commit),
    .event_abort(event_abort),
    .event_late(event_late),
    .event_protocol(event_protocol),
    .event_out_of_sync(event_out_of_sync)
  );

  assign tpc_key_epoch = key_epoch;
  assign tpc_csr_epoch = epoch_q;
  assign tpc_build_epoch = epoch_q;

  // coordinator
  logic event_vote_timeout;
  logic event_ack_timeout;
  logic event_recovery_wait;
  /* verilator lint_off UNUSEDSIGNAL */
  logic decision_sent;
  /* verilator lint_on UNUSEDSIGNAL */

  if (COORD_EN) begin : g_coord
    logic coord_msg_valid;
    frame_kind_e coord_msg_kind;
    frame_info_t coord_msg_info;
    logic [TIME_W-1:0] coord_msg_time;
    logic [CARD_W-1:0] coord_msg_peer;

    // an internal reply in the cycle of a fabric delivery is kept for one cycle
    logic own_reply_hold_q;
    frame_kind_e own_reply_kind_q;
    frame_info_t own_reply_info_q;
    logic [TIME_W-1:0] own_reply_time_q;
    wire own_reply = reply_valid && reply_internal;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) own_reply_hold_q <= 1'b0;
      else own_reply_hold_q <= own_reply && fabric_to_coord;
    end

    always_ff @(posedge clk) begin
      if (own_reply) begin
        own_reply_kind_q <= reply_kind;
        own_reply_info_q <= reply_info;
        own_reply_time_q <= reply_time;
      end
    end

    always_comb begin
      coord_msg_valid = fabric_to_coord || own_reply || own_reply_hold_q;
      if (fabric_to_coord) begin
        coord_msg_kind = deliver_frame.header.kind;
        coord_msg_info = deliver_frame.info;
        coord_msg_time = deliver_frame.time_ns;
        coord_msg_peer = deliver_frame.header.src;
      end else if (own_reply_hold_q) begin
        coord_msg_kind = own_reply_kind_q;
        coord_msg_info = own_reply_info_q;
        coord_msg_time = own_reply_time_q;
        coord_msg_peer = csr_tpc_card;
      end else begin
        coord_msg_kind = reply_kind;
        coord_msg_info = reply_info;
        coord_msg_time = reply_time;
        coord_msg_peer = csr_tpc_card;
      end
    end

    bf_tpc_coord u_coord (
      .clk(clk),
      .rst_n(rst_n),
      .card(csr_tpc_card),
      .time_q(time_q),
      .cfg_batch(csr_tpc_coord_batch),
      .cfg_mask(csr_tpc_coord_mask),
      .cfg_timeout(csr_tpc_coord_timeout),
      .cfg_ack_wait(csr_tpc_coord_ack_wait),
      .cfg_lead(csr_tpc_coord_lead),
      .start(csr_tpc_coord_start),
      .msg_valid(coord_msg_valid),
      .msg_kind(coord_msg_kind),
      .msg_info(coord_msg_info),
      .msg_time(coord_msg_time),
      .msg_peer(coord_msg_peer),
      .send(coord_send),
      .send_mask(coord_send_mask),
      .send_kind(coord_kind),
      .send_batch(coord_batch),
      .send_time(coord_time),
      .send_last_batch(coord_last_batch),
      .send_last_decision(coord_last_decision),
      .own_valid(coord_own_valid),
      .cancel_mask(coord_cancel_mask),
      .link_pending(link_pending),
      .coord_status(tpc_csr_coord_status),
      .coord_votes(tpc_csr_coord_votes),
      .coord_unacked(tpc_csr_coord_unacked),
      .coord_silent(tpc_csr_coord_silent),
      .decision_sent(decision_sent),
      .event_vote_timeout(event_vote_timeout),
      .event_ack_timeout(event_ack_timeout),
      .event_recovery_wait(event_recovery_wait)
    );
  end else begin : g_no_coord
    assign coord_send = 1'b0;
    assign coord_send_mask = '0;
    assign coord_kind = FRM_PREPARE;
    assign coord_batch = '0;
    assign coord_time = '0;
    assign coord_last_batch = '0;
    assign coord_last_decision = DECISION_NONE;
    assign coord_own_valid = 1'b0;
    assign coord_cancel_mask = '0;
    assign tpc_csr_coord_status = '0;
    assign tpc_csr_coord_votes = '0;
    assign tpc_csr_coord_unacked = '0;
    assign tpc_csr_coord_silent = '0;
    assign decision_sent = 1'b0;
    assign event_vote_timeout = 1'b0;
    assign event_ack_timeout = 1'b0;
    assign event_recovery_wait = 1'b0;

    // the coordinator's settings and the fabric's answers for it have no reader in this build
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_coord = ^{csr_tpc_coord_batch, csr_tpc_coord_mask, csr_tpc_coord_timeout, csr_tpc_coord_ack_wait,
                          csr_tpc_coord_lead, csr_tpc_coord_start, link_pending, fabric_to_coord};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  always_comb begin
    tpc_csr_irq_event = '0;
    tpc_csr_irq_event[IRQ_COMMIT] = event_commit;
    tpc_csr_irq_event[IRQ_ABORT] = event_abort;
    tpc_csr_irq_event[IRQ_LATE] = event_late;
    tpc_csr_irq_event[IRQ_VOTE_TIMEOUT] = event_vote_timeout;
    tpc_csr_irq_event[IRQ_PROTOCOL] = event_protocol;
    tpc_csr_irq_event[IRQ_ACK_TIMEOUT] = event_ack_timeout;
    tpc_csr_irq_event[IRQ_RECOVERY_WAIT] = event_recovery_wait;
    tpc_csr_irq_event[IRQ_OUT_OF_SYNC] = event_out_of_sync;
  end

endmodule
