module bf_tpc_link
  import bf_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic [CARD_W-1:0] card,
  input  logic [TIME_W-1:0] incarnation,
  input  logic incarnation_valid,
  input  logic [31:0] link_timeout,

  // new message to a set of peers, each takes a fresh sequence number
  input  logic coord_send,
  input  logic [CARDS-1:0] coord_send_mask,
  input  frame_kind_e coord_kind,
  input  logic [BATCH_W-1:0] coord_batch,
  input  logic [TIME_W-1:0] coord_time,
  input  logic [BATCH_W-1:0] coord_last_batch,
  input  decision_e coord_last_decision,
  input  logic [CARDS-1:0] coord_cancel_mask,
  input  logic part_send,
  input  logic [CARD_W-1:0] part_peer,
  input  frame_kind_e part_kind,
  input  frame_info_t part_info,
  input  logic [TIME_W-1:0] part_time,
  output logic [CARDS-1:0] link_pending,

  // delivered data frames
  output logic deliver_valid,
  output frame_t deliver_frame,

  output logic tx_valid,
  output frame_t tx_frame,
  input  logic tx_ready,
  input  logic rx_valid,
  input  frame_t rx_frame,
  output logic retransmit,
  output logic rx_busy
);

  logic [CARDS-1:0][TIME_W-1:0] peer_inc_q;
  logic [CARDS-1:0][SEQ_W-1:0] tx_seq_q;
  logic [CARDS-1:0][SEQ_W-1:0] rx_seq_q;
  logic [CARDS-1:0] pending_q;
  logic [CARDS-1:0] fresh_q;
  logic [CARDS-1:0] owner_part_q;
  logic [CARDS-1:0][31:0] stamp_q;
  logic [31:0] now_q;

  // receive steps
  typedef enum logic [1:0] {
    RX_IDLE,
    RX_READ,
    RX_COMPARE,
    RX_APPLY
  } rx_step_e;

  rx_step_e rx_step_q;
  frame_t rx_q;
  logic [TIME_W-1:0] known_inc_q;
  logic [SEQ_W-1:0] known_rx_seq_q;
  logic [SEQ_W-1:0] known_tx_seq_q;
  logic known_pending_q;
  logic peer_match_q;
  logic hi_lt_q, hi_eq_q, hi_gt_q, lo_lt_q, lo_gt_q;
  logic addressed_q;
  logic tx_moved_q;

  wire [CARD_W-1:0] rx_src = rx_q.header.src;
  wire inc_older = hi_lt_q || (hi_eq_q && lo_lt_q);
  wire inc_newer = hi_gt_q || (hi_eq_q && lo_gt_q);
  wire is_ack = rx_q.header.kind == FRM_ACK;
  wire [SEQ_W-1:0] seq_distance = rx_q.header.seq - (inc_newer ? '0 : known_rx_seq_q);
  wire seq_newer = seq_distance != '0 && !seq_distance[SEQ_W-1];
  wire [SEQ_W-1:0] expect_tx = inc_newer ? '0 : known_tx_seq_q;

  wire apply = rx_step_q == RX_APPLY && addressed_q && !inc_older;
  wire apply_accept = apply && peer_match_q;
  wire apply_data = apply_accept && !is_ack;
  wire apply_ack = apply_accept && is_ack && known_pending_q && !tx_moved_q && rx_q.header.ack_seq == expect_tx && !inc_newer;
  wire apply_sync = apply && !peer_match_q && !is_ack;

  assign rx_busy = rx_step_q != RX_IDLE;

  // a message to the sender taken after the read has a newer number than the one read, so the ACK must not clear it
  wire send_to_rx = (coord_send && coord_send_mask[rx_src]) || (part_send && part_peer == rx_src);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_step_q <= RX_IDLE;
    end else begin
      unique case (rx_step_q)
        RX_IDLE: if (rx_valid) rx_step_q <= RX_READ;
        RX_READ: rx_step_q <= RX_COMPARE;
        RX_COMPARE: rx_step_q <= RX_APPLY;
        default: rx_step_q <= RX_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rx_valid && rx_step_q == RX_IDLE) rx_q <= rx_frame;
    if (rx_step_q == RX_READ) begin
      known_inc_q <= peer_inc_q[rx_src];
      known_rx_seq_q <= rx_seq_q[rx_src];
      known_tx_seq_q <= tx_seq_q[rx_src];
      peer_match_q <= rx_q.peer_incarnation == incarnation;
      addressed_q <= rx_q.header.dst == card && rx_src != card && rx_q.incarnation != '0;
    end
    if (rx_step_q == RX_COMPARE) begin
      hi_lt_q <= rx_q.incarnation[63:32] < known_inc_q[63:32];
      hi_eq_q <= rx_q.incarnation[63:32] == known_inc_q[63:32];
      hi_gt_q <= rx_q.incarnation[63:32] > known_inc_q[63:32];
      lo_lt_q <= rx_q.incarnation[31:0] < known_inc_q[31:0];
      lo_gt_q <= rx_q.incarnation[31:0] > known_inc_q[31:0];
      known_pending_q <= pending_q[rx_src];
    end
    if (rx_step_q == RX_READ) tx_moved_q <= send_to_rx;
    if (rx_step_q == RX_COMPARE) tx_moved_q <= tx_moved_q || send_to_rx;
  end

  // delivery
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) deliver_valid <= 1'b0;
    else deliver_valid <= apply_data && seq_newer;
  end

  always_ff @(posedge clk) begin
    if (apply_data && seq_newer) deliver_frame <= rx_q;
  end

  // one acknowledgement owed per peer, the newest replaces an older one
  logic [CARDS-1:0] ack_due_q;
  logic [CARDS-1:0][SEQ_W-1:0] ack_seq_q;

  // transmit scan, one peer a cycle
  logic [CARD_W-1:0] scan_q, scan_s1_q, scan_s2_q;
  logic [31:0] stamp_s1_q, elapsed_s2_q;
  logic scan_valid_s1_q, scan_valid_s2_q;

  wire tx_free = !tx_valid || tx_ready;
  wire data_due = scan_valid_s2_q && pending_q[scan_s2_q] && incarnation_valid
                  && (fresh_q[scan_s2_q] || elapsed_s2_q >= link_timeout);
  wire send_ack = tx_free && scan_valid_s2_q && ack_due_q[scan_s2_q] && incarnation_valid;
  wire send_data = tx_free && !send_ack && data_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
      scan_valid_s1_q <= 1'b0;
      scan_valid_s2_q <= 1'b0;
      now_q <= '0;
    end else begin
      now_q <= now_q + 32'd1;
      scan_q <= scan_q + 1'b1;
      scan_valid_s1_q <= 1'b1;
      scan_valid_s2_q <= scan_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    scan_s1_q <= scan_q;
    stamp_s1_q <= stamp_q[scan_q];
    scan_s2_q <= scan_s1_q;
    elapsed_s2_q <= now_q - stamp_s1_q;
  end

  // the participant's message is held here, so retransmissions repeat it exactly
  frame_kind_e part_kind_q;
  frame_info_t part_info_q;
  logic [TIME_W-1:0] part_time_q;

  // the coordinator's message is held per peer, because a card that has not acknowledged a
  // decision keeps getting that decision after the coordinator has moved on
  frame_kind_e coord_kind_q [CARDS];
  logic [CARDS-1:0][BATCH_W-1:0] coord_batch_q;
  logic [CARDS-1:0][TIME_W-1:0] coord_time_q;
  logic [CARDS-1:0][BATCH_W-1:0] coord_last_batch_q;
  decision_e coord_last_decision_q [CARDS];

  // frame to send
  frame_t data_frame, ack_frame;

  always_comb begin
    data_frame = '0;
    data_frame.header.src = card;
    data_frame.header.dst = scan_s2_q;
    data_frame.header.seq = tx_seq_q[scan_s2_q];
    data_frame.incarnation = incarnation;
    data_frame.peer_incarnation = peer_inc_q[scan_s2_q];
    if (owner_part_q[scan_s2_q]) begin
      data_frame.header.kind = part_kind_q;
      data_frame.info = part_info_q;
      data_frame.time_ns = part_time_q;
    end else begin
      data_frame.header.kind = coord_kind_q[scan_s2_q];
      data_frame.info.batch = coord_batch_q[scan_s2_q];
      data_frame.info.last_batch = coord_last_batch_q[scan_s2_q];
      data_frame.info.last_decision = coord_last_decision_q[scan_s2_q];
      data_frame.time_ns = coord_time_q[scan_s2_q];
    end

    ack_frame = '0;
    ack_frame.header.kind = FRM_ACK;
    ack_frame.header.src = card;
    ack_frame.header.dst = scan_s2_q;
    ack_frame.header.ack_seq = ack_seq_q[scan_s2_q];
    ack_frame.incarnation = incarnation;
    ack_frame.peer_incarnation = peer_inc_q[scan_s2_q];
  end

  always_ff @(posedge clk) begin : part_message
    if (part_send) begin
      part_kind_q <= part_kind;
      part_info_q <= part_info;
      part_time_q <= part_time;
    end
  end

  always_ff @(posedge clk) begin : coord_message
    for (int p = 0; p < CARDS; p++) begin
      if (coord_send && coord_send_mask[p]) begin
        coord_kind_q[p] <= coord_kind;
        coord_batch_q[p] <= coord_batch;
        coord_time_q[p] <= coord_time;
        coord_last_batch_q[p] <= coord_last_batch;
        coord_last_decision_q[p] <= coord_last_decision;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
      retransmit <= 1'b0;
    end else begin
      retransmit <= send_data && !fresh_q[scan_s2_q];
      if (send_ack || send_data) tx_valid <= 1'b1;
      else if (tx_ready) tx_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send_ack) tx_frame <= ack_frame;
    else if (send_data) tx_frame <= data_frame;
  end

  // per-peer state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_inc_q <= '0;
      tx_seq_q <= '0;
      rx_seq_q <= '0;
      pending_q <= '0;
      fresh_q <= '0;
      owner_part_q <= '0;
      ack_due_q <= '0;
      ack_seq_q <= '0;
    end else begin
      for (int p = 0; p < CARDS; p++) begin
        logic [SEQ_W-1:0] tx_next;
        tx_next = tx_seq_q[p];

        if (apply && rx_src == CARD_W'(p)) begin
          // a new incarnation of the peer restarts numbering both ways
          // a participant's report can be older than its state, so it is dropped and the new coordinator asks again
          if (inc_newer) begin
            peer_inc_q[p] <= rx_q.incarnation;
            rx_seq_q[p] <= '0;
            tx_next = (pending_q[p] && !owner_part_q[p]) ? SEQ_W'(1) : '0;
            if (pending_q[p] && !owner_part_q[p]) fresh_q[p] <= 1'b1;
            if (owner_part_q[p]) pending_q[p] <= 1'b0;
          end
          if (apply_data && seq_newer) rx_seq_q[p] <= rx_q.header.seq;
          if (apply_data || apply_sync) begin
            ack_due_q[p] <= 1'b1;
            ack_seq_q[p] <= apply_sync ? '0 : rx_q.header.seq;
          end
          if (apply_ack) pending_q[p] <= 1'b0;
        end

        if (send_data && scan_s2_q == CARD_W'(p)) fresh_q[p] <= 1'b0;
        if (send_ack && scan_s2_q == CARD_W'(p) && !((apply_data || apply_sync) && rx_src == CARD_W'(p))) begin
          ack_due_q[p] <= 1'b0;
        end

        if ((coord_send && coord_send_mask[p]) || (part_send && part_peer == CARD_W'(p))) begin
          tx_next = tx_next + 1'b1;
          pending_q[p] <= 1'b1;
          fresh_q[p] <= 1'b1;
          owner_part_q[p] <= part_send && part_peer == CARD_W'(p);
        end

        // a coordinator frame to a card taken out of the mask is no longer retransmitted
        if (coord_cancel_mask[p] && !(part_send && part_peer == CARD_W'(p))
            && (!owner_part_q[p] || (coord_send && coord_send_mask[p]))) begin
          pending_q[p] <= 1'b0;
        end
        tx_seq_q[p] <= tx_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < CARDS; p++) begin
      if (send_data && scan_s2_q == CARD_W'(p)) stamp_q[p] <= now_q;
    end
  end

  assign link_pending = pending_q;

endmodule
