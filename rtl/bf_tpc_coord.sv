module bf_tpc_coord
  import bf_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic [CARD_W-1:0] card,
  input  logic [TIME_W-1:0] time_q,
  input  logic [BATCH_W-1:0] cfg_batch,
  input  logic [CARDS-1:0] cfg_mask,
  input  logic [31:0] cfg_timeout,
  input  logic [31:0] cfg_ack_wait,
  input  logic [TIME_W-1:0] cfg_lead,
  input  logic start,

  // answers from participants, fabric or internal path
  input  logic msg_valid,
  input  frame_kind_e msg_kind,
  // the reason, the open state and the reserved bits are for software only
  /* verilator lint_off UNUSEDSIGNAL */
  input  frame_info_t msg_info,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [TIME_W-1:0] msg_time,
  input  logic [CARD_W-1:0] msg_peer,

  // messages out: to the link for remote cards, to the own participant directly
  output logic send,
  output logic [CARDS-1:0] send_mask,
  output frame_kind_e send_kind,
  output logic [BATCH_W-1:0] send_batch,
  output logic [TIME_W-1:0] send_time,
  output logic [BATCH_W-1:0] send_last_batch,
  output decision_e send_last_decision,
  output logic own_valid,
  output logic [CARDS-1:0] cancel_mask,
  input  logic [CARDS-1:0] link_pending,

  output logic [31:0] coord_status,
  output logic [31:0] coord_votes,
  output logic [CARDS-1:0] coord_unacked,
  output logic [CARDS-1:0] coord_silent,
  output logic decision_sent,
  output logic event_vote_timeout,
  output logic event_ack_timeout,
  output logic event_recovery_wait
);

  typedef enum logic [2:0] {
    C_IDLE = 3'd0,
    C_RECOVER = 3'd1,
    C_PREPARE = 3'd2,
    C_TIME = 3'd3,
    C_DECIDE = 3'd4
  } coord_state_e;

  coord_state_e state_q;
  logic synced_q;
  logic [BATCH_W-1:0] batch_q;
  logic [BATCH_W-1:0] want_batch_q;
  logic after_recovery_q;
  logic [CARDS-1:0] mask_q;
  logic [31:0] timeout_q;
  logic [31:0] ack_wait_q;
  logic [TIME_W-1:0] lead_q;
  logic [31:0] timer_q;
  logic [CARDS-1:0] yes_q;
  logic [CARDS-1:0] nack_q;
  logic [CARDS-1:0] got_q;
  decision_e decision_q;
  decision_e outcome_q;
  logic [TIME_W-1:0] time_commit_q;
  logic [32:0] time_low_q;
  logic timed_out_q;
  logic ack_timed_out_q;
  logic [CARDS-1:0] unacked_q;
  logic waiting_q;
  logic [CARDS-1:0] catch_up_q;
  logic fin_valid_q;
  logic [BATCH_W-1:0] fin_batch_q;
  decision_e fin_decision_q;
  logic [TIME_W-1:0] fin_time_q;

  logic rec_commit_q, rec_abort_q, rec_vote_q;
  logic [BATCH_W-1:0] rec_commit_batch_q, rec_abort_batch_q, rec_vote_batch_q;
  logic [TIME_W-1:0] rec_commit_time_q;

  wire [CARDS-1:0] own_bit = CARDS'(1) << card;
  wire [CARDS-1:0] remote_mask = mask_q & ~own_bit;
  // a card that has not acknowledged an earlier decision gets nothing else until it does
  wire [CARDS-1:0] reach_mask = remote_mask & ~unacked_q;
  wire from_mask = mask_q[msg_peer];

  // serial order on batch numbers, so numbering can wrap
  function automatic logic later(input logic [BATCH_W-1:0] a, input logic [BATCH_W-1:0] b);
    logic [BATCH_W-1:0] d;
    d = a - b;
    return d != '0 && !d[BATCH_W-1];
  endfunction

  wire vote_in = state_q == C_PREPARE && msg_valid && msg_kind == FRM_VOTE && from_mask
                 && msg_info.batch == batch_q && msg_info.vote != VOTE_NONE;
  // a VOTE carries the whole status and can replace an unacknowledged STATUS on the link
  wire status_in = state_q == C_RECOVER && msg_valid && msg_kind inside {FRM_STATUS, FRM_VOTE} && from_mask && !got_q[msg_peer];
  wire [CARDS-1:0] yes_next = yes_q | ((vote_in && msg_info.vote == VOTE_YES) ? (CARDS'(1) << msg_peer) : '0);
  wire [CARDS-1:0] nack_next = nack_q | ((vote_in && msg_info.vote == VOTE_NACK) ? (CARDS'(1) << msg_peer) : '0);
  wire all_voted = (yes_q | nack_q) == mask_q;
  wire all_yes = yes_q == mask_q && nack_q == '0;
  wire vote_expired = timer_q >= timeout_q;
  wire [CARDS-1:0] silent = mask_q & ~got_q;
  wire all_status = silent == '0;
  wire [CARDS-1:0] decision_pending = link_pending & reach_mask;
  wire decided_all = decision_pending == '0 && !send;
  wire ack_expired = ack_wait_q != '0 && timer_q >= ack_wait_q && !send;
  wire [CARDS-1:0] unacked_after = link_pending & (unacked_q | remote_mask);
  // a card whose late acknowledgement has been handled
  wire [CARDS-1:0] leaving = unacked_q & ~link_pending;

  // recovery outcome: the latest batch any card has a decision or a vote for
  logic [BATCH_W-1:0] rec_batch;
  logic rec_any;
  always_comb begin
    rec_any = rec_commit_q || rec_abort_q || rec_vote_q;
    rec_batch = rec_commit_batch_q;
    if (!rec_commit_q || (rec_abort_q && later(rec_abort_batch_q, rec_batch))) rec_batch = rec_abort_batch_q;
    if ((!rec_commit_q && !rec_abort_q) || (rec_vote_q && later(rec_vote_batch_q, rec_batch))) rec_batch = rec_vote_batch_q;
  end
  wire rec_is_commit = rec_commit_q && rec_commit_batch_q == rec_batch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= C_IDLE;
      synced_q <= 1'b0;
      batch_q <= '0;
      want_batch_q <= '0;
      after_recovery_q <= 1'b0;
      mask_q <= '0;
      timeout_q <= '0;
      ack_wait_q <= '0;
      lead_q <= '0;
      timer_q <= '0;
      yes_q <= '0;
      nack_q <= '0;
      got_q <= '0;
      decision_q <= DECISION_NONE;
      outcome_q <= DECISION_NONE;
      timed_out_q <= 1'b0;
      ack_timed_out_q <= 1'b0;
      unacked_q <= '0;
      rec_commit_q <= 1'b0;
      rec_abort_q <= 1'b0;
      rec_vote_q <= 1'b0;
      waiting_q <= 1'b0;
      catch_up_q <= '0;
      fin_valid_q <= 1'b0;
      fin_batch_q <= '0;
      fin_decision_q <= DECISION_NONE;
      fin_time_q <= '0;
      send <= 1'b0;
      send_mask <= '0;
      send_kind <= FRM_PREPARE;
      own_valid <= 1'b0;
      cancel_mask <= '0;
      decision_sent <= 1'b0;
      event_vote_timeout <= 1'b0;
      event_ack_timeout <= 1'b0;
      event_recovery_wait <= 1'b0;
    end else begin
      logic fsm_send;
      logic [CARDS-1:0] catch_up_sent;
      fsm_send = 1'b0;
      catch_up_sent = '0;
      send <= 1'b0;
      own_valid <= 1'b0;
      cancel_mask <= '0;
      decision_sent <= 1'b0;
      event_vote_timeout <= 1'b0;
      event_ack_timeout <= 1'b0;
      event_recovery_wait <= 1'b0;
      unacked_q <= unacked_q & link_pending;

      unique case (state_q)
        C_IDLE: begin
          if (start) begin
            mask_q <= cfg_mask;
            want_batch_q <= cfg_batch;
            batch_q <= cfg_batch;
            timeout_q <= cfg_timeout;
            ack_wait_q <= cfg_ack_wait;
            lead_q <= cfg_lead;
            yes_q <= '0;
            // a card still owing an acknowledgement cannot be asked, so it counts as a NACK
            nack_q <= cfg_mask & unacked_q;
            got_q <= '0;
            timer_q <= '0;
            timed_out_q <= 1'b0;
            ack_timed_out_q <= 1'b0;
            decision_q <= DECISION_NONE;
            fsm_send = 1'b1;
            send <= 1'b1;
            send_mask <= cfg_mask & ~own_bit & ~unacked_q;
            own_valid <= cfg_mask[card];
            if (synced_q) begin
              state_q <= C_PREPARE;
              send_kind <= FRM_PREPARE;
            end else begin
              state_q <= C_RECOVER;
              send_kind <= FRM_STATUS_REQ;
              rec_commit_q <= 1'b0;
              rec_abort_q <= 1'b0;
              rec_vote_q <= 1'b0;
            end
          end
        end

        C_RECOVER: begin
          timer_q <= timer_q + 32'd1;
          // software takes a silent card out by clearing its mask bit, and its request stops
          mask_q <= mask_q & cfg_mask;
          cancel_mask <= mask_q & ~cfg_mask & ~own_bit;
          if (status_in) begin
            got_q[msg_peer] <= 1'b1;
            if (msg_info.last_decision == DECISION_COMMIT
                && (!rec_commit_q || later(msg_info.last_batch, rec_commit_batch_q))) begin
              rec_commit_q <= 1'b1;
              rec_commit_batch_q <= msg_info.last_batch;
              rec_commit_time_q <= msg_time;
            end
            if (msg_info.last_decision == DECISION_ABORT
                && (!rec_abort_q || later(msg_info.last_batch, rec_abort_batch_q))) begin
              rec_abort_q <= 1'b1;
              rec_abort_batch_q <= msg_info.last_batch;
            end
            if (msg_info.vote != VOTE_NONE && (!rec_vote_q || later(msg_info.batch, rec_vote_batch_q))) begin
              rec_vote_q <= 1'b1;
              rec_vote_batch_q <= msg_info.batch;
            end
          end else if (!all_status && vote_expired) begin
            // a silent card may hold the COMMIT, so it is asked again and waited for
            waiting_q <= 1'b1;
            event_recovery_wait <= 1'b1;
            timer_q <= '0;
            fsm_send = 1'b1;
            send <= 1'b1;
            send_mask <= silent & ~own_bit;
            send_kind <= FRM_STATUS_REQ;
          end else if (all_status) begin
            synced_q <= 1'b1;
            waiting_q <= 1'b0;
            fsm_send = 1'b1;
            if (rec_any) begin
              // finish the open batch: COMMIT with the reported time if any card has it
              batch_q <= rec_batch;
              after_recovery_q <= 1'b1;
              decision_q <= rec_is_commit ? DECISION_COMMIT : DECISION_ABORT;
              time_commit_q <= rec_commit_time_q;
              state_q <= C_DECIDE;
              timer_q <= '0;
              send <= 1'b1;
              send_mask <= reach_mask;
              own_valid <= mask_q[card];
              send_kind <= rec_is_commit ? FRM_COMMIT : FRM_ABORT;
              decision_sent <= 1'b1;
            end else begin
              state_q <= C_PREPARE;
              send <= 1'b1;
              send_mask <= reach_mask;
              own_valid <= mask_q[card];
              send_kind <= FRM_PREPARE;
              timer_q <= '0;
            end
          end
        end

        C_PREPARE: begin
          timer_q <= timer_q + 32'd1;
          yes_q <= yes_next;
          nack_q <= nack_next;
          if (all_voted || vote_expired) begin
            decision_q <= all_yes ? DECISION_COMMIT : DECISION_ABORT;
            timed_out_q <= !all_voted;
            event_vote_timeout <= !all_voted;
            state_q <= all_yes ? C_TIME : C_DECIDE;
            if (!all_yes) begin
              fsm_send = 1'b1;
              timer_q <= '0;
              send <= 1'b1;
              send_mask <= reach_mask;
              own_valid <= mask_q[card];
              send_kind <= FRM_ABORT;
              decision_sent <= 1'b1;
            end
            // the 64-bit sum is split over two cycles
            time_low_q <= {1'b0, time_q[31:0]} + {1'b0, lead_q[31:0]};
            time_commit_q[63:32] <= time_q[63:32];
          end
        end

        C_TIME: begin
          time_commit_q <= {time_commit_q[63:32] + lead_q[63:32] + 32'(time_low_q[32]), time_low_q[31:0]};
          state_q <= C_DECIDE;
          timer_q <= '0;
          fsm_send = 1'b1;
          send <= 1'b1;
          send_mask <= reach_mask;
          own_valid <= mask_q[card];
          send_kind <= FRM_COMMIT;
          decision_sent <= 1'b1;
        end

        C_DECIDE: begin
          timer_q <= timer_q + 32'd1;
          if (decided_all || ack_expired) begin
            // the link keeps each late card's decision, and the card lags until it acknowledges
            unacked_q <= unacked_after;
            ack_timed_out_q <= !decided_all;
            event_ack_timeout <= !decided_all;
            outcome_q <= decision_q;
            fin_valid_q <= 1'b1;
            fin_batch_q <= batch_q;
            fin_decision_q <= decision_q;
            fin_time_q <= decision_q == DECISION_COMMIT ? time_commit_q : '0;
            if (after_recovery_q && batch_q != want_batch_q) begin
              fsm_send = 1'b1;
              after_recovery_q <= 1'b0;
              batch_q <= want_batch_q;
              decision_q <= DECISION_NONE;
              yes_q <= '0;
              nack_q <= mask_q & unacked_after;
              timer_q <= '0;
              state_q <= C_PREPARE;
              send <= 1'b1;
              send_mask <= remote_mask & ~unacked_after;
              own_valid <= mask_q[card];
              send_kind <= FRM_PREPARE;
            end else begin
              after_recovery_q <= 1'b0;
              state_q <= C_IDLE;
            end
          end
        end

        default: state_q <= C_IDLE;
      endcase

      // a card that stops lagging gets the decision in progress, or the finished record
      if (!fsm_send && catch_up_q != '0) begin
        send <= 1'b1;
        if (state_q == C_DECIDE && (catch_up_q & mask_q) != '0) begin
          catch_up_sent = catch_up_q & mask_q;
          send_kind <= decision_q == DECISION_COMMIT ? FRM_COMMIT : FRM_ABORT;
        end else begin
          catch_up_sent = catch_up_q;
          send_kind <= FRM_STATUS_REQ;
        end
        send_mask <= catch_up_sent;
      end
      catch_up_q <= (catch_up_q & ~catch_up_sent) | leaving;
    end
  end

  // PREPARE and STATUS_REQ carry the finished record
  wire carries_record = send_kind inside {FRM_PREPARE, FRM_STATUS_REQ};
  assign send_batch = batch_q;
  assign send_last_batch = carries_record ? fin_batch_q : '0;
  assign send_last_decision = carries_record && fin_valid_q ? fin_decision_q : DECISION_NONE;
  always_comb begin
    send_time = '0;
    if (send_kind == FRM_COMMIT) send_time = time_commit_q;
    else if (carries_record) send_time = fin_time_q;
  end
  assign coord_status = {batch_q, 6'd0, waiting_q, ack_timed_out_q, timed_out_q, synced_q, outcome_q, 1'b0, state_q};
  assign coord_votes = {nack_q, yes_q};
  assign coord_unacked = unacked_q;
  assign coord_silent = waiting_q ? silent : '0;

endmodule
