module bf_tpc_link_formal import bf_pkg::*; (
  input logic                  clk,
  input logic                  rst_n,
  input logic [CARD_W-1:0]     card,
  input logic [TIME_W-1:0]     incarnation,
  input logic                  incarnation_valid,
  input logic [31:0]           link_timeout,
  input logic                  coord_send,
  input logic [CARDS-1:0]      coord_send_mask,
  input frame_kind_e           coord_kind,
  input logic [BATCH_W-1:0]    coord_batch,
  input logic [TIME_W-1:0]     coord_time,
  input logic                  part_send,
  input logic [CARD_W-1:0]     part_peer,
  input frame_kind_e           part_kind,
  input frame_info_t           part_info,
  input logic [TIME_W-1:0]     part_time,
  input logic                  tx_ready,
  input logic                  rx_valid,
  input frame_t                rx_frame,
  input logic [CARD_W-1:0]     watched
);

  logic [CARDS-1:0] link_pending;
  logic deliver_valid;
  frame_t deliver_frame;
  logic tx_valid;
  frame_t tx_frame;
  logic retransmit;
  logic rx_busy;

  bf_tpc_link u_link (
    .clk(clk),
    .rst_n(rst_n),
    .card(card),
    .incarnation(incarnation),
    .incarnation_valid(incarnation_valid),
    .link_timeout(link_timeout),
    .coord_send(coord_send),
    .coord_send_mask(coord_send_mask),
    .coord_kind(coord_kind),
    .coord_batch(coord_batch),
    .coord_time(coord_time),
    .part_send(part_send),
    .part_peer(part_peer),
    .part_kind(part_kind),
    .part_info(part_info),
    .part_time(part_time),
    .link_pending(link_pending),
    .deliver_valid(deliver_valid),
    .deliver_frame(deliver_frame),
    .tx_valid(tx_valid),
    .tx_frame(tx_frame),
    .tx_ready(tx_ready),
    .rx_valid(rx_valid),
    .rx_frame(rx_frame),
    .retransmit(retransmit),
    .rx_busy(rx_busy)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // the card's own number and incarnation hold, and the watched peer is one choice for the run
  logic [CARD_W-1:0] card_q;
  logic [TIME_W-1:0] incarnation_q;
  logic [CARD_W-1:0] watched_q;

  always_ff @(posedge clk) begin
    card_q <= card;
    incarnation_q <= incarnation;
    watched_q <= watched;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (card == card_q && incarnation == incarnation_q && watched == watched_q);
    end
  end

  // last frame delivered from the watched peer
  logic seen_q;
  logic [SEQ_W-1:0] last_seq_q;
  logic [TIME_W-1:0] last_inc_q;
  logic [SEQ_W-1:0] distance;
  logic from_watched;

  assign from_watched = deliver_valid && deliver_frame.header.src == watched;
  assign distance = deliver_frame.header.seq - last_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (from_watched) begin
      seen_q <= 1'b1;
      last_seq_q <= deliver_frame.header.seq;
      last_inc_q <= deliver_frame.incarnation;
    end
  end

  // Invariants that make the property inductive: the peer's state still holds the last
  // delivery unless a newer incarnation replaced it, and a frame in the receive steps was read
  // against the peer's current state.
  always_comb begin
    if (rst_n && started_q) begin
      h_peer: assert (!seen_q || from_watched || u_link.peer_inc_q[watched] > last_inc_q ||
                      (u_link.peer_inc_q[watched] == last_inc_q && u_link.rx_seq_q[watched] == last_seq_q));
      h_read: assert (!(u_link.rx_step_q == 2'd2 || u_link.rx_step_q == 2'd3) ||
                      (u_link.known_inc_q == u_link.peer_inc_q[u_link.rx_q.header.src] &&
                       u_link.known_rx_seq_q == u_link.rx_seq_q[u_link.rx_q.header.src]));
      h_compare: assert (u_link.rx_step_q != 2'd3 ||
                         (u_link.hi_lt_q == (u_link.rx_q.incarnation[63:32] < u_link.known_inc_q[63:32]) &&
                          u_link.hi_eq_q == (u_link.rx_q.incarnation[63:32] == u_link.known_inc_q[63:32]) &&
                          u_link.hi_gt_q == (u_link.rx_q.incarnation[63:32] > u_link.known_inc_q[63:32]) &&
                          u_link.lo_lt_q == (u_link.rx_q.incarnation[31:0] < u_link.known_inc_q[31:0]) &&
                          u_link.lo_gt_q == (u_link.rx_q.incarnation[31:0] > u_link.known_inc_q[31:0])));
      h_delivered: assert (!deliver_valid ||
                           (u_link.rx_seq_q[deliver_frame.header.src] == deliver_frame.header.seq &&
                            u_link.peer_inc_q[deliver_frame.header.src] == deliver_frame.incarnation));
    end
  end

  // properties
  always_comb begin
    if (rst_n && started_q) begin
      p_no_repeat: assert (!(from_watched && seen_q && deliver_frame.incarnation == last_inc_q) ||
                           (distance != '0 && !distance[SEQ_W-1]));
      p_no_older: assert (!(from_watched && seen_q) || deliver_frame.incarnation >= last_inc_q);
    end
  end

endmodule
