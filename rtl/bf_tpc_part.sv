module bf_tpc_part
  import bf_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic [TIME_W-1:0] chassis_time,
  input  logic [TIME_W-1:0] time_q,

  // decoded message from the coordinator (fabric or internal path)
  input  logic msg_valid,
  input  frame_kind_e msg_kind,
  input  logic [BATCH_W-1:0] msg_batch,
  // msg_batch of each source, ahead of the select
  input  logic [BATCH_W-1:0] fabric_batch,
  input  logic [BATCH_W-1:0] own_batch,
  input  logic [TIME_W-1:0] msg_time,
  input  logic [BATCH_W-1:0] msg_last_batch,
  input  decision_e msg_last_decision,
  input  logic [CARD_W-1:0] msg_peer,
  input  logic msg_internal,

  // reply to the coordinator
  output logic reply_valid,
  output frame_kind_e reply_kind,
  output frame_info_t reply_info,
  output logic [TIME_W-1:0] reply_time,
  output logic [CARD_W-1:0] reply_peer,
  output logic reply_internal,

  output logic key_epoch,
  output logic epoch_q,
  input  logic build_prepared,
  input  logic build_failed,
  input  logic [BATCH_W-1:0] build_batch,
  input  batch_state_e build_state,
  input  fail_reason_e build_reason,
  output logic build_decide,
  output logic build_commit,

  output logic [31:0] part_status,
  output logic [TIME_W-1:0] part_time,
  output logic event_commit,
  output logic event_abort,
  output logic event_late,
  output logic event_protocol,
  output logic event_out_of_sync
);

  logic ask_q;
  logic [BATCH_W-1:0] ask_batch_q;
  logic voted_q;
  vote_e vote_q;
  fail_reason_e nack_reason_q;
  logic [CARD_W-1:0] peer_q;
  logic peer_internal_q;

  logic act_q;
  logic [1:0] arm_q;
  logic [TIME_W-1:0] act_time_q;
  logic [BATCH_W-1:0] last_batch_q;
  decision_e last_decision_q;
  logic [TIME_W-1:0] last_time_q;
  logic defer_q;
  frame_info_t status_info;

  // the coordinator's last finished batch, and the last batch this card voted YES on
  logic fin_valid_q;
  logic [BATCH_W-1:0] fin_batch_q;
  decision_e fin_decision_q;
  logic [TIME_W-1:0] fin_time_q;
  logic yes_valid_q;
  logic [BATCH_W-1:0] yes_batch_q;
  logic out_of_sync_q;
  // a COMMIT refused because the builder did not show its batch, kept in case the batch is written to this card again
  logic refused_valid_q;
  logic [BATCH_W-1:0] refused_batch_q;
  logic [TIME_W-1:0] refused_time_q;
  // the batch this card decided last, which the builder can show for a few cycles more
  logic done_valid_q;
  logic [BATCH_W-1:0] done_batch_q;

  // serial order on batch numbers
  function automatic logic later(input logic [BATCH_W-1:0] a, input logic [BATCH_W-1:0] b);
    logic [BATCH_W-1:0] d;
    d = a - b;
    return d != '0 && !d[BATCH_W-1];
  endfunction

  wire open_known = build_prepared || build_failed;
  wire [BATCH_W-1:0] open_batch = open_known ? build_batch : '0;
  // the builder keeps showing a decided batch for a few cycles, and an armed one until the flip
  // a batch settled behind a held ABORT is not the last decided batch, so the done batch is compared as well
  wire shown_done = done_valid_q && build_batch == done_batch_q;
  wire shown_decided = (build_batch == last_batch_q && last_decision_q != DECISION_NONE) || shown_done;

  // activation compare, split in halves, against the raw time (next cycle's
  // registered time) and the registered time (this cycle's)
  logic next_hi_gt_q, next_hi_eq_q, next_lo_ge_q;
  logic cur_hi_gt_q, cur_hi_eq_q, cur_lo_ge_q;

  always_ff @(posedge clk) begin
    next_hi_gt_q <= chassis_time[63:32] > act_time_q[63:32];
    next_hi_eq_q <= chassis_time[63:32] == act_time_q[63:32];
    next_lo_ge_q <= chassis_time[31:0] >= act_time_q[31:0];
    cur_hi_gt_q <= time_q[63:32] > act_time_q[63:32];
    cur_hi_eq_q <= time_q[63:32] == act_time_q[63:32];
    cur_lo_ge_q <= time_q[31:0] >= act_time_q[31:0];
  end

  wire time_reached = next_hi_gt_q || (next_hi_eq_q && next_lo_ge_q);
  wire time_passed_before = cur_hi_gt_q || (cur_hi_eq_q && cur_lo_ge_q);
  wire flip = act_q && arm_q == 2'd2 && time_reached;

  assign key_epoch = epoch_q ^ flip;

  // decisions for a batch the card has passed
  // each source is compared from its own register and only the results are selected, which keeps this compare
  // off the path through the source select
  // a batch decided behind a later held ABORT is passed too while the builder still shows it
  wire passed_fabric = later(last_batch_q, fabric_batch);
  wire passed_own = later(last_batch_q, own_batch);
  wire passed = last_decision_q != DECISION_NONE && (msg_internal ? passed_own : passed_fabric)
                && !(open_known && build_batch == msg_batch && !shown_done);

  // decisions
  wire is_commit = msg_valid && msg_kind == FRM_COMMIT;
  wire is_abort = msg_valid && msg_kind == FRM_ABORT;
  wire same_last = last_batch_q == msg_batch;
  wire commit_dup = is_commit && same_last && last_decision_q == DECISION_COMMIT;
  wire commit_new = is_commit && !commit_dup && !(same_last && last_decision_q == DECISION_ABORT)
                    && build_prepared && build_batch == msg_batch && !act_q && !passed;
  wire abort_dup = is_abort && same_last && last_decision_q == DECISION_ABORT;
  wire abort_bad = is_abort && same_last && last_decision_q == DECISION_COMMIT;
  wire abort_now = is_abort && !abort_dup && !abort_bad && open_known && build_batch == msg_batch && !passed;
  wire commit_refused = is_commit && !commit_dup && !commit_new && !same_last && !passed;

  // a batch shown without a decision, which the finished record can settle
  wire held = open_known && !shown_decided && !act_q;
  wire abort_defer = is_abort && !abort_dup && !abort_bad && !passed
                     && (!open_known || shown_decided || (held && later(msg_batch, build_batch)));
  wire deferred_hit = defer_q && open_known && build_batch == last_batch_q;

  // settling a held batch from a refused COMMIT or the finished record
  wire refused_same = refused_valid_q && refused_batch_q == build_batch;
  wire fin_same = fin_batch_q == build_batch;
  wire fin_past = later(fin_batch_q, build_batch);
  wire voted_yes_held = yes_valid_q && yes_batch_q == build_batch;
  wire settle = held && (refused_same || (fin_valid_q && (fin_same || fin_past))) && !deferred_hit && !is_commit && !is_abort;
  wire settle_commit = settle && build_prepared && (refused_same || (fin_same && fin_decision_q == DECISION_COMMIT));
  wire settle_abort = settle && !refused_same
                      && ((fin_same && fin_decision_q == DECISION_ABORT) || (fin_past && !voted_yes_held));
  wire [TIME_W-1:0] settle_time = refused_same ? refused_time_q : fin_time_q;
  wire settle_lost = settle && !settle_commit && !settle_abort;
  // a held ABORT of a later batch stays the last decision, except over a discard out of sync
  wire settle_last = settle && (settle_lost || !(defer_q && later(last_batch_q, build_batch)));
  wire protocol = (is_commit && !commit_dup && !commit_new && !passed)
                  || (is_abort && !abort_dup && !abort_now && !abort_defer && !passed)
                  || (msg_valid && (msg_kind == FRM_VOTE || msg_kind == FRM_STATUS || msg_kind == FRM_ACK));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
      act_q <= 1'b0;
      arm_q <= '0;
      last_batch_q <= '0;
      last_decision_q <= DECISION_NONE;
      last_time_q <= '0;
      defer_q <= 1'b0;
      out_of_sync_q <= 1'b0;
      build_decide <= 1'b0;
      build_commit <= 1'b0;
      event_commit <= 1'b0;
      event_abort <= 1'b0;
      event_late <= 1'b0;
      event_protocol <= 1'b0;
      event_out_of_sync <= 1'b0;
    end else begin
      build_decide <= 1'b0;
      event_commit <= 1'b0;
      event_abort <= 1'b0;
      event_late <= 1'b0;
      event_out_of_sync <= 1'b0;
      event_protocol <= protocol;
      if (act_q && arm_q != 2'd2) arm_q <= arm_q + 2'd1;

      if (commit_new) begin
        act_q <= 1'b1;
        arm_q <= '0;
        last_batch_q <= msg_batch;
        last_decision_q <= DECISION_COMMIT;
        last_time_q <= msg_time;
        defer_q <= 1'b0;
      end

      // held batch settled from the finished record
      if (settle_commit) begin
        act_q <= 1'b1;
        arm_q <= '0;
      end
      if (settle_abort || settle_lost) begin
        build_decide <= 1'b1;
        build_commit <= 1'b0;
      end
      if (settle_last) begin
        last_batch_q <= build_batch;
        last_time_q <= settle_commit ? settle_time : '0;
        defer_q <= 1'b0;
      end
      if (settle_last && settle_commit) last_decision_q <= DECISION_COMMIT;
      if (settle_last && settle_abort) last_decision_q <= DECISION_ABORT;
      if (settle_lost) last_decision_q <= DECISION_LOST;
      event_abort <= settle_abort;
      event_out_of_sync <= settle_lost;
      if (settle_lost) out_of_sync_q <= 1'b1;

      if (flip) begin
        epoch_q <= !epoch_q;
        act_q <= 1'b0;
        build_decide <= 1'b1;
        build_commit <= 1'b1;
        event_commit <= 1'b1;
        event_late <= time_passed_before;
      end

      if (abort_now || deferred_hit) begin
        build_decide <= 1'b1;
        build_commit <= 1'b0;
        event_abort <= 1'b1;
        defer_q <= 1'b0;
      end
      if (abort_now || abort_defer) begin
        last_batch_q <= msg_batch;
        last_decision_q <= DECISION_ABORT;
        last_time_q <= '0;
      end
      if (abort_defer) defer_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_new) act_time_q <= msg_time;
    else if (settle_commit) act_time_q <= settle_time;
  end

  // votes
  wire shows_asked = open_known && build_batch == ask_batch_q;
  wire shows_other = open_known && build_batch != ask_batch_q;
  wire vote_ready = ask_q && !voted_q && !msg_valid && !act_q && !settle && !shown_decided && (shows_asked || shows_other);
  wire vote_yes = shows_asked && build_prepared;

  // finished record from PREPARE and STATUS_REQ, or from an ABORT that finds an earlier batch held
  wire is_prepare = msg_valid && msg_kind == FRM_PREPARE;
  wire is_request = msg_valid && msg_kind == FRM_STATUS_REQ;
  wire learn_record = (is_prepare || is_request) && msg_last_decision != DECISION_NONE;
  wire learn_abort = abort_defer && held && later(msg_batch, build_batch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_q <= 1'b0;
      fin_batch_q <= '0;
      fin_decision_q <= DECISION_NONE;
      fin_time_q <= '0;
      yes_valid_q <= 1'b0;
      yes_batch_q <= '0;
      refused_valid_q <= 1'b0;
      refused_batch_q <= '0;
      refused_time_q <= '0;
      done_valid_q <= 1'b0;
      done_batch_q <= '0;
    end else begin
      if (commit_new || abort_now) begin
        done_valid_q <= 1'b1;
        done_batch_q <= msg_batch;
      end else if (settle || deferred_hit) begin
        done_valid_q <= 1'b1;
        done_batch_q <= build_batch;
      end
      if (learn_record) begin
        fin_valid_q <= 1'b1;
        fin_batch_q <= msg_last_batch;
        fin_decision_q <= msg_last_decision;
        fin_time_q <= msg_last_decision == DECISION_COMMIT ? msg_time : '0;
      end else if (learn_abort) begin
        fin_valid_q <= 1'b1;
        fin_batch_q <= msg_batch;
        fin_decision_q <= DECISION_ABORT;
        fin_time_q <= '0;
      end
      if (vote_ready && vote_yes) begin
        yes_valid_q <= 1'b1;
        yes_batch_q <= ask_batch_q;
      end
      if (commit_refused) begin
        refused_valid_q <= 1'b1;
        refused_batch_q <= msg_batch;
        refused_time_q <= msg_time;
      end
    end
  end

  // votes and status replies

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ask_q <= 1'b0;
      ask_batch_q <= '0;
      voted_q <= 1'b0;
      vote_q <= VOTE_NONE;
      nack_reason_q <= FAIL_NONE;
      peer_q <= '0;
      peer_internal_q <= 1'b0;
      reply_valid <= 1'b0;
      reply_kind <= FRM_VOTE;
    end else begin
      reply_valid <= 1'b0;
      if (is_prepare || is_request) begin
        peer_q <= msg_peer;
        peer_internal_q <= msg_internal;
      end

      // a decision closes the PREPARE of its batch, a held ABORT included
      if (((commit_new || abort_now || abort_defer) && ask_batch_q == msg_batch)
          || ((flip || deferred_hit) && ask_batch_q == last_batch_q) || (settle && ask_batch_q == build_batch)) begin
        ask_q <= 1'b0;
        voted_q <= 1'b0;
        vote_q <= VOTE_NONE;
      end

      // set after the clear, so that a PREPARE delivered in the cycle of another batch's decision stays open
      if (is_prepare) begin
        ask_q <= 1'b1;
        ask_batch_q <= msg_batch;
        voted_q <= 1'b0;
        vote_q <= VOTE_NONE;
      end else if (vote_ready) begin
        voted_q <= 1'b1;
        vote_q <= vote_yes ? VOTE_YES : VOTE_NACK;
        nack_reason_q <= shows_asked ? build_reason : FAIL_NONE;
        reply_valid <= 1'b1;
        reply_kind <= FRM_VOTE;
      end else if (is_request) begin
        reply_valid <= 1'b1;
        reply_kind <= FRM_STATUS;
      end
    end
  end

  always_comb begin
    status_info = '0;
    status_info.batch = ask_q ? ask_batch_q : open_batch;
    status_info.state = build_state;
    status_info.vote = ask_q ? vote_q : VOTE_NONE;
    status_info.reason = (ask_q && vote_q == VOTE_NACK) ? nack_reason_q : FAIL_NONE;
    status_info.last_batch = last_batch_q;
    status_info.last_decision = last_decision_q;
  end

  // the vote decided this cycle is in vote_q from the next one, which is when
  // the reply is taken
  always_comb begin
    reply_info = status_info;
    reply_time = last_time_q;
    reply_peer = peer_q;
    reply_internal = peer_internal_q;
  end

  assign part_status = {last_batch_q, 8'd0, out_of_sync_q, defer_q, vote_q, ask_q, act_q, last_decision_q};
  assign part_time = last_time_q;

endmodule
