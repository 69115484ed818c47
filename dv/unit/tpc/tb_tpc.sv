`timescale 1ns / 1ps
module tb_tpc;
  import bf_pkg::*;

  localparam int N = 4;
  localparam int NET = 96;
  localparam int GAP = 6;
  localparam int LINK_TIMEOUT = 60;
  localparam int TB_CARD = 9;
  localparam int MAX_BATCH = 64;

  typedef enum int {
    B_IDLE,
    B_BUILDING,
    B_PREPARED,
    B_FAILED,
    B_DISCARD,
    B_REPLAY
  } builder_e;

  logic clk = 1'b0;
  always #1 clk = !clk;
  logic [N-1:0] rst_n;
  logic [TIME_W-1:0] chassis_time;
  logic [TIME_W-1:0] reg_time;
  int cycle;
  int errors;
  bit verbose;
  initial verbose = $test$plusargs("verbose");

  logic [N-1:0] prepared, failed, idle, decide, commit, key_epoch, csr_epoch, build_epoch;
  logic [N-1:0][BATCH_W-1:0] build_batch;
  batch_state_e [N-1:0] build_state;
  fail_reason_e [N-1:0] build_reason;
  logic [N-1:0] tx_valid, tx_ready, rx_ready, rx_valid, retransmit;
  frame_t [N-1:0] tx_frame, rx_frame;
  logic [N-1:0][IRQ_W-1:0] irq;
  logic [N-1:0][31:0] coord_status, coord_votes, part_status;
  logic [N-1:0][CARDS-1:0] coord_unacked, coord_silent;
  logic [N-1:0][TIME_W-1:0] part_time;
  logic start;
  logic [BATCH_W-1:0] start_batch;
  logic [TIME_W-1:0] lead;
  logic [31:0] vote_timeout;
  logic [31:0] ack_wait;
  logic [CARDS-1:0] coord_mask;

  for (genvar c = 0; c < N; c++) begin : g_card
    bf_tpc u_tpc (
      .clk(clk),
      .rst_n(rst_n[c]),
      .chassis_time(chassis_time),
      .csr_tpc_card(CARD_W'(c)),
      .csr_tpc_coord_batch(start_batch),
      .csr_tpc_coord_mask(coord_mask),
      .csr_tpc_coord_timeout(vote_timeout),
      .csr_tpc_coord_ack_wait(ack_wait),
      .csr_tpc_coord_lead(lead),
      .csr_tpc_coord_start(c == 0 ? start : 1'b0),
      .csr_tpc_link_timeout(32'(LINK_TIMEOUT)),
      .tpc_csr_coord_status(coord_status[c]),
      .tpc_csr_coord_votes(coord_votes[c]),
      .tpc_csr_coord_unacked(coord_unacked[c]),
      .tpc_csr_coord_silent(coord_silent[c]),
      .tpc_csr_part_status(part_status[c]),
      .tpc_csr_part_time(part_time[c]),
      .tpc_key_epoch(key_epoch[c]),
      .tpc_csr_epoch(csr_epoch[c]),
      .tpc_build_epoch(build_epoch[c]),
      .build_tpc_prepared(prepared[c]),
      .build_tpc_failed(failed[c]),
      .build_tpc_batch(build_batch[c]),
      .build_tpc_idle(idle[c]),
      .build_tpc_state(build_state[c]),
      .build_tpc_reason(build_reason[c]),
      .tpc_build_decide(decide[c]),
      .tpc_build_commit(commit[c]),
      .tpc_frame_tx_valid(tx_valid[c]),
      .tpc_frame_tx(tx_frame[c]),
      .frame_tpc_tx_ready(tx_ready[c]),
      .tpc_frame_rx_ready(rx_ready[c]),
      .frame_tpc_rx_valid(rx_valid[c]),
      .frame_tpc_rx(rx_frame[c]),
      .tpc_csr_retransmit(retransmit[c]),
      .tpc_csr_irq_event(irq[c])
    );
  end

  task automatic check(bit ok, string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // fabric
  frame_t net_frame[NET];
  int net_due[NET];
  bit net_used[NET];
  int loss_pct, dup_pct, max_delay;
  int busy_until[N];
  int tx_wait[N];
  bit [N-1:0] drop_commit_to;
  // a cut card is alive, but every frame from or to it is lost
  bit [N-1:0] cut;
  bit offer_in_reset;

  // data frames sent by card 0, kept for replays
  frame_t sent_frame[$];

  // VOTE frames of each card since its last reset, retransmissions included
  frame_t vote_sent[N][$];

  // frames offered to a card ahead of the fabric, as soon as it is ready
  frame_t direct_frame[N][$];

  // frames offered to card 0 in order, each with the cycles until the next one
  frame_t burst_frame[$];
  int burst_space[$];
  logic [CARDS-1:0][SEQ_W-1:0] ack_from_0;
  bit [CARDS-1:0] acked_by_0;
  bit hold_0;

  task automatic net_put(frame_t f, int delay);
    for (int i = 0; i < NET; i++) begin
      if (!net_used[i]) begin
        net_used[i] = 1;
        net_frame[i] = f;
        net_due[i] = cycle + delay;
        return;
      end
    end
    $error("fabric model full");
    errors++;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    chassis_time <= chassis_time + 64'd2;
    reg_time <= chassis_time;
    for (int c = 0; c < N; c++) begin
      if (!rst_n[c]) vote_sent[c].delete();
      if (tx_valid[c] && tx_ready[c]) begin
        automatic frame_t f = tx_frame[c];
        if (c == 0 && f.header.kind != FRM_ACK) sent_frame.push_back(f);
        if (f.header.kind == FRM_VOTE) vote_sent[c].push_back(f);
        if (c == 0 && f.header.kind == FRM_ACK) begin
          ack_from_0[f.header.dst] = f.header.ack_seq;
          acked_by_0[f.header.dst] = 1'b1;
        end
        if (f.header.kind == FRM_COMMIT && f.header.dst < N && drop_commit_to[f.header.dst]) begin
        end else if (cut[c] || (f.header.dst < N && cut[f.header.dst])) begin
        end else begin
          if ($urandom_range(99) >= loss_pct) net_put(f, 6 + $urandom_range(max_delay));
          if ($urandom_range(99) < dup_pct) net_put(f, 6 + $urandom_range(3 * max_delay));
        end
      end
    end
  end

  // one frame per destination every GAP cycles, none to a card in reset unless offered on purpose
  always @(negedge clk) begin
    for (int c = 0; c < N; c++) begin
      rx_valid[c] <= 1'b0;
      tx_wait[c] = (tx_wait[c] + 1) % 6;
      tx_ready[c] <= tx_wait[c] == 0;
    end
    if (burst_frame.size() > 0 && busy_until[0] <= cycle && rx_ready[0]) begin
      rx_valid[0] <= 1'b1;
      rx_frame[0] <= burst_frame.pop_front();
      busy_until[0] = cycle + burst_space.pop_front();
    end
    for (int c = 0; c < N; c++) begin
      if (direct_frame[c].size() > 0 && busy_until[c] <= cycle && rx_ready[c]) begin
        rx_valid[c] <= 1'b1;
        rx_frame[c] <= direct_frame[c].pop_front();
        busy_until[c] = cycle + GAP;
      end
    end
    for (int i = 0; i < NET; i++) begin
      automatic int d = net_frame[i].header.dst;
      if (net_used[i] && net_due[i] <= cycle) begin
        if (d == TB_CARD) begin
          tbc_receive(net_frame[i]);
          net_used[i] = 0;
        end else if (d >= N) begin
          net_used[i] = 0;
        end else if (busy_until[d] <= cycle && (rx_ready[d] || (offer_in_reset && !rst_n[d]))
                     && (d != 0 || (burst_frame.size() == 0 && !hold_0))) begin
          rx_valid[d] <= 1'b1;
          rx_frame[d] <= net_frame[i];
          busy_until[d] = cycle + GAP;
          net_used[i] = 0;
        end else if (!rst_n[d] && !offer_in_reset) begin
          net_used[i] = 0;
        end
      end
    end
  end

  // coordinator modelled in the testbench, card TB_CARD, with its own links
  logic [TIME_W-1:0] tbc_inc;
  logic [N-1:0][TIME_W-1:0] tbc_peer_inc;
  logic [N-1:0][SEQ_W-1:0] tbc_tx_seq, tbc_rx_seq;
  bit [N-1:0] tbc_pending;
  frame_t tbc_msg[N];
  int tbc_sent_at[N];
  frame_info_t tbc_reply[N];
  frame_kind_e tbc_reply_kind[N];
  logic [TIME_W-1:0] tbc_reply_time[N];
  bit [N-1:0] tbc_replied;
  int tbc_delivered[N];
  int tbc_retransmits[N];
  bit tbc_mute;

  function automatic bit serial_newer(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] d;
    d = a - b;
    return d != '0 && !d[SEQ_W-1];
  endfunction

  task automatic tbc_frame(int c, frame_kind_e kind, logic [SEQ_W-1:0] seq, logic [SEQ_W-1:0] ack, frame_t body);
    frame_t f;
    f = body;
    f.header = '0;
    f.header.kind = kind;
    f.header.src = CARD_W'(TB_CARD);
    f.header.dst = CARD_W'(c);
    f.header.seq = seq;
    f.header.ack_seq = ack;
    f.incarnation = tbc_inc;
    f.peer_incarnation = tbc_peer_inc[c];
    if (!cut[c]) net_put(f, 2);
  endtask

  task automatic tbc_send(int c, frame_kind_e kind, logic [BATCH_W-1:0] batch, logic [TIME_W-1:0] t);
    frame_t f;
    f = '0;
    f.info.batch = batch;
    f.time_ns = t;
    tbc_tx_seq[c] = tbc_tx_seq[c] + 1'b1;
    f.header.kind = kind;
    tbc_msg[c] = f;
    tbc_pending[c] = 1;
    tbc_sent_at[c] = cycle;
    tbc_frame(c, kind, tbc_tx_seq[c], '0, f);
  endtask

  task automatic tbc_receive(frame_t f);
    int c;
    c = f.header.src;
    if (c >= N || f.incarnation == '0 || f.incarnation < tbc_peer_inc[c]) return;
    if (f.incarnation > tbc_peer_inc[c]) begin
      tbc_peer_inc[c] = f.incarnation;
      tbc_rx_seq[c] = '0;
      if (tbc_pending[c]) begin
        tbc_tx_seq[c] = 1;
        tbc_sent_at[c] = cycle;
        tbc_frame(c, tbc_msg[c].header.kind, tbc_tx_seq[c], '0, tbc_msg[c]);
      end else begin
        tbc_tx_seq[c] = '0;
      end
    end
    if (f.peer_incarnation != tbc_inc) begin
      if (f.header.kind != FRM_ACK) tbc_frame(c, FRM_ACK, '0, '0, '0);
      return;
    end
    if (f.header.kind == FRM_ACK) begin
      if (tbc_pending[c] && f.header.ack_seq == tbc_tx_seq[c]) tbc_pending[c] = 0;
      return;
    end
    if (!tbc_mute) tbc_frame(c, FRM_ACK, '0, f.header.seq, '0);
    if (serial_newer(f.header.seq, tbc_rx_seq[c])) begin
      tbc_rx_seq[c] = f.header.seq;
      tbc_reply[c] = f.info;
      tbc_reply_kind[c] = f.header.kind;
      tbc_reply_time[c] = f.time_ns;
      tbc_replied[c] = 1;
      tbc_delivered[c]++;
    end
  endtask

  always @(posedge clk) begin
    for (int c = 0; c < N; c++) begin
      if (tbc_pending[c] && cycle - tbc_sent_at[c] >= LINK_TIMEOUT) begin
        tbc_retransmits[c]++;
        tbc_sent_at[c] = cycle;
        tbc_frame(c, tbc_msg[c].header.kind, tbc_tx_seq[c], '0, tbc_msg[c]);
      end
    end
  end

  task automatic tbc_wait_acked(bit [N-1:0] cards, int limit);
    int t0;
    t0 = cycle;
    while ((tbc_pending & cards) != '0 && cycle - t0 < limit) @(posedge clk);
    check((tbc_pending & cards) == '0, $sformatf("modelled coordinator: frames not acknowledged, pending %b", tbc_pending & cards));
  endtask

  // builder model per card
  builder_e bst[N];
  logic [BATCH_W-1:0] bnum[N];
  int replay_left[N];
  logic [BATCH_W-1:0] next_batch[N];
  builder_e next_state[N];
  // the builder shows its batch for one more cycle after the decision, as bf_build does
  bit linger[N];
  bit leave_next[N];
  fail_reason_e fail_reason[N];

  for (genvar c = 0; c < N; c++) begin : g_builder
    assign prepared[c] = bst[c] == B_PREPARED;
    assign failed[c] = bst[c] == B_FAILED;
    assign idle[c] = bst[c] == B_IDLE;
    assign build_batch[c] = (bst[c] == B_PREPARED || bst[c] == B_FAILED) ? bnum[c] : 16'hbeef;
    assign build_reason[c] = bst[c] == B_FAILED ? fail_reason[c] : FAIL_NONE;
    always_comb begin
      case (bst[c])
        B_IDLE: build_state[c] = BATCH_IDLE;
        B_PREPARED: build_state[c] = BATCH_PREPARED;
        B_FAILED: build_state[c] = BATCH_FAILED;
        B_DISCARD: build_state[c] = BATCH_DISCARDING;
        B_REPLAY: build_state[c] = BATCH_REPLAY;
        default: build_state[c] = BATCH_BUILDING;
      endcase
    end
  end

  // reference: per card and batch the decision the builder took, the flip and its registered time
  int card_decision[N][MAX_BATCH];
  logic [TIME_W-1:0] card_time[N][MAX_BATCH];
  logic [TIME_W-1:0] card_reported[N][MAX_BATCH];
  int card_flip_cycle[N][MAX_BATCH];
  bit [N-1:0] card_late[MAX_BATCH];
  int batch_decision[MAX_BATCH];
  int last_flip_cycle[N];
  int flip_count[N];
  logic [TIME_W-1:0] last_flip_time[N];
  int decide_count[N];
  int protocol_count[N];
  int late_count[N];
  int last_late_cycle[N];
  int ack_timeout_count[N];
  int recovery_wait_count[N];
  int out_of_sync_count[N];

  // the cycle in which each card last took a COMMIT or PREPARE frame
  int commit_rx_cycle[N];
  int prepare_rx_cycle[N];
  always @(posedge clk) begin
    for (int c = 0; c < N; c++) begin
      if (rx_valid[c] && rx_ready[c] && rx_frame[c].header.kind == FRM_COMMIT) commit_rx_cycle[c] = cycle;
      if (rx_valid[c] && rx_ready[c] && rx_frame[c].header.kind == FRM_PREPARE) prepare_rx_cycle[c] = cycle;
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < N; c++) begin
      if (rst_n[c] && key_epoch[c] != csr_epoch[c]) begin
        flip_count[c]++;
        last_flip_cycle[c] = cycle;
        last_flip_time[c] = reg_time;
      end
      if (rst_n[c] && irq[c][IRQ_PROTOCOL]) protocol_count[c]++;
      if (rst_n[c] && irq[c][IRQ_LATE]) begin
        late_count[c]++;
        last_late_cycle[c] = cycle;
      end
      if (rst_n[c] && irq[c][IRQ_ACK_TIMEOUT]) ack_timeout_count[c]++;
      if (rst_n[c] && irq[c][IRQ_RECOVERY_WAIT]) recovery_wait_count[c]++;
      if (rst_n[c] && irq[c][IRQ_OUT_OF_SYNC]) out_of_sync_count[c]++;
      if (rst_n[c] && decide[c]) begin
        automatic int b = bnum[c] % MAX_BATCH;
        automatic int d = commit[c] ? 1 : (irq[c][IRQ_OUT_OF_SYNC] ? 3 : 2);
        decide_count[c]++;
        if (verbose) $display("%0d: card %0d decides batch %0d %s", cycle, c, bnum[c], commit[c] ? "commit" : "abort");
        if (bst[c] != B_PREPARED && bst[c] != B_FAILED) begin
          $error("card %0d: decision while the builder is neither prepared nor failed", c);
          errors++;
        end else begin
          if (commit[c]) begin
            check(bst[c] == B_PREPARED, $sformatf("card %0d commits a failed batch %0d", c, bnum[c]));
            check(last_flip_cycle[c] == cycle - 1, $sformatf("card %0d: commit pulse not in the cycle after the flip", c));
            card_flip_cycle[c][b] = last_flip_cycle[c];
            card_time[c][b] = last_flip_time[c];
            card_reported[c][b] = part_time[c];
          end
          check(card_decision[c][b] == 0, $sformatf("card %0d decides batch %0d twice", c, bnum[c]));
          card_decision[c][b] = d;
          // a discard out of sync is no decision on the batch, whatever the other cards did
          if (d != 3) begin
            if (batch_decision[b] == 0) batch_decision[b] = d;
            check(batch_decision[b] == d, $sformatf("card %0d: batch %0d decided both ways", c, bnum[c]));
          end
          if (linger[c]) begin
            leave_next[c] = 1'b1;
          end else begin
            bst[c] = B_REPLAY;
            replay_left[c] = 20;
          end
        end
      end else if (leave_next[c]) begin
        leave_next[c] = 1'b0;
        bst[c] = B_REPLAY;
        replay_left[c] = 20;
      end else if (bst[c] == B_REPLAY) begin
        replay_left[c]--;
        if (replay_left[c] == 0) begin
          bst[c] = next_state[c];
          bnum[c] = next_batch[c];
          next_state[c] = B_IDLE;
        end
      end
    end
  end

  // every card that activates a batch in time does it in the first cycle at or past the activation time
  task automatic check_activation(logic [BATCH_W-1:0] batch, bit [N-1:0] cards, logic [TIME_W-1:0] t, bit [N-1:0] may_be_late);
    int b;
    int first;
    b = batch % MAX_BATCH;
    first = -1;
    for (int c = 0; c < N; c++) begin
      if (cards[c]) begin
        check(card_decision[c][b] == 1, $sformatf("card %0d did not activate batch %0d", c, batch));
        check(card_reported[c][b] == t, $sformatf("card %0d activation time %0d, expected %0d", c, card_reported[c][b], t));
        if (card_decision[c][b] == 1 && !may_be_late[c]) begin
          check(card_time[c][b] >= t && card_time[c][b] < t + 2, $sformatf("card %0d flipped at %0d for time %0d", c, card_time[c][b], t));
          if (first < 0) first = card_flip_cycle[c][b];
          check(card_flip_cycle[c][b] == first, $sformatf("card %0d flipped in another cycle", c));
        end
      end
    end
  endtask

  task automatic check_decided(logic [BATCH_W-1:0] batch, bit [N-1:0] cards, int d);
    for (int c = 0; c < N; c++) begin
      if (cards[c]) begin
        check(card_decision[c][batch % MAX_BATCH] == d, $sformatf("card %0d: batch %0d decision %0d, expected %0d", c, batch,
                                                                 card_decision[c][batch % MAX_BATCH], d));
      end
    end
  endtask

  task automatic set_builder(int c, builder_e s, logic [BATCH_W-1:0] b);
    bst[c] = s;
    bnum[c] = b;
  endtask

  task automatic set_next(int c, builder_e s, logic [BATCH_W-1:0] b);
    next_state[c] = s;
    next_batch[c] = b;
  endtask

  task automatic run_start(logic [BATCH_W-1:0] b);
    start_batch <= b;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic wait_coord_idle(int limit);
    int t0;
    t0 = cycle;
    repeat (4) @(posedge clk);
    while (coord_status[0][2:0] != 3'd0 && cycle - t0 < limit) @(posedge clk);
    check(coord_status[0][2:0] == 3'd0, "coordinator did not finish");
  endtask

  task automatic wait_time(logic [TIME_W-1:0] t);
    while (reg_time < t + 64'd20) @(posedge clk);
  endtask

  // every card out of reset together, which clears the finished record before batch numbers start lower again
  task automatic reset_all();
    @(negedge clk);
    rst_n = '0;
    repeat (3) @(negedge clk);
    rst_n = '1;
    repeat (10) @(posedge clk);
  endtask

  task automatic reset_card(int c, int cycles);
    @(negedge clk);
    rst_n[c] = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n[c] = 1'b1;
  endtask

  // the coordinator's decision for a batch, read off the fabric
  function automatic logic [TIME_W-1:0] commit_time_sent(logic [BATCH_W-1:0] batch);
    for (int i = sent_frame.size() - 1; i >= 0; i--) begin
      if (sent_frame[i].header.kind == FRM_COMMIT && sent_frame[i].info.batch == batch) return sent_frame[i].time_ns;
    end
    return '0;
  endfunction

  function automatic bit both_decisions_sent(logic [BATCH_W-1:0] batch);
    bit c, a;
    c = 0;
    a = 0;
    foreach (sent_frame[i]) begin
      if (sent_frame[i].info.batch == batch && sent_frame[i].header.kind == FRM_COMMIT) c = 1;
      if (sent_frame[i].info.batch == batch && sent_frame[i].header.kind == FRM_ABORT) a = 1;
    end
    return c && a;
  endfunction

  function automatic int find_sent(frame_kind_e kind, logic [BATCH_W-1:0] batch, int from);
    for (int i = from; i < sent_frame.size(); i++) begin
      if (sent_frame[i].header.kind == kind && sent_frame[i].info.batch == batch) return i;
    end
    return -1;
  endfunction

  // frames to one card from an index on, each either the expected decision or counted as another
  task automatic count_sent_to(int card, int from, frame_kind_e kind, logic [BATCH_W-1:0] batch, logic [TIME_W-1:0] t,
                               output int same, output int other);
    same = 0;
    other = 0;
    for (int i = from; i < sent_frame.size(); i++) begin
      if (sent_frame[i].header.dst == card) begin
        if (sent_frame[i].header.kind == kind && sent_frame[i].info.batch == batch && sent_frame[i].time_ns == t) same++;
        else other++;
      end
    end
  endtask

  // snapshot of what a stray frame must not change
  logic [N-1:0] epoch_snap;
  logic [N-1:0][31:0] status_snap;
  int decide_snap[N];

  task automatic snapshot();
    epoch_snap = csr_epoch;
    status_snap = part_status;
    for (int c = 0; c < N; c++) decide_snap[c] = decide_count[c];
  endtask

  task automatic check_unchanged(string what);
    for (int c = 0; c < N; c++) begin
      check(csr_epoch[c] == epoch_snap[c] && decide_count[c] == decide_snap[c], $sformatf("%s: card %0d changed its epoch or decided", what, c));
      check(part_status[c] == status_snap[c], $sformatf("%s: card %0d status %h, was %h", what, c, part_status[c], status_snap[c]));
    end
  endtask

  // commit through the coordinator of card 0
  task automatic coord_commit(logic [BATCH_W-1:0] b, bit late);
    logic [TIME_W-1:0] t;
    for (int c = 0; c < N; c++) set_builder(c, B_PREPARED, b);
    run_start(b);
    wait_coord_idle(60000);
    t = commit_time_sent(b);
    check(t != '0, $sformatf("no COMMIT %0d on the fabric", b));
    wait_time(t);
    check_activation(b, '1, t, late ? '1 : '0);
    check(coord_status[0][5:4] == DECISION_COMMIT && coord_status[0][31:16] == b, $sformatf("coordinator outcome of %0d", b));
  endtask

  task automatic full_build_tests();
    int protocol_before[N];
    int late_before[N];
    int n;
    logic [TIME_W-1:0] t;
    frame_t stale[$];

    // first start runs recovery with nothing open, then an ordinary commit
    coord_commit(16'd7, 0);
    check(coord_votes[0] == 32'h0000_000f, $sformatf("COORD_VOTES %h, expected the own card's YES with the others", coord_votes[0]));

    // a NACK aborts
    for (int c = 0; c < N; c++) set_builder(c, B_PREPARED, 16'd8);
    set_builder(2, B_FAILED, 16'd8);
    run_start(16'd8);
    wait_coord_idle(60000);
    repeat (50) @(posedge clk);
    check_decided(16'd8, '1, 2);
    check(coord_status[0][5:4] == DECISION_ABORT && !coord_status[0][7], "batch 8: outcome not abort by vote");

    // a card still discarding does not vote, the timeout aborts, and the ABORT is held until failed rises
    for (int c = 0; c < N; c++) set_builder(c, B_PREPARED, 16'd9);
    set_builder(3, B_DISCARD, 16'd9);
    run_start(16'd9);
    wait_coord_idle(60000);
    check(coord_status[0][5:4] == DECISION_ABORT && coord_status[0][7], "batch 9: outcome not abort by timeout");
    check(card_decision[3][9] == 0 && part_status[3][6], "batch 9: card 3 did not hold the ABORT");
    repeat (200) @(posedge clk);
    check(card_decision[3][9] == 0, "batch 9: card 3 decided while discarding");
    @(negedge clk);
    set_builder(3, B_FAILED, 16'd9);
    repeat (5) @(posedge clk);
    check_decided(16'd9, '1, 2);
    check(!part_status[3][6], "batch 9: held ABORT not cleared");

    // late activation with a lead shorter than the fabric's delay
    lead = 64'd4;
    coord_commit(16'd10, 1);
    check(late_count[1] + late_count[2] + late_count[3] > 0, "batch 10: no late-activation interrupt");
    lead = 64'd4000;

    // a duplicate COMMIT after activation is acknowledged and changes nothing
    n = -1;
    foreach (sent_frame[i]) if (sent_frame[i].header.kind == FRM_COMMIT && sent_frame[i].info.batch == 16'd10 && sent_frame[i].header.dst == 2) n = i;
    check(n >= 0, "no COMMIT 10 to card 2 was sent");
    if (n >= 0) begin
      repeat (200) @(posedge clk);
      snapshot();
      for (int c = 0; c < N; c++) protocol_before[c] = protocol_count[c];
      net_put(sent_frame[n], 1);
      net_put(sent_frame[n], 40);
      repeat (300) @(posedge clk);
      check_unchanged("duplicate COMMIT");
      check(protocol_count[2] == protocol_before[2], "duplicate COMMIT raised the protocol interrupt");
    end

    // participant reset between batches, then heavy loss
    reset_card(3, 3);
    repeat (10) @(posedge clk);
    loss_pct = 30;
    coord_commit(16'd11, 0);
    loss_pct = 10;

    // coordinator reset in the middle of batch 12, the next start finishes it first
    for (int c = 0; c < N; c++) begin
      set_builder(c, B_PREPARED, 16'd12);
      set_next(c, B_PREPARED, 16'd13);
    end
    run_start(16'd12);
    repeat (200) @(posedge clk);
    reset_card(0, 3);
    set_builder(0, B_PREPARED, 16'd13);
    set_next(0, B_IDLE, 16'd0);
    repeat (10) @(posedge clk);
    run_start(16'd13);
    wait_coord_idle(80000);
    t = commit_time_sent(16'd12);
    if (t != '0) wait_time(t);
    check(card_decision[1][12] != 0, "batch 12 not finished on card 1");
    check_decided(16'd12, 4'b1110, card_decision[1][12]);
    check(!both_decisions_sent(16'd12), "batch 12: COMMIT and ABORT both sent");
    wait_time(commit_time_sent(16'd13));
    check_activation(16'd13, '1, commit_time_sent(16'd13), '0);

    // stale frames of batch 14 from before a coordinator reset change nothing
    coord_commit(16'd14, 0);
    foreach (sent_frame[i]) if (sent_frame[i].info.batch == 16'd14) stale.push_back(sent_frame[i]);
    reset_card(0, 3);
    set_builder(0, B_IDLE, 16'd0);
    repeat (5) @(posedge clk);
    snapshot();
    foreach (stale[i]) net_put(stale[i], 1 + 8 * i);
    repeat (400) @(posedge clk);
    check_unchanged("stale frames before the first start");
    for (int c = 0; c < N; c++) set_builder(c, B_PREPARED, 16'd15);
    set_builder(2, B_FAILED, 16'd15);
    run_start(16'd15);
    wait_coord_idle(80000);
    check_decided(16'd14, '1, 1);
    check_decided(16'd15, '1, 2);
    repeat (50) @(posedge clk);
    snapshot();
    foreach (stale[i]) net_put(stale[i], 1 + 8 * i);
    repeat (400) @(posedge clk);
    check_unchanged("stale frames after recovery");
    check(!both_decisions_sent(16'd14) && !both_decisions_sent(16'd15), "batch 14 or 15 decided both ways");

    // COMMIT 16 reaches cards 0 and 1 only, the coordinator resets once card 1 has activated it and prepared 17
    for (int c = 0; c < N; c++) begin
      set_builder(c, B_PREPARED, 16'd16);
      set_next(c, B_PREPARED, 16'd17);
    end
    for (int c = 0; c < N; c++) late_before[c] = late_count[c];
    drop_commit_to = 4'b1100;
    run_start(16'd16);
    n = 0;
    while (card_decision[1][16] == 0 && n < 40000) begin
      @(posedge clk);
      n++;
    end
    check(card_decision[1][16] == 1, "batch 16: card 1 did not activate");
    t = commit_time_sent(16'd16);
    while (bst[1] != B_PREPARED) @(posedge clk);
    reset_card(0, 3);
    drop_commit_to = '0;
    set_builder(0, B_PREPARED, 16'd17);
    set_next(0, B_IDLE, 16'd0);
    check(card_decision[2][16] == 0 && card_decision[3][16] == 0, "batch 16: COMMIT reached card 2 or 3");
    repeat (10) @(posedge clk);
    run_start(16'd17);
    wait_coord_idle(80000);
    wait_time(commit_time_sent(16'd17));
    check_activation(16'd16, 4'b1110, t, 4'b1100);
    check(late_count[2] > late_before[2] && late_count[3] > late_before[3], "batch 16: cards 2 and 3 were not late");
    check_activation(16'd17, '1, commit_time_sent(16'd17), '0);

    // recovery does not wait for a dead card, and the decision completes when it comes back
    reset_card(0, 3);
    for (int c = 0; c < N; c++) set_builder(c, B_PREPARED, 16'd18);
    @(negedge clk);
    rst_n[3] = 1'b0;
    repeat (10) @(posedge clk);
    run_start(16'd18);
    repeat (3 * 3000 + 2000) @(posedge clk);
    check(!coord_status[0][6] && coord_status[0][9] && coord_silent[0] == 16'h0008 && recovery_wait_count[0] >= 3,
          $sformatf("recovery without card 3: status %h, silent %h, %0d waiting interrupts", coord_status[0], coord_silent[0],
                    recovery_wait_count[0]));
    check(card_decision[0][18] == 0 && card_decision[1][18] == 0, "batch 18 decided while card 3 was silent");
    @(negedge clk);
    rst_n[3] = 1'b1;
    set_builder(3, B_IDLE, 16'd0);
    wait_coord_idle(80000);
    check_decided(16'd18, 4'b0111, 2);
    check(coord_status[0][31:16] == 16'd18 && coord_status[0][5:4] == DECISION_ABORT, "batch 18: outcome");

    // the last VOTE and an ACK of the PREPARE arrive back to back, and the ACK is read while the COMMIT is queued
    begin
      frame_t vote[N];
      frame_t ack;
      bit [N-1:0] have_vote;
      bit have_ack;
      loss_pct = 0;
      dup_pct = 0;
      hold_0 = 1;
      for (int c = 0; c < N; c++) set_builder(c, B_PREPARED, 16'd19);
      run_start(16'd19);
      repeat (300) @(posedge clk);
      @(negedge clk);
      have_vote = '0;
      have_ack = 0;
      for (int i = 0; i < NET; i++) begin
        if (net_used[i] && net_frame[i].header.dst == 0) begin
          if (net_frame[i].header.kind == FRM_VOTE) begin
            vote[net_frame[i].header.src] = net_frame[i];
            have_vote[net_frame[i].header.src] = 1;
          end else if (net_frame[i].header.kind == FRM_ACK && net_frame[i].header.src == 1) begin
            ack = net_frame[i];
            have_ack = 1;
          end
          net_used[i] = 0;
        end
      end
      check(have_vote == 4'b1110 && have_ack, $sformatf("batch 19: votes %b and ACK %b held for card 0", have_vote, have_ack));
      for (int c = 1; c < N; c++) begin
        burst_frame.push_back(vote[c]);
        burst_space.push_back(6);
      end
      burst_frame.push_back(ack);
      burst_space.push_back(6);
      hold_0 = 0;
      wait_coord_idle(20000);
      check(commit_time_sent(16'd19) != '0, "no COMMIT 19 on the fabric");
      repeat (6000) @(posedge clk);
      check_decided(16'd19, '1, 1);
      loss_pct = 10;
      dup_pct = 10;
    end

    // batch 8028h is aborted, then two coordinator resets in a row each find only its ABORT
    begin
      logic [BATCH_W-1:0] aborted;
      int first;
      int abort_at;
      int prepare_at;
      aborted = 16'h8028;
      reset_all();
      for (int c = 0; c < N; c++) set_builder(c, B_PREPARED, aborted);
      set_builder(2, B_FAILED, aborted);
      run_start(aborted);
      wait_coord_idle(60000);
      repeat (50) @(posedge clk);
      check_decided(aborted, '1, 2);

      // first recovery, started for the aborted batch itself
      reset_card(0, 3);
      set_builder(0, B_IDLE, 16'd0);
      repeat (10) @(posedge clk);
      first = sent_frame.size();
      run_start(aborted);
      wait_coord_idle(80000);
      check(find_sent(FRM_ABORT, aborted, first) >= 0, "first recovery: ABORT 8028h not sent again");
      check(find_sent(FRM_COMMIT, aborted, first) < 0 && find_sent(FRM_PREPARE, aborted, first) < 0,
            "first recovery: COMMIT or PREPARE 8028h sent");
      check(coord_status[0][31:16] == aborted && coord_status[0][5:4] == DECISION_ABORT, "first recovery: outcome");

      // second recovery, which must not take the previous recovery's batch as newer than the report
      reset_card(0, 3);
      for (int c = 0; c < N; c++) set_builder(c, B_PREPARED, aborted + 16'd1);
      repeat (10) @(posedge clk);
      first = sent_frame.size();
      run_start(aborted + 16'd1);
      wait_coord_idle(80000);
      abort_at = find_sent(FRM_ABORT, aborted, first);
      prepare_at = find_sent(FRM_PREPARE, aborted + 16'd1, first);
      check(abort_at >= 0 && prepare_at > abort_at,
            $sformatf("second recovery: ABORT 8028h at %0d, PREPARE 8029h at %0d", abort_at, prepare_at));
      check(find_sent(FRM_COMMIT, aborted, first) < 0, "second recovery: COMMIT 8028h sent");
      t = commit_time_sent(aborted + 16'd1);
      check(t != '0, "no COMMIT 8029h on the fabric");
      wait_time(t);
      check_activation(aborted + 16'd1, '1, t, '0);
      check_decided(aborted, '1, 2);
      check(!both_decisions_sent(aborted), "batch 8028h decided both ways");
    end

    reset_all();
    ack_tests();
    reset_all();
    recovery_tests();
    reset_all();
    lag_tests();
    reset_all();
  endtask

  // a card that does not acknowledge a decision no longer holds up the coordinator
  task automatic ack_tests();
    logic [TIME_W-1:0] t50;
    int first;
    int same;
    int other;
    int n;
    int timeouts;
    int protocol_before;
    logic epoch_3;

    ack_wait = 32'd2000;
    coord_mask = 16'hf;

    // card 3 votes YES on 50, misses the COMMIT and is held in reset across it
    for (int c = 0; c < N; c++) begin
      set_builder(c, B_PREPARED, 16'd50);
      set_next(c, B_PREPARED, 16'd51);
    end
    set_next(3, B_IDLE, 16'd0);
    timeouts = ack_timeout_count[0];
    drop_commit_to = 4'b1000;
    run_start(16'd50);
    n = 0;
    while (coord_status[0][2:0] != 3'd4 && n < 20000) begin
      @(posedge clk);
      n++;
    end
    check(coord_status[0][2:0] == 3'd4, "batch 50: coordinator never decided");
    @(negedge clk);
    rst_n[3] = 1'b0;
    drop_commit_to = '0;
    first = sent_frame.size();
    wait_coord_idle(20000);
    repeat (2) @(posedge clk);
    t50 = commit_time_sent(16'd50);
    check(coord_status[0][5:4] == DECISION_COMMIT && coord_status[0][8] && coord_status[0][31:16] == 16'd50,
          $sformatf("batch 50: coordinator status %h, expected a commit finished by the acknowledgement timeout", coord_status[0]));
    check(coord_unacked[0] == 16'h0008, $sformatf("batch 50: unacknowledged cards %h, expected card 3", coord_unacked[0]));
    check(ack_timeout_count[0] == timeouts + 1, "batch 50: no acknowledgement-timeout interrupt");
    wait_time(t50);
    check_activation(16'd50, 4'b0111, t50, '0);
    while (bst[0] != B_PREPARED || bst[1] != B_PREPARED || bst[2] != B_PREPARED) @(posedge clk);

    // batch 51 without card 3, which keeps getting COMMIT 50 and nothing else
    for (int c = 0; c < 3; c++) set_next(c, B_PREPARED, 16'd52);
    coord_mask = 16'h7;
    run_start(16'd51);
    wait_coord_idle(20000);
    wait_time(commit_time_sent(16'd51));
    check_activation(16'd51, 4'b0111, commit_time_sent(16'd51), '0);
    check(!coord_status[0][8] && coord_unacked[0] == 16'h0008, "batch 51: card 3 no longer shown as unacknowledged");
    repeat (4 * LINK_TIMEOUT) @(posedge clk);
    count_sent_to(3, first, FRM_COMMIT, 16'd50, t50, same, other);
    check(same >= 4 && other == 0, $sformatf("card 3: %0d copies of COMMIT 50 and %0d other frames while it lags", same, other));

    // card 3 in the mask while it lags counts as a NACK, so 52 aborts without asking it
    for (int c = 0; c < 3; c++) set_next(c, B_IDLE, 16'd0);
    coord_mask = 16'hf;
    first = sent_frame.size();
    run_start(16'd52);
    wait_coord_idle(20000);
    repeat (50) @(posedge clk);
    check_decided(16'd52, 4'b0111, 2);
    check(coord_votes[0][16 + 3] && !coord_votes[0][3], $sformatf("batch 52: votes %h, card 3 not counted as a NACK", coord_votes[0]));
    count_sent_to(3, first, FRM_COMMIT, 16'd50, t50, same, other);
    check(other == 0, $sformatf("batch 52: %0d frames other than COMMIT 50 sent to card 3", other));

    // card 3 returns with a new incarnation, takes COMMIT 50 for a batch it lost and acknowledges it
    protocol_before = protocol_count[3];
    epoch_3 = csr_epoch[3];
    @(negedge clk);
    rst_n[3] = 1'b1;
    set_builder(3, B_IDLE, 16'd0);
    n = 0;
    while (coord_unacked[0] != '0 && n < 4000) begin
      @(posedge clk);
      n++;
    end
    check(coord_unacked[0] == '0, "card 3 returned but still shown as unacknowledged");
    repeat (100) @(posedge clk);
    check(protocol_count[3] == protocol_before + 1 && card_decision[3][50] == 0 && csr_epoch[3] == epoch_3,
          "card 3: COMMIT 50 after its reset was not refused with the protocol interrupt");

    // every card takes part again
    for (int c = 0; c < N; c++) set_builder(c, B_PREPARED, 16'd53);
    run_start(16'd53);
    wait_coord_idle(20000);
    wait_time(commit_time_sent(16'd53));
    check_activation(16'd53, '1, commit_time_sent(16'd53), '0);
    check(!coord_status[0][8] && coord_unacked[0] == '0, "batch 53: a card shown as unacknowledged");

    // card 3 is dead before 54 is prepared, the vote times out and the ABORT is never acknowledged
    for (int c = 0; c < 3; c++) begin
      set_builder(c, B_PREPARED, 16'd54);
      set_next(c, B_PREPARED, 16'd55);
    end
    @(negedge clk);
    rst_n[3] = 1'b0;
    set_builder(3, B_IDLE, 16'd0);
    timeouts = ack_timeout_count[0];
    first = sent_frame.size();
    run_start(16'd54);
    wait_coord_idle(20000);
    repeat (2) @(posedge clk);
    check(coord_status[0][5:4] == DECISION_ABORT && coord_status[0][7] && coord_status[0][8],
          $sformatf("batch 54: coordinator status %h, expected an abort by both timeouts", coord_status[0]));
    check(coord_unacked[0] == 16'h0008 && ack_timeout_count[0] == timeouts + 1, "batch 54: card 3 not reported");
    repeat (50) @(posedge clk);
    check_decided(16'd54, 4'b0111, 2);

    // card 3 returns idle, takes the ABORT and holds it, and 55 commits everywhere
    @(negedge clk);
    rst_n[3] = 1'b1;
    n = 0;
    while (coord_unacked[0] != '0 && n < 4000) begin
      @(posedge clk);
      n++;
    end
    check(coord_unacked[0] == '0, "card 3 did not acknowledge ABORT 54 after it returned");
    repeat (20) @(posedge clk);
    check(part_status[3][6] && part_status[3][1:0] == DECISION_ABORT && part_status[3][31:16] == 16'd54,
          $sformatf("card 3: status %h after ABORT 54, expected the abort held", part_status[3]));
    set_builder(3, B_PREPARED, 16'd55);
    run_start(16'd55);
    wait_coord_idle(20000);
    wait_time(commit_time_sent(16'd55));
    check_activation(16'd55, '1, commit_time_sent(16'd55), '0);
    check(card_decision[3][54] == 0, "card 3 applied ABORT 54 to batch 55");

    ack_wait = '0;
  endtask

  // the participant against the coordinator modelled here
  task automatic modelled_tests();
    logic [TIME_W-1:0] t;
    int delivered;
    int protocol_before[N];
    frame_t dup;
    bit [N-1:0] cards;
    cards = '1;

    // prepare, votes, commit
    for (int c = 0; c < N; c++) set_builder(c, B_PREPARED, 16'd30);
    tbc_replied = '0;
    for (int c = 0; c < N; c++) tbc_send(c, FRM_PREPARE, 16'd30, '0);
    tbc_wait_acked(cards, 20000);
    repeat (600) @(posedge clk);
    for (int c = 0; c < N; c++) begin
      check(tbc_replied[c] && tbc_reply_kind[c] == FRM_VOTE && tbc_reply[c].batch == 16'd30 && tbc_reply[c].vote == VOTE_YES,
            $sformatf("card %0d: no YES vote for 30", c));
    end
    t = reg_time + 64'd3000;
    for (int c = 0; c < N; c++) tbc_send(c, FRM_COMMIT, 16'd30, t);
    tbc_wait_acked(cards, 20000);
    wait_time(t);
    check_activation(16'd30, cards, t, '0);

    // the same COMMIT again as a repeat and as a new message
    snapshot();
    for (int c = 0; c < N; c++) protocol_before[c] = protocol_count[c];
    dup = tbc_msg[1];
    tbc_frame(1, FRM_COMMIT, tbc_tx_seq[1], '0, dup);
    tbc_send(1, FRM_COMMIT, 16'd30, t);
    tbc_wait_acked(cards, 20000);
    repeat (100) @(posedge clk);
    check_unchanged("repeated COMMIT");
    check(protocol_count[1] == protocol_before[1], "repeated COMMIT raised the protocol interrupt");

    // decisions for another batch raise the protocol interrupt and change nothing
    set_builder(2, B_PREPARED, 16'd31);
    snapshot();
    tbc_send(2, FRM_COMMIT, 16'd33, reg_time + 64'd100);
    tbc_wait_acked(cards, 20000);
    repeat (300) @(posedge clk);
    check(protocol_count[2] == protocol_before[2] + 1, "COMMIT for another batch: no protocol interrupt");
    check_unchanged("COMMIT for another batch");
    tbc_send(2, FRM_ABORT, 16'd30, '0);
    tbc_wait_acked(cards, 20000);
    repeat (100) @(posedge clk);
    check(protocol_count[2] == protocol_before[2] + 2, "ABORT of a committed batch: no protocol interrupt");
    check_unchanged("ABORT of a committed batch");

    // an ABORT that arrives while the builder discards is held until failed rises
    set_builder(1, B_DISCARD, 16'd31);
    tbc_send(1, FRM_ABORT, 16'd31, '0);
    tbc_wait_acked(cards, 20000);
    repeat (300) @(posedge clk);
    check(card_decision[1][31] == 0 && part_status[1][6], "card 1 did not hold the ABORT of 31");
    @(negedge clk);
    set_builder(1, B_FAILED, 16'd31);
    repeat (5) @(posedge clk);
    check(card_decision[1][31] == 2, "card 1 did not apply the held ABORT of 31");
    tbc_send(2, FRM_ABORT, 16'd31, '0);
    tbc_wait_acked(cards, 20000);
    repeat (30) @(posedge clk);
    check(card_decision[2][31] == 2, "card 2 did not abort 31");

    // frames offered during reset are ignored
    delivered = tbc_delivered[3];
    @(negedge clk);
    rst_n[3] = 1'b0;
    offer_in_reset = 1;
    for (int i = 0; i < 3; i++) begin
      tbc_frame(3, FRM_STATUS_REQ, tbc_tx_seq[3] + SEQ_W'(i + 1), '0, '0);
      repeat (GAP + 1) @(posedge clk);
    end
    check(tx_valid[3] == 1'b0, "card 3 transmits in reset");
    offer_in_reset = 0;

    // a STATUS request offered in the first cycle out of reset waits for ready, then is answered once
    // without a retransmission
    begin
      frame_t request;
      int taken_at;
      int retransmits;
      loss_pct = 0;
      dup_pct = 0;
      max_delay = 4;
      retransmits = tbc_retransmits[3];
      @(negedge clk);
      rst_n[3] = 1'b1;
      tbc_tx_seq[3] = tbc_tx_seq[3] + 1'b1;
      request = '0;
      request.header.kind = FRM_STATUS_REQ;
      request.header.src = CARD_W'(TB_CARD);
      request.header.dst = CARD_W'(3);
      request.header.seq = tbc_tx_seq[3];
      request.incarnation = tbc_inc;
      request.peer_incarnation = tbc_peer_inc[3];
      tbc_msg[3] = request;
      tbc_pending[3] = 1;
      tbc_sent_at[3] = cycle;
      direct_frame[3].push_back(request);
      taken_at = -1;
      for (int n = 0; n < 8; n++) begin
        check(rx_ready[3] == (n >= 2), $sformatf("card 3: frame ready %b in cycle %0d out of reset", rx_ready[3], n + 1));
        @(posedge clk);
        if (rx_valid[3] && rx_ready[3] && taken_at < 0) taken_at = n + 1;
        @(negedge clk);
      end
      check(taken_at == 3, $sformatf("card 3: request taken in cycle %0d out of reset, expected 3", taken_at));
      tbc_wait_acked(4'b1000, 20000);
      repeat (300) @(posedge clk);
      check(tbc_retransmits[3] == retransmits, "card 3: the request offered after reset needed a retransmission");
      check(tbc_delivered[3] == delivered + 1, $sformatf("card 3: %0d replies after reset, expected 1", tbc_delivered[3] - delivered));
      check(tbc_reply_kind[3] == FRM_STATUS && tbc_reply[3].last_decision == DECISION_NONE, "card 3: STATUS after reset");
      loss_pct = 10;
      dup_pct = 10;
      max_delay = 30;
    end
  endtask

  // a card's reply to the modelled coordinator, or none within the limit
  task automatic tbc_wait_reply(int c, int limit, output bit got);
    int t0;
    t0 = cycle;
    while (!tbc_replied[c] && cycle - t0 < limit) @(posedge clk);
    got = tbc_replied[c];
  endtask

  task automatic tbc_decide(int c, frame_kind_e kind, logic [BATCH_W-1:0] batch, logic [TIME_W-1:0] t);
    tbc_send(c, kind, batch, t);
    tbc_wait_acked(1 << c, 20000);
    repeat (40) @(posedge clk);
  endtask

  // when the participant answers a PREPARE, and what its frames report
  task automatic vote_tests();
    bit got;
    int protocol_before[N];
    logic [TIME_W-1:0] t;

    for (int c = 0; c < N; c++) protocol_before[c] = protocol_count[c];

    // failed batch, the NACK carries the builder's reason
    fail_reason[1] = FAIL_HEIGHT;
    set_builder(1, B_FAILED, 16'd56);
    tbc_replied = '0;
    tbc_send(1, FRM_PREPARE, 16'd56, '0);
    tbc_wait_reply(1, 2000, got);
    check(got && tbc_reply_kind[1] == FRM_VOTE && tbc_reply[1].batch == 16'd56 && tbc_reply[1].vote == VOTE_NACK
          && tbc_reply[1].reason == FAIL_HEIGHT && tbc_reply[1].state == BATCH_FAILED,
          $sformatf("card 1: vote on failed 56 %0d reason %0d state %0d, expected NACK reason %0d state %0d", tbc_reply[1].vote,
                    tbc_reply[1].reason, tbc_reply[1].state, FAIL_HEIGHT, BATCH_FAILED));
    tbc_decide(1, FRM_ABORT, 16'd56, '0);
    check(card_decision[1][56] == 2, "card 1 did not abort 56");
    fail_reason[1] = FAIL_POOL;

    // building, then prepared
    set_builder(2, B_BUILDING, 16'd57);
    tbc_replied = '0;
    tbc_send(2, FRM_PREPARE, 16'd57, '0);
    tbc_wait_acked(1 << 2, 20000);
    tbc_wait_reply(2, 600, got);
    check(!got, "card 2 voted on 57 while its builder was building");
    @(negedge clk);
    set_builder(2, B_PREPARED, 16'd57);
    tbc_wait_reply(2, 2000, got);
    check(got && tbc_reply[2].batch == 16'd57 && tbc_reply[2].vote == VOTE_YES && tbc_reply[2].reason == FAIL_NONE,
          "card 2: no YES vote on 57 once prepared");

    // the next PREPARE while the commit is armed, answered only once the builder shows that batch
    linger[2] = 1'b1;
    t = reg_time + 64'd4000;
    tbc_decide(2, FRM_COMMIT, 16'd57, t);
    set_next(2, B_BUILDING, 16'd58);
    tbc_replied = '0;
    tbc_send(2, FRM_PREPARE, 16'd58, '0);
    tbc_wait_acked(1 << 2, 20000);
    check(part_status[2][2] && part_status[2][3], "card 2: commit of 57 not armed with the PREPARE of 58 open");
    wait_time(t);
    check(card_decision[2][57] == 1, "card 2 did not activate 57");
    tbc_wait_reply(2, 600, got);
    check(!got, $sformatf("card 2 answered the PREPARE of 58 with vote %0d state %0d while building it", tbc_reply[2].vote,
                          tbc_reply[2].state));
    @(negedge clk);
    set_builder(2, B_PREPARED, 16'd58);
    tbc_wait_reply(2, 2000, got);
    check(got && tbc_reply[2].batch == 16'd58 && tbc_reply[2].vote == VOTE_YES, "card 2: no YES vote on 58 after the flip");
    tbc_decide(2, FRM_ABORT, 16'd58, '0);
    check(card_decision[2][58] == 2, "card 2 did not abort 58");
    linger[2] = 1'b0;

    // an ABORT of the next batch while a commit is armed is held and follows the flip
    protocol_before[1] = protocol_count[1];
    linger[1] = 1'b1;
    set_builder(1, B_PREPARED, 16'd20);
    t = reg_time + 64'd4000;
    tbc_decide(1, FRM_COMMIT, 16'd20, t);
    set_next(1, B_FAILED, 16'd21);
    tbc_decide(1, FRM_ABORT, 16'd21, '0);
    check(part_status[1][2] && part_status[1][6] && part_status[1][31:16] == 16'd21,
          $sformatf("card 1: status %h, ABORT 21 not held while COMMIT 20 is armed", part_status[1]));
    wait_time(t);
    repeat (100) @(posedge clk);
    check(card_decision[1][20] == 1 && card_decision[1][21] == 2, "card 1: COMMIT 20 and the held ABORT 21 not both taken");
    check(protocol_count[1] == protocol_before[1], "card 1: ABORT 21 while COMMIT 20 was armed raised the protocol interrupt");
    linger[1] = 1'b0;
    repeat (40) @(posedge clk);

    // the builder holds another undecided batch, NACK at once
    set_builder(1, B_PREPARED, 16'd60);
    tbc_replied = '0;
    tbc_send(1, FRM_PREPARE, 16'd59, '0);
    tbc_wait_reply(1, 600, got);
    check(got && tbc_reply[1].batch == 16'd59 && tbc_reply[1].vote == VOTE_NACK && tbc_reply[1].reason == FAIL_NONE
          && tbc_reply[1].state == BATCH_PREPARED, "card 1: no NACK on 59 while holding 60");
    tbc_decide(1, FRM_ABORT, 16'd59, '0);
    check(protocol_count[1] == protocol_before[1] + 1 && !part_status[1][6],
          "card 1: ABORT of 59 while holding 60 not refused with the protocol interrupt");
    tbc_decide(1, FRM_ABORT, 16'd60, '0);
    check(card_decision[1][60] == 2, "card 1 did not abort 60");

    // idle, the batch may still be written, so no vote and a later ABORT is held
    repeat (40) @(posedge clk);
    check(bst[1] == B_IDLE, "card 1 builder not idle");
    protocol_before[1] = protocol_count[1];
    tbc_replied = '0;
    tbc_send(1, FRM_PREPARE, 16'd61, '0);
    tbc_wait_acked(1 << 1, 20000);
    tbc_wait_reply(1, 600, got);
    check(!got, "card 1 voted on 61 with an idle builder");
    tbc_decide(1, FRM_ABORT, 16'd61, '0);
    check(part_status[1][6] && part_status[1][31:16] == 16'd61 && part_status[1][1:0] == DECISION_ABORT,
          $sformatf("card 1: status %h, the ABORT of 61 not held", part_status[1]));
    check(protocol_count[1] == protocol_before[1], "card 1: the ABORT of 61 raised the protocol interrupt");
    check(card_decision[1][61] == 0, "card 1 applied the held ABORT of 61 early");
    @(negedge clk);
    set_builder(1, B_BUILDING, 16'd61);
    repeat (100) @(posedge clk);
    @(negedge clk);
    set_builder(1, B_FAILED, 16'd61);
    repeat (10) @(posedge clk);
    check(card_decision[1][61] == 2 && !part_status[1][6], "card 1 did not apply the held ABORT of 61 once the builder showed it");

    // idle, then building, then failed
    repeat (40) @(posedge clk);
    check(bst[2] == B_IDLE, "card 2 builder not idle");
    tbc_replied = '0;
    tbc_send(2, FRM_PREPARE, 16'd62, '0);
    tbc_wait_acked(1 << 2, 20000);
    tbc_wait_reply(2, 600, got);
    check(!got, "card 2 voted on 62 with an idle builder");
    @(negedge clk);
    set_builder(2, B_BUILDING, 16'd62);
    tbc_wait_reply(2, 300, got);
    check(!got, "card 2 voted on 62 while building it");
    @(negedge clk);
    set_builder(2, B_FAILED, 16'd62);
    tbc_wait_reply(2, 2000, got);
    check(got && tbc_reply[2].vote == VOTE_NACK && tbc_reply[2].reason == FAIL_POOL, "card 2: no NACK with reason on failed 62");
    tbc_decide(2, FRM_ABORT, 16'd62, '0);
    check(card_decision[2][62] == 2, "card 2 did not abort 62");

    // a STATUS reports the builder's state as BATCH_STATUS does, with no batch while none is shown
    repeat (40) @(posedge clk);
    @(negedge clk);
    set_builder(2, B_REPLAY, 16'd63);
    replay_left[2] = 1000000;
    tbc_replied = '0;
    tbc_send(2, FRM_STATUS_REQ, '0, '0);
    tbc_wait_reply(2, 2000, got);
    check(got && tbc_reply_kind[2] == FRM_STATUS && tbc_reply[2].state == BATCH_REPLAY && tbc_reply[2].batch == '0
          && tbc_reply[2].vote == VOTE_NONE && tbc_reply[2].last_batch == 16'd62 && tbc_reply[2].last_decision == DECISION_ABORT,
          $sformatf("card 2: STATUS while replaying reports state %0d batch %0d", tbc_reply[2].state, tbc_reply[2].batch));
    @(negedge clk);
    set_builder(2, B_BUILDING, 16'd63);
    tbc_replied = '0;
    tbc_send(2, FRM_STATUS_REQ, '0, '0);
    tbc_wait_reply(2, 2000, got);
    check(got && tbc_reply[2].state == BATCH_BUILDING && tbc_reply[2].batch == '0,
          $sformatf("card 2: STATUS while building reports state %0d batch %0d", tbc_reply[2].state, tbc_reply[2].batch));
    @(negedge clk);
    set_builder(2, B_IDLE, 16'd0);
    for (int c = 0; c < N; c++) if (c != 1) check(protocol_count[c] == protocol_before[c], $sformatf("card %0d: protocol interrupt", c));
  endtask

  // frames from many peers to card 0, back to back at the frame port's full rate
  task automatic burst_tests();
    localparam int PEERS = 11;
    localparam int FRAMES = 400;
    int peer_id[PEERS] = '{4, 5, 6, 7, 8, 10, 11, 12, 13, 14, 15};
    logic [CARDS-1:0][SEQ_W-1:0] seq;
    logic [CARDS-1:0][SEQ_W-1:0] last_data;
    bit [CARDS-1:0] has_data;
    int expect_src[$];
    int expect_seq[$];
    int offered;
    int delivered;
    int t0;
    logic [SEQ_W-1:0] status_seq;

    seq = '0;
    has_data = '0;
    acked_by_0 = '0;
    offered = 0;
    delivered = 0;
    for (int k = 0; k < FRAMES; k++) begin
      frame_t f;
      int p;
      p = peer_id[$urandom_range(PEERS - 1)];
      f = '0;
      f.header.src = CARD_W'(p);
      f.header.dst = CARD_W'(0);
      f.incarnation = 64'h0000_0000_0050_0001 + 64'(2 * p);
      f.peer_incarnation = g_card[0].u_tpc.incarnation_q;
      if ($urandom_range(3) == 0) begin
        f.header.kind = FRM_ACK;
        f.header.ack_seq = SEQ_W'($urandom_range(1, 50));
      end else begin
        seq[p] = seq[p] + 1'b1;
        f.header.kind = $urandom_range(1) ? FRM_VOTE : FRM_STATUS;
        f.header.seq = seq[p];
        f.info.batch = BATCH_W'($urandom);
        f.time_ns = {$urandom, $urandom};
        last_data[p] = seq[p];
        has_data[p] = 1'b1;
        expect_src.push_back(p);
        expect_seq.push_back(seq[p]);
      end
      burst_frame.push_back(f);
      burst_space.push_back(6);
    end

    // every data frame delivered in order, checked as it leaves the link
    t0 = cycle;
    fork
      begin
        while (cycle - t0 < FRAMES * 6 + 200) begin
          @(posedge clk);
          if (rx_valid[0]) offered++;
          if (g_card[0].u_tpc.deliver_valid) begin
            automatic frame_t d = g_card[0].u_tpc.deliver_frame;
            delivered++;
            if (expect_src.size() == 0) begin
              check(0, $sformatf("burst: unexpected delivery from %0d seq %0d", d.header.src, d.header.seq));
            end else begin
              automatic int es = expect_src.pop_front();
              automatic int eq = expect_seq.pop_front();
              check(d.header.src == CARD_W'(es) && d.header.seq == SEQ_W'(eq),
                    $sformatf("burst: delivered %0d seq %0d, expected %0d seq %0d", d.header.src, d.header.seq, es, eq));
            end
          end
        end
      end
    join
    check(offered == FRAMES, $sformatf("burst: %0d frames offered, expected %0d", offered, FRAMES));
    check(expect_src.size() == 0, $sformatf("burst: %0d data frames not delivered", expect_src.size()));
    check(g_card[0].u_tpc.u_chk.rx_dropped == 0, $sformatf("burst: %0d frames dropped", g_card[0].u_tpc.u_chk.rx_dropped));
    if (verbose) $display("burst: %0d frames offered, %0d delivered", offered, delivered);

    // the newest number from every peer is acknowledged
    repeat (600) @(posedge clk);
    for (int i = 0; i < PEERS; i++) begin
      automatic int p = peer_id[i];
      if (has_data[p]) begin
        check(acked_by_0[p] && ack_from_0[p] == last_data[p],
              $sformatf("burst: peer %0d last acknowledged %0d, expected %0d", p, ack_from_0[p], last_data[p]));
      end
    end

    // an ACK of the previous STATUS read before the next STATUS is queued leaves the new one outstanding
    for (int space = 4; space <= 12; space++) begin
      frame_t request, ack;
      tbc_mute = 1;
      tbc_send(0, FRM_STATUS_REQ, '0, '0);
      tbc_wait_acked(1, 2000);
      t0 = cycle;
      while (!g_card[0].u_tpc.link_pending[TB_CARD] && cycle - t0 < 200) @(posedge clk);
      while (tbc_rx_seq[0] != g_card[0].u_tpc.u_link.tx_seq_q[TB_CARD] && cycle - t0 < 400) @(posedge clk);
      status_seq = tbc_rx_seq[0];
      check(g_card[0].u_tpc.link_pending[TB_CARD] && status_seq != '0, $sformatf("spacing %0d: no STATUS outstanding", space));

      tbc_tx_seq[0] = tbc_tx_seq[0] + 1'b1;
      request = '0;
      request.header.kind = FRM_STATUS_REQ;
      request.header.src = CARD_W'(TB_CARD);
      request.header.seq = tbc_tx_seq[0];
      request.incarnation = tbc_inc;
      request.peer_incarnation = tbc_peer_inc[0];
      ack = request;
      ack.header.kind = FRM_ACK;
      ack.header.seq = '0;
      ack.header.ack_seq = status_seq;
      tbc_msg[0] = request;
      tbc_pending[0] = 1;
      tbc_sent_at[0] = cycle;
      @(negedge clk);
      burst_frame.push_back(request);
      burst_space.push_back(space);
      burst_frame.push_back(ack);
      burst_space.push_back(6);
      tbc_wait_acked(1, 2000);
      repeat (40) @(posedge clk);
      check(g_card[0].u_tpc.link_pending[TB_CARD], $sformatf("spacing %0d: the ACK of STATUS %0d cleared the next one", space, status_seq));

      t0 = cycle;
      while (tbc_rx_seq[0] == status_seq && cycle - t0 < 400) @(posedge clk);
      check(tbc_rx_seq[0] == status_seq + 1'b1, $sformatf("spacing %0d: STATUS %0d never arrived", space, status_seq + 1'b1));
      tbc_mute = 0;
      tbc_frame(0, FRM_ACK, '0, tbc_rx_seq[0], '0);
      t0 = cycle;
      while (g_card[0].u_tpc.link_pending[TB_CARD] && cycle - t0 < 400) @(posedge clk);
      check(!g_card[0].u_tpc.link_pending[TB_CARD], $sformatf("spacing %0d: STATUS not cleared by its ACK", space));
    end
    tbc_mute = 0;
  endtask


  // a batch number used again starts with a clean reference
  task automatic forget(logic [BATCH_W-1:0] batch);
    for (int c = 0; c < N; c++) card_decision[c][batch % MAX_BATCH] = 0;
    batch_decision[batch % MAX_BATCH] = 0;
  endtask

  // activation in max(r + 7, c_T) for a COMMIT offered in cycle r, late exactly when c_T is earlier
  task automatic check_exact(int c, logic [BATCH_W-1:0] batch, logic [TIME_W-1:0] t, int r, int after, string what);
    int b;
    int flip_at;
    logic [TIME_W-1:0] flip_time;
    bit late;
    b = batch % MAX_BATCH;
    flip_at = card_flip_cycle[c][b];
    flip_time = card_time[c][b];
    late = last_late_cycle[c] == flip_at + 1;
    check(card_decision[c][b] == 1, $sformatf("%s: card %0d did not activate %0d", what, c, batch));
    if (card_decision[c][b] == 1) begin
      check(flip_time >= t, $sformatf("%s: card %0d flipped at time %0d before %0d", what, c, flip_time, t));
      check(flip_at >= r + after, $sformatf("%s: card %0d flipped in cycle %0d, frame taken in %0d", what, c, flip_at, r));
      check(flip_at == r + after || flip_time - 64'd2 < t,
            $sformatf("%s: card %0d flipped in cycle %0d at time %0d, expected the first cycle at or past %0d", what, c, flip_at,
                      flip_time, t));
      check(late == (flip_time - 64'd2 >= t), $sformatf("%s: card %0d late interrupt %0b at time %0d for %0d", what, c, late,
                                                        flip_time, t));
    end
  endtask

  // recovery waits for a cut card that may hold the COMMIT, and software can take a card out of the mask
  task automatic recovery_tests();
    logic [TIME_W-1:0] t;
    int first;
    int same;
    int other;
    int n;
    int waits;
    int dropped_from;
    int late_before[N];

    // COMMIT 22 reaches card 1 only, the coordinator is reset, and card 1 is cut off while recovery runs
    for (int c = 0; c < N; c++) begin
      set_builder(c, B_PREPARED, 16'd22);
      set_next(c, B_PREPARED, 16'd23);
      late_before[c] = late_count[c];
    end
    drop_commit_to = 4'b1100;
    run_start(16'd22);
    n = 0;
    while (card_decision[1][22] == 0 && n < 40000) begin
      @(posedge clk);
      n++;
    end
    check(card_decision[1][22] == 1, "batch 22: card 1 did not activate");
    t = commit_time_sent(16'd22);
    cut = 4'b0010;
    reset_card(0, 3);
    drop_commit_to = '0;
    set_builder(0, B_PREPARED, 16'd23);
    set_next(0, B_IDLE, 16'd0);
    check(card_decision[2][22] == 0 && card_decision[3][22] == 0, "batch 22: COMMIT reached card 2 or 3");
    repeat (10) @(posedge clk);
    first = sent_frame.size();
    waits = recovery_wait_count[0];
    run_start(16'd23);
    repeat (3 * 3000 + 500) @(posedge clk);
    check(coord_status[0][2:0] == 3'd1 && coord_status[0][9] && coord_silent[0] == 16'h0002,
          $sformatf("batch 22: recovery with card 1 cut, status %h silent %h", coord_status[0], coord_silent[0]));
    check(recovery_wait_count[0] >= waits + 2, "batch 22: no recovery-wait interrupt");
    check(find_sent(FRM_ABORT, 16'd22, first) < 0, "batch 22: ABORT sent while card 1 was silent");
    check(card_decision[2][22] == 0 && card_decision[3][22] == 0, "batch 22: decided while card 1 was silent");

    // the link comes back, card 1 reports the COMMIT and every card activates 22
    cut = '0;
    wait_coord_idle(80000);
    check(!coord_status[0][9] && coord_silent[0] == '0, "batch 22: recovery still shown waiting");
    wait_time(commit_time_sent(16'd23));
    check_activation(16'd22, 4'b1110, t, 4'b1100);
    check(late_count[2] > late_before[2] && late_count[3] > late_before[3], "batch 22: cards 2 and 3 were not late");
    check(!both_decisions_sent(16'd22), "batch 22 decided both ways");
    check_activation(16'd23, '1, commit_time_sent(16'd23), '0);

    // card 3 is held in reset through recovery until software takes it out of the mask
    reset_card(0, 3);
    for (int c = 0; c < 3; c++) set_builder(c, B_PREPARED, 16'd24);
    @(negedge clk);
    rst_n[3] = 1'b0;
    set_builder(3, B_IDLE, 16'd0);
    repeat (10) @(posedge clk);
    first = sent_frame.size();
    run_start(16'd24);
    repeat (2 * 3000 + 500) @(posedge clk);
    check(coord_status[0][2:0] == 3'd1 && coord_silent[0] == 16'h0008, $sformatf("batch 24: recovery status %h silent %h",
                                                                                  coord_status[0], coord_silent[0]));
    coord_mask = 16'h7;
    repeat (16) @(posedge clk);
    dropped_from = sent_frame.size();
    wait_coord_idle(80000);
    wait_time(commit_time_sent(16'd24));
    check_activation(16'd24, 4'b0111, commit_time_sent(16'd24), '0);
    count_sent_to(3, first, FRM_COMMIT, 16'd24, commit_time_sent(16'd24), same, other);
    check(same == 0 && find_sent(FRM_PREPARE, 16'd24, first) >= 0, "batch 24: card 3 was not left out");

    // the request to card 3 in flight when it left the mask is not retransmitted
    count_sent_to(3, dropped_from, FRM_STATUS_REQ, 16'd24, '0, same, other);
    check(same + other == 0, $sformatf("batch 24: %0d frames sent to card 3 after it left the mask", same + other));
    @(negedge clk);
    rst_n[3] = 1'b1;
    coord_mask = 16'hf;
    repeat (20) @(posedge clk);
  endtask

  // a lagging card is settled by the finished record, or discards its batch out of sync
  task automatic lag_tests();
    logic [TIME_W-1:0] t;
    int n;
    int late_before;
    int sync_before;
    int protocol_before;

    ack_wait = 32'd2000;
    coord_mask = 16'hf;

    // card 3 votes YES on 26 and is cut off before the COMMIT, so 26 finishes without it and card 3 lags
    for (int c = 0; c < N; c++) begin
      set_builder(c, B_PREPARED, 16'd26);
      set_next(c, B_PREPARED, 16'd27);
    end
    drop_commit_to = 4'b1000;
    run_start(16'd26);
    n = 0;
    while (coord_status[0][2:0] != 3'd4 && n < 20000) begin
      @(posedge clk);
      n++;
    end
    cut = 4'b1000;
    drop_commit_to = '0;
    wait_coord_idle(20000);
    check(coord_unacked[0] == 16'h0008, $sformatf("batch 26: unacknowledged cards %h, expected card 3", coord_unacked[0]));
    t = commit_time_sent(16'd26);
    wait_time(t);
    check_activation(16'd26, 4'b0111, t, '0);
    while (bst[0] != B_PREPARED || bst[1] != B_PREPARED || bst[2] != B_PREPARED) @(posedge clk);
    for (int c = 0; c < 3; c++) set_next(c, B_PREPARED, 16'd28);

    // 27 counts the lagging card 3 as a NACK and aborts on cards 0 to 2
    run_start(16'd27);
    wait_coord_idle(20000);
    repeat (50) @(posedge clk);
    check_decided(16'd27, 4'b0111, 2);

    // the link comes back: card 3 activates 26 late, builds 27 and learns that 27 aborted
    late_before = late_count[3];
    sync_before = out_of_sync_count[3];
    protocol_before = protocol_count[3];
    cut = '0;
    n = 0;
    while (!(bst[3] == B_PREPARED && bnum[3] == 16'd27) && card_decision[3][27] == 0 && n < 20000) begin
      @(posedge clk);
      n++;
    end
    set_next(3, B_PREPARED, 16'd28);
    n = 0;
    while (card_decision[3][27] == 0 && n < 20000) begin
      @(posedge clk);
      n++;
    end
    check(card_decision[3][26] == 1 && late_count[3] > late_before, "card 3 did not activate 26 late after its lag");
    check(card_decision[3][27] == 2, "card 3 did not abort 27 after its lag");
    check(out_of_sync_count[3] == sync_before && protocol_count[3] == protocol_before && coord_unacked[0] == '0,
          "card 3: out-of-sync or protocol interrupt, or still lagging, after its lag");

    // 28 commits on every card
    run_start(16'd28);
    wait_coord_idle(20000);
    wait_time(commit_time_sent(16'd28));
    check_activation(16'd28, '1, commit_time_sent(16'd28), '0);

    // card 3 lags on COMMIT 42 and 43 commits without it
    for (int c = 0; c < N; c++) begin
      set_builder(c, B_PREPARED, 16'd42);
      set_next(c, c < 3 ? B_PREPARED : B_IDLE, c < 3 ? 16'd43 : 16'd0);
    end
    drop_commit_to = 4'b1000;
    run_start(16'd42);
    n = 0;
    while (coord_status[0][2:0] != 3'd4 && n < 20000) begin
      @(posedge clk);
      n++;
    end
    cut = 4'b1000;
    drop_commit_to = '0;
    wait_coord_idle(20000);
    t = commit_time_sent(16'd42);
    wait_time(t);
    check_activation(16'd42, 4'b0111, t, '0);
    while (bst[0] != B_PREPARED || bst[1] != B_PREPARED || bst[2] != B_PREPARED) @(posedge clk);
    for (int c = 0; c < 3; c++) set_next(c, B_PREPARED, 16'd44);
    coord_mask = 16'h7;
    run_start(16'd43);
    wait_coord_idle(20000);
    wait_time(commit_time_sent(16'd43));
    check_activation(16'd43, 4'b0111, commit_time_sent(16'd43), '0);

    // a coordinator reset forgets the lag; card 3 reports its YES on 42, recovery finishes 43, and the
    // PREPARE of 44 tells card 3 that the coordinator is past 42, whose outcome is lost to it
    reset_card(0, 3);
    set_builder(0, B_PREPARED, 16'd44);
    set_next(0, B_IDLE, 16'd0);
    set_next(3, B_PREPARED, 16'd44);
    sync_before = out_of_sync_count[3];
    cut = '0;
    coord_mask = 16'hf;
    repeat (10) @(posedge clk);
    run_start(16'd44);
    wait_coord_idle(80000);
    check(out_of_sync_count[3] == sync_before + 1 && part_status[3][7] && card_decision[3][42] == 3,
          $sformatf("card 3 did not discard 42 out of sync (status %h)", part_status[3]));
    wait_time(commit_time_sent(16'd44));
    check_activation(16'd44, '1, commit_time_sent(16'd44), '0);
    ack_wait = '0;
  endtask

  // the finished record in the modelled coordinator's PREPARE, and the exact activation cycle
  task automatic tbc_send_record(int c, frame_kind_e kind, logic [BATCH_W-1:0] batch, logic [BATCH_W-1:0] last,
                                 decision_e decision, logic [TIME_W-1:0] t);
    frame_t f;
    f = '0;
    f.info.batch = batch;
    f.info.last_batch = last;
    f.info.last_decision = decision;
    f.time_ns = t;
    tbc_tx_seq[c] = tbc_tx_seq[c] + 1'b1;
    f.header.kind = kind;
    tbc_msg[c] = f;
    tbc_pending[c] = 1;
    tbc_sent_at[c] = cycle;
    tbc_frame(c, kind, tbc_tx_seq[c], '0, f);
  endtask

  task automatic tbc_vote(int c, logic [BATCH_W-1:0] batch);
    bit got;
    tbc_replied[c] = 0;
    tbc_send(c, FRM_PREPARE, batch, '0);
    tbc_wait_reply(c, 2000, got);
    check(got && tbc_reply[c].batch == batch && tbc_reply[c].vote == VOTE_YES, $sformatf("card %0d: no YES on %0d", c, batch));
  endtask

  task automatic finished_record_tests();
    logic [TIME_W-1:0] t;
    int late_before;
    int sync_before;
    int protocol_before;
    logic [BATCH_W-1:0] b;

    reset_all();
    loss_pct = 0;
    dup_pct = 0;
    max_delay = 4;

    // card 1 voted YES on 34 and missed the COMMIT; PREPARE 35 says 34 committed at a time still ahead
    set_builder(1, B_PREPARED, 16'd34);
    set_next(1, B_PREPARED, 16'd35);
    tbc_vote(1, 16'd34);
    t = reg_time + 64'd400;
    tbc_send_record(1, FRM_PREPARE, 16'd35, 16'd34, DECISION_COMMIT, t);
    tbc_wait_acked(4'b0010, 2000);
    wait_time(t);
    check(part_status[1][1:0] == DECISION_COMMIT && part_status[1][31:16] == 16'd34 && part_time[1] == t,
          $sformatf("card 1: status %h after the record of 34", part_status[1]));
    check_exact(1, 16'd34, t, prepare_rx_cycle[1], 8, "record of 34, early");
    tbc_replied[1] = 0;
    repeat (100) @(posedge clk);
    check(tbc_replied[1] && tbc_reply[1].batch == 16'd35 && tbc_reply[1].vote == VOTE_YES, "card 1: no YES on 35 after 34");

    // card 2 voted YES on 36; PREPARE 37 says 36 committed at a time already passed
    late_before = late_count[2];
    set_builder(2, B_PREPARED, 16'd36);
    tbc_vote(2, 16'd36);
    t = reg_time - 64'd100;
    tbc_send_record(2, FRM_PREPARE, 16'd37, 16'd36, DECISION_COMMIT, t);
    tbc_wait_acked(4'b0100, 2000);
    repeat (40) @(posedge clk);
    check(late_count[2] == late_before + 1, "record of 36: no late-activation interrupt");
    check_exact(2, 16'd36, t, prepare_rx_cycle[2], 8, "record of 36, late");

    // card 3 holds 38 without a vote; PREPARE 40 says 39 aborted, so 38 cannot have committed
    sync_before = out_of_sync_count[3];
    set_builder(3, B_PREPARED, 16'd38);
    tbc_send_record(3, FRM_PREPARE, 16'd40, 16'd39, DECISION_ABORT, '0);
    tbc_wait_acked(4'b1000, 2000);
    repeat (40) @(posedge clk);
    check(card_decision[3][38] == 2 && out_of_sync_count[3] == sync_before, "card 3 did not abort 38 from the record of 39");

    // card 3 holds 46 with a YES vote; STATUS_REQ says 47 committed, so the outcome of 46 is lost
    set_builder(3, B_PREPARED, 16'd46);
    tbc_vote(3, 16'd46);
    tbc_replied[3] = 0;
    tbc_send_record(3, FRM_STATUS_REQ, '0, 16'd47, DECISION_COMMIT, reg_time);
    tbc_wait_acked(4'b1000, 2000);
    repeat (40) @(posedge clk);
    check(card_decision[3][46] == 3 && out_of_sync_count[3] == sync_before + 1 && part_status[3][7]
          && part_status[3][1:0] == DECISION_LOST && part_status[3][31:16] == 16'd46,
          $sformatf("card 3: status %h, 46 not discarded out of sync", part_status[3]));

    // card 0 holds 1 without a vote when ABORT 2 arrives: 1 aborts at once, 2 is held and taken later
    protocol_before = protocol_count[0];
    set_builder(0, B_PREPARED, 16'd1);
    set_next(0, B_FAILED, 16'd2);
    tbc_send(0, FRM_ABORT, 16'd2, '0);
    tbc_wait_acked(4'b0001, 2000);
    repeat (100) @(posedge clk);
    check(card_decision[0][1] == 2 && card_decision[0][2] == 2 && protocol_count[0] == protocol_before,
          "card 0: ABORT 2 while holding 1 did not abort both without the protocol interrupt");

    // card 1 is rebuilding 60, as after a reset, when COMMIT 60 arrives: it is refused, and 60 activates late once the
    // builder shows it, before ABORT 61 can take 60 for a batch without this card's vote
    protocol_before = protocol_count[1];
    late_before = late_count[1];
    sync_before = out_of_sync_count[1];
    forget(16'd60);
    forget(16'd61);
    set_builder(1, B_BUILDING, 16'd59);
    set_next(1, B_PREPARED, 16'd61);
    t = reg_time + 64'd10;
    tbc_send(1, FRM_COMMIT, 16'd60, t);
    tbc_wait_acked(4'b0010, 2000);
    repeat (40) @(posedge clk);
    check(protocol_count[1] == protocol_before + 1 && card_decision[1][60] == 0,
          "card 1: COMMIT 60 while building was not refused with the protocol-error interrupt");
    set_builder(1, B_PREPARED, 16'd60);
    repeat (40) @(posedge clk);
    tbc_send(1, FRM_ABORT, 16'd61, '0);
    tbc_wait_acked(4'b0010, 2000);
    repeat (100) @(posedge clk);
    check(card_decision[1][60] == 1 && late_count[1] == late_before + 1 && out_of_sync_count[1] == sync_before
          && card_time[1][60] >= t, $sformatf("card 1: 60 decided %0d after its refused COMMIT, expected a late activation",
                                             card_decision[1][60]));
    check(card_decision[1][61] == 2, "card 1: ABORT 61 not taken after 60");

    // card 1 has committed 60 and aborted 61 when COMMIT 60 comes again as a new message, as from a recovery that
    // heard of 60 before the card took 61, and then a stale ABORT of 59: both are acknowledged and change nothing
    repeat (40) @(posedge clk);
    protocol_before = protocol_count[1];
    snapshot();
    tbc_send(1, FRM_COMMIT, 16'd60, reg_time + 64'd10);
    tbc_wait_acked(4'b0010, 2000);
    repeat (40) @(posedge clk);
    check(protocol_count[1] == protocol_before, "card 1: stale COMMIT 60 raised the protocol-error interrupt");
    check_unchanged("stale COMMIT 60");
    tbc_send(1, FRM_ABORT, 16'd59, '0);
    tbc_wait_acked(4'b0010, 2000);
    repeat (40) @(posedge clk);
    check(protocol_count[1] == protocol_before, "card 1: stale ABORT 59 raised the protocol-error interrupt");
    check_unchanged("stale ABORT 59");
    check(part_status[1][1:0] == DECISION_ABORT && part_status[1][31:16] == 16'd61 && !part_status[1][6],
          $sformatf("card 1: status %h after the stale decisions, expected 61 aborted and no held ABORT", part_status[1]));

    // a stale COMMIT is not kept as a refused one: 57 shown afterwards is held undecided, and its ABORT is taken
    tbc_send(1, FRM_COMMIT, 16'd57, reg_time + 64'd10);
    tbc_wait_acked(4'b0010, 2000);
    repeat (40) @(posedge clk);
    forget(16'd57);
    set_builder(1, B_PREPARED, 16'd57);
    repeat (60) @(posedge clk);
    check(card_decision[1][57] == 0 && !part_status[1][2], "card 1: 57 settled by a stale COMMIT");
    tbc_send(1, FRM_ABORT, 16'd57, '0);
    tbc_wait_acked(4'b0010, 2000);
    repeat (40) @(posedge clk);
    check(card_decision[1][57] == 2 && protocol_count[1] == protocol_before, "card 1: ABORT 57 not taken after the stale COMMIT");

    // the next batches settle as usual
    repeat (40) @(posedge clk);
    forget(16'd62);
    forget(16'd63);
    set_builder(1, B_PREPARED, 16'd62);
    tbc_vote(1, 16'd62);
    t = reg_time + 64'd200;
    tbc_send(1, FRM_COMMIT, 16'd62, t);
    tbc_wait_acked(4'b0010, 2000);
    wait_time(t);
    check_exact(1, 16'd62, t, commit_rx_cycle[1], 7, "COMMIT 62 after the stale decisions");
    repeat (40) @(posedge clk);
    set_builder(1, B_PREPARED, 16'd63);
    tbc_vote(1, 16'd63);
    tbc_send(1, FRM_ABORT, 16'd63, '0);
    tbc_wait_acked(4'b0010, 2000);
    repeat (40) @(posedge clk);
    check(card_decision[1][63] == 2 && protocol_count[1] == protocol_before && part_status[1][31:16] == 16'd63,
          "card 1: ABORT 63 after the stale decisions");

    // the internal path: the coordinator's own card has aborted 2, recovery finishes 2 again and batch 1 then
    // aborts by the vote timeout, and ABORT 1 reaches the own card as a stale decision
    if (COORD_EN) begin
      repeat (40) @(posedge clk);
      protocol_before = protocol_count[0];
      coord_mask = 16'h1;
      forget(16'd1);
      set_builder(0, B_IDLE, 16'd0);
      snapshot();
      run_start(16'd1);
      wait_coord_idle(20000);
      repeat (40) @(posedge clk);
      check(coord_status[0][5:4] == DECISION_ABORT && coord_status[0][31:16] == 16'd1 && coord_status[0][7],
            $sformatf("coordinator status %h, expected 1 aborted by the vote timeout", coord_status[0]));
      check(protocol_count[0] == protocol_before, "card 0: stale ABORT 1 on the internal path raised the protocol-error interrupt");
      check(csr_epoch[0] == epoch_snap[0] && decide_count[0] == decide_snap[0], "card 0: stale ABORT 1 changed the epoch or decided");
      check(part_status[0][1:0] == DECISION_ABORT && part_status[0][31:16] == 16'd2 && !part_status[0][6],
            $sformatf("card 0: status %h after the stale ABORT 1, expected 2 aborted and no held ABORT", part_status[0]));
      forget(16'd3);
      set_builder(0, B_PREPARED, 16'd3);
      run_start(16'd3);
      wait_coord_idle(20000);
      wait_time(part_time[0]);
      check(card_decision[0][3] == 1 && part_status[0][31:16] == 16'd3, "card 0: batch 3 did not commit after the stale ABORT");
      coord_mask = 16'hf;
    end

    // a COMMIT whose time falls before, at and after the seventh cycle from the frame
    for (int k = 0; k < 16; k++) begin
      b = 16'd200 + 16'(k);
      forget(b);
      set_builder(2, B_PREPARED, b);
      t = reg_time + 64'(2 * k);
      tbc_send(2, FRM_COMMIT, b, t);
      tbc_wait_acked(4'b0100, 2000);
      repeat (60) @(posedge clk);
      check_exact(2, b, t, commit_rx_cycle[2], 7, $sformatf("COMMIT with lead %0d", 2 * k));
    end
    loss_pct = 10;
    dup_pct = 10;
    max_delay = 30;
  endtask

  // PART_STATUS by its register fields, bits 15:8 reading 0
  function automatic logic [31:0] part_word(logic [BATCH_W-1:0] batch, decision_e decision, bit armed, bit held, bit lost);
    logic [31:0] w;
    w = '0;
    w[31:16] = batch;
    w[7] = lost;
    w[6] = held;
    w[2] = armed;
    w[1:0] = decision;
    return w;
  endfunction

  // a STATUS reports the ABORT held
  task automatic check_status_report(int c, logic [BATCH_W-1:0] batch, string what);
    bit got;
    tbc_replied[c] = 0;
    tbc_send(c, FRM_STATUS_REQ, '0, '0);
    tbc_wait_reply(c, 2000, got);
    check(got && tbc_reply_kind[c] == FRM_STATUS && tbc_reply[c].last_batch == batch
          && tbc_reply[c].last_decision == DECISION_ABORT && tbc_reply_time[c] == '0,
          $sformatf("card %0d: %s reported last %0d/%0d time %0d, expected %0d aborted", c, what, tbc_reply[c].last_batch,
                    tbc_reply[c].last_decision, tbc_reply_time[c], batch));
  endtask

  // an earlier batch settled from the finished record leaves the held ABORT of a later one in PART_STATUS
  task automatic held_abort_tests();
    logic [TIME_W-1:0] t;
    int protocol_before;
    int sync_before;
    bit earlier_shown;

    reset_all();
    loss_pct = 0;
    dup_pct = 0;
    max_delay = 4;
    protocol_before = protocol_count[2];

    // card 2 holds 3 without a vote when ABORT 4 arrives: 3 aborts from the record, 4 stays held until it is shown
    forget(16'd3);
    forget(16'd4);
    set_builder(2, B_PREPARED, 16'd3);
    set_next(2, B_IDLE, 16'd0);
    tbc_send(2, FRM_ABORT, 16'd4, '0);
    tbc_wait_acked(4'b0100, 2000);
    earlier_shown = 0;
    repeat (100) begin
      @(posedge clk);
      if (part_status[2][31:16] == 16'd3) earlier_shown = 1;
    end
    check(card_decision[2][3] == 2 && !earlier_shown, "card 2: 3 not aborted behind ABORT 4, or shown as the last decision");
    check(part_status[2] == part_word(16'd4, DECISION_ABORT, 0, 1, 0) && part_time[2] == '0,
          $sformatf("card 2: status %h time %0d after 3 settled, expected ABORT 4 held", part_status[2], part_time[2]));
    check_status_report(2, 16'd4, "after 3 settled");
    set_builder(2, B_PREPARED, 16'd4);
    repeat (40) @(posedge clk);
    check(card_decision[2][4] == 2 && part_status[2] == part_word(16'd4, DECISION_ABORT, 0, 0, 0),
          $sformatf("card 2: status %h, held ABORT 4 not taken once 4 was shown", part_status[2]));

    // card 2 rebuilds 5 after a reset that broke the reload rule, so ABORT 6 is held first and the record then says 5
    // committed
    forget(16'd5);
    forget(16'd6);
    set_builder(2, B_BUILDING, 16'd5);
    tbc_send(2, FRM_ABORT, 16'd6, '0);
    tbc_wait_acked(4'b0100, 2000);
    repeat (40) @(posedge clk);
    check(card_decision[2][6] == 0 && part_status[2] == part_word(16'd6, DECISION_ABORT, 0, 1, 0),
          $sformatf("card 2: status %h, ABORT 6 not held while building 5", part_status[2]));
    t = reg_time + 64'd400;
    tbc_send_record(2, FRM_STATUS_REQ, '0, 16'd5, DECISION_COMMIT, t);
    tbc_wait_acked(4'b0100, 2000);
    set_builder(2, B_PREPARED, 16'd5);
    repeat (20) @(posedge clk);
    check(part_status[2] == part_word(16'd6, DECISION_ABORT, 1, 1, 0) && part_time[2] == '0,
          $sformatf("card 2: status %h time %0d with 5 armed, expected ABORT 6 held", part_status[2], part_time[2]));
    wait_time(t);
    check(card_decision[2][5] == 1 && card_time[2][5] >= t && card_time[2][5] < t + 2,
          $sformatf("card 2: 5 decided %0d at %0d, expected activated at %0d", card_decision[2][5], card_time[2][5], t));
    check(part_status[2] == part_word(16'd6, DECISION_ABORT, 0, 1, 0) && part_time[2] == '0,
          $sformatf("card 2: status %h time %0d after 5 activated, expected ABORT 6 held", part_status[2], part_time[2]));
    check_status_report(2, 16'd6, "after 5 activated");
    set_builder(2, B_FAILED, 16'd6);
    repeat (40) @(posedge clk);
    check(card_decision[2][6] == 2 && part_status[2] == part_word(16'd6, DECISION_ABORT, 0, 0, 0),
          $sformatf("card 2: status %h, held ABORT 6 not taken once 6 was shown", part_status[2]));

    // card 2 voted YES on 7 when ABORT 8 arrives: 7 is discarded out of sync as its own last decision
    sync_before = out_of_sync_count[2];
    forget(16'd7);
    forget(16'd8);
    set_builder(2, B_PREPARED, 16'd7);
    tbc_vote(2, 16'd7);
    tbc_send(2, FRM_ABORT, 16'd8, '0);
    tbc_wait_acked(4'b0100, 2000);
    repeat (40) @(posedge clk);
    check(card_decision[2][7] == 3 && out_of_sync_count[2] == sync_before + 1 && part_status[2][31:16] == 16'd7
          && part_status[2][7] && part_status[2][1:0] == DECISION_LOST,
          $sformatf("card 2: status %h, 7 not discarded out of sync", part_status[2]));
    set_builder(2, B_PREPARED, 16'd8);
    repeat (40) @(posedge clk);
    check(card_decision[2][8] == 2 && part_status[2] == part_word(16'd8, DECISION_ABORT, 0, 0, 1),
          $sformatf("card 2: status %h, 8 not aborted from the record after the discard", part_status[2]));
    check(protocol_count[2] == protocol_before, "card 2: a held ABORT raised the protocol-error interrupt");
    loss_pct = 10;
    dup_pct = 10;
    max_delay = 30;
  endtask

  // VOTE frames of a card from an index on, all of them and those for one batch
  task automatic count_votes(int c, int from, logic [BATCH_W-1:0] batch, output int same, output int all);
    same = 0;
    all = 0;
    for (int i = from; i < vote_sent[c].size(); i++) begin
      all++;
      if (vote_sent[c][i].info.batch == batch) same++;
    end
  endtask

  // whether the last YES a card sent since its reset was on this batch
  function automatic bit last_yes_on(int c, logic [BATCH_W-1:0] batch);
    for (int i = vote_sent[c].size() - 1; i >= 0; i--) begin
      if (vote_sent[c][i].info.vote == VOTE_YES) return vote_sent[c][i].info.batch == batch;
    end
    return 0;
  endfunction

  // a held ABORT taken once its batch is shown, with no VOTE since the PREPARE
  task automatic check_held_taken(int c, logic [BATCH_W-1:0] batch, int from, string shown);
    int same;
    int all;
    frame_t f;
    count_votes(c, from, batch, same, all);
    f = all > 0 ? vote_sent[c][from] : '0;
    check(all == 0, $sformatf({"card %0d: %0d VOTE frames (%0d for %0d) after its held ABORT met %0d shown %s, the first ",
                               "batch %0d vote %0d state %0d reason %0d last %0d/%0d time %0d"}, c, all, same, batch, batch, shown,
                              f.info.batch, f.info.vote, f.info.state, f.info.reason, f.info.last_batch, f.info.last_decision,
                              f.time_ns));
    check(card_decision[c][batch % MAX_BATCH] == 2, $sformatf("card %0d: %0d shown %s decided %0d, expected the held ABORT", c,
                                                              batch, shown, card_decision[c][batch % MAX_BATCH]));
    check(part_status[c] == part_word(batch, DECISION_ABORT, 0, 0, 0) && part_time[c] == '0,
          $sformatf("card %0d: status %h time %0d after %0d shown %s, expected %0d aborted and no held ABORT", c, part_status[c],
                    part_time[c], batch, shown, batch));
  endtask

  // a PREPARE whose batch's ABORT is held gets no VOTE, for a prepared and for a restored failed batch
  task automatic held_vote_tests();
    logic [BATCH_W-1:0] b;
    int first;
    int protocol_before[N];
    int sync_before;
    int expected;

    reset_all();
    loss_pct = 0;
    dup_pct = 0;
    max_delay = 4;
    for (int c = 0; c < N; c++) protocol_before[c] = protocol_count[c];
    linger[1] = 1'b1;
    linger[3] = 1'b1;

    // card 1: PREPARE fff8 to an idle builder, its ABORT 10 to 400 cycles later, then fff8 written and prepared
    b = 16'hfff8;
    forget(b);
    set_builder(1, B_IDLE, 16'd0);
    set_next(1, B_IDLE, 16'd0);
    first = vote_sent[1].size();
    tbc_send(1, FRM_PREPARE, b, '0);
    tbc_wait_acked(4'b0010, 2000);
    repeat ($urandom_range(10, 400)) @(posedge clk);
    tbc_send(1, FRM_ABORT, b, '0);
    tbc_wait_acked(4'b0010, 2000);
    repeat (20) @(posedge clk);
    check(part_status[1] == part_word(b, DECISION_ABORT, 0, 1, 0),
          $sformatf("card 1: status %h, ABORT %0d not held with the builder idle", part_status[1], b));
    @(negedge clk);
    set_builder(1, B_BUILDING, b);
    repeat ($urandom_range(1, 100)) @(posedge clk);
    @(negedge clk);
    set_builder(1, B_PREPARED, b);
    repeat (100) @(posedge clk);
    check_held_taken(1, b, first, "prepared");

    // fffa aborted, then fff8 written again against the reload rule: the ABORT of fffb settles it by the card's YES
    // record, which must hold no YES on fff8
    while (bst[1] != B_IDLE) @(posedge clk);
    forget(b + 16'd2);
    @(negedge clk);
    set_builder(1, B_PREPARED, b + 16'd2);
    tbc_decide(1, FRM_ABORT, b + 16'd2, '0);
    check(card_decision[1][(b + 16'd2) % MAX_BATCH] == 2, $sformatf("card 1 did not abort %0d", b + 16'd2));
    while (bst[1] != B_IDLE) @(posedge clk);
    forget(b);
    @(negedge clk);
    set_builder(1, B_PREPARED, b);
    repeat (20) @(posedge clk);
    check(card_decision[1][b % MAX_BATCH] == 0, $sformatf("card 1: %0d written again decided while held", b));
    sync_before = out_of_sync_count[1];
    expected = last_yes_on(1, b) ? 3 : 2;
    tbc_decide(1, FRM_ABORT, b + 16'd3, '0);
    check(card_decision[1][b % MAX_BATCH] == expected && out_of_sync_count[1] == sync_before + (expected == 3 ? 1 : 0),
          $sformatf("card 1: %0d written again decided %0d behind ABORT %0d, expected %0d", b, card_decision[1][b % MAX_BATCH],
                    b + 16'd3, expected));
    check(part_status[1] == part_word(b + 16'd3, DECISION_ABORT, 0, 1, 0),
          $sformatf("card 1: status %h, ABORT %0d not held after %0d settled", part_status[1], b + 16'd3, b));
    while (bst[1] != B_IDLE) @(posedge clk);
    @(negedge clk);
    set_builder(1, B_FAILED, b + 16'd3);
    repeat (40) @(posedge clk);
    check(card_decision[1][(b + 16'd3) % MAX_BATCH] == 2 && part_status[1] == part_word(b + 16'd3, DECISION_ABORT, 0, 0, 0),
          $sformatf("card 1: status %h, held ABORT %0d not taken", part_status[1], b + 16'd3));

    // card 3: PREPARE fff9 to an idle builder, fff9 written with a group set of size 0, so it fails and its records are
    // restored, its ABORT held during the restore, then fff9 shown failed
    b = 16'hfff9;
    forget(b);
    set_builder(3, B_IDLE, 16'd0);
    set_next(3, B_IDLE, 16'd0);
    first = vote_sent[3].size();
    tbc_send(3, FRM_PREPARE, b, '0);
    tbc_wait_acked(4'b1000, 2000);
    repeat ($urandom_range(10, 200)) @(posedge clk);
    @(negedge clk);
    set_builder(3, B_BUILDING, b);
    repeat ($urandom_range(1, 100)) @(posedge clk);
    @(negedge clk);
    set_builder(3, B_REPLAY, b);
    replay_left[3] = 1000000;
    tbc_send(3, FRM_ABORT, b, '0);
    tbc_wait_acked(4'b1000, 2000);
    repeat (20) @(posedge clk);
    check(part_status[3] == part_word(b, DECISION_ABORT, 0, 1, 0),
          $sformatf("card 3: status %h, ABORT %0d not held during the restore", part_status[3], b));
    @(negedge clk);
    fail_reason[3] = FAIL_MALFORMED;
    set_builder(3, B_FAILED, b);
    repeat (100) @(posedge clk);
    check_held_taken(3, b, first, "failed");
    fail_reason[3] = FAIL_POOL;

    for (int c = 0; c < N; c++) check(protocol_count[c] == protocol_before[c], $sformatf("card %0d: protocol interrupt", c));
    linger[1] = 1'b0;
    linger[3] = 1'b0;
    loss_pct = 10;
    dup_pct = 10;
    max_delay = 30;
  endtask

  // a frame of the modelled coordinator offered to the card's port ahead of the fabric, so its cycle is known
  task automatic tbc_offer(int c, frame_kind_e kind, logic [BATCH_W-1:0] batch, logic [BATCH_W-1:0] last, decision_e decision,
                           logic [TIME_W-1:0] t);
    frame_t f;
    f = '0;
    f.info.batch = batch;
    f.info.last_batch = last;
    f.info.last_decision = decision;
    f.time_ns = t;
    tbc_tx_seq[c] = tbc_tx_seq[c] + 1'b1;
    f.header.kind = kind;
    tbc_msg[c] = f;
    tbc_pending[c] = 1;
    tbc_sent_at[c] = cycle;
    f.header.src = CARD_W'(TB_CARD);
    f.header.dst = CARD_W'(c);
    f.header.seq = tbc_tx_seq[c];
    f.incarnation = tbc_inc;
    f.peer_incarnation = tbc_peer_inc[c];
    direct_frame[c].push_back(f);
  endtask

  // exactly one VOTE since an index, a YES on the batch
  task automatic check_one_yes(int c, int from, logic [BATCH_W-1:0] batch, string what);
    int same;
    int all;
    frame_t f;
    count_votes(c, from, batch, same, all);
    f = all > 0 ? vote_sent[c][vote_sent[c].size() - 1] : '0;
    check(same > 0 && same == all && f.info.batch == batch && f.info.vote == VOTE_YES,
          $sformatf("card %0d: %s, %0d VOTE frames (%0d for %0d), the last batch %0d vote %0d, PART_STATUS %h", c, what, all, same,
                    batch, f.info.batch, f.info.vote, part_status[c]));
  endtask

  task automatic check_no_vote(int c, int from, string what);
    int same;
    int all;
    frame_t f;
    count_votes(c, from, '0, same, all);
    f = all > 0 ? vote_sent[c][from] : '0;
    check(all == 0, $sformatf("card %0d: %s, %0d VOTE frames, the first batch %0d vote %0d reason %0d last %0d/%0d", c, what, all,
                              f.info.batch, f.info.vote, f.info.reason, f.info.last_batch, f.info.last_decision));
  endtask

  // PREPARE of b + 1 offered d cycles after COMMIT b, so that one offset delivers it in the flip cycle
  task automatic prepare_at_flip(int c, int d, logic [BATCH_W-1:0] b);
    logic [TIME_W-1:0] t;
    int first;
    forget(b);
    forget(b + 16'd1);
    linger[c] = 1'b1;
    set_builder(c, B_PREPARED, b);
    set_next(c, B_PREPARED, b + 16'd1);
    tbc_vote(c, b);
    tbc_wait_acked(1 << c, 2000);
    repeat (20) @(posedge clk);
    first = vote_sent[c].size();
    #0.1;
    t = reg_time + 64'd80;
    tbc_offer(c, FRM_COMMIT, b, '0, DECISION_NONE, t);
    repeat (d) @(posedge clk);
    #0.1;
    tbc_offer(c, FRM_PREPARE, b + 16'd1, b, DECISION_COMMIT, t);
    repeat (300) @(posedge clk);
    check(card_decision[c][b % MAX_BATCH] == 1, $sformatf("card %0d: %0d not activated", c, b));
    check_one_yes(c, first, b + 16'd1, $sformatf("PREPARE %0d offered %0d cycles after COMMIT %0d", b + 16'd1, d, b));
    tbc_decide(c, FRM_ABORT, b + 16'd1, '0);
    check(card_decision[c][(b + 16'd1) % MAX_BATCH] == 2, $sformatf("card %0d: ABORT %0d not taken", c, b + 16'd1));
    linger[c] = 1'b0;
    repeat (40) @(posedge clk);
  endtask

  // ABORT b held while b is built, PREPARE of b + 1 offered e cycles before the builder shows b failed
  task automatic prepare_at_held_abort(int c, int e, logic [BATCH_W-1:0] b);
    int first;
    forget(b);
    forget(b + 16'd1);
    set_builder(c, B_BUILDING, b);
    tbc_send(c, FRM_PREPARE, b, '0);
    tbc_wait_acked(1 << c, 2000);
    tbc_send(c, FRM_ABORT, b, '0);
    tbc_wait_acked(1 << c, 2000);
    repeat (40) @(posedge clk);
    check(part_status[c] == part_word(b, DECISION_ABORT, 0, 1, 0),
          $sformatf("card %0d: status %h, ABORT %0d not held or its PREPARE still open", c, part_status[c], b));
    set_next(c, B_PREPARED, b + 16'd1);
    first = vote_sent[c].size();
    #0.1;
    tbc_offer(c, FRM_PREPARE, b + 16'd1, b, DECISION_ABORT, '0);
    repeat (e) @(posedge clk);
    @(negedge clk);
    set_builder(c, B_FAILED, b);
    repeat (200) @(posedge clk);
    check(card_decision[c][b % MAX_BATCH] == 2, $sformatf("card %0d: held ABORT %0d not taken", c, b));
    check_one_yes(c, first, b + 16'd1, $sformatf("PREPARE %0d offered %0d cycles before %0d was shown", b + 16'd1, e, b));
    tbc_decide(c, FRM_ABORT, b + 16'd1, '0);
    check(card_decision[c][(b + 16'd1) % MAX_BATCH] == 2, $sformatf("card %0d: ABORT %0d not taken", c, b + 16'd1));
    repeat (40) @(posedge clk);
  endtask

  // PREPARE h open and a record of h aborted, PREPARE of h + 1 offered e cycles before the builder shows h
  task automatic prepare_at_settle(int c, int e, logic [BATCH_W-1:0] h);
    int first;
    forget(h);
    forget(h + 16'd1);
    set_builder(c, B_BUILDING, h - 16'd1);
    tbc_send(c, FRM_PREPARE, h, '0);
    tbc_wait_acked(1 << c, 2000);
    tbc_send_record(c, FRM_STATUS_REQ, '0, h, DECISION_ABORT, '0);
    tbc_wait_acked(1 << c, 2000);
    repeat (40) @(posedge clk);
    set_next(c, B_PREPARED, h + 16'd1);
    first = vote_sent[c].size();
    #0.1;
    tbc_offer(c, FRM_PREPARE, h + 16'd1, h, DECISION_ABORT, '0);
    repeat (e) @(posedge clk);
    @(negedge clk);
    set_builder(c, B_PREPARED, h);
    repeat (200) @(posedge clk);
    check(card_decision[c][h % MAX_BATCH] == 2, $sformatf("card %0d: %0d not aborted from the record", c, h));
    check_one_yes(c, first, h + 16'd1, $sformatf("PREPARE %0d offered %0d cycles before %0d was shown", h + 16'd1, e, h));
    tbc_decide(c, FRM_ABORT, h + 16'd1, '0);
    repeat (40) @(posedge clk);
  endtask

  // COMMIT b armed, ABORT b + 1 held, and a copy of COMMIT b offered d cycles before the flip's registered time
  task automatic commit_copy_at_flip(int c, int d, logic [BATCH_W-1:0] b);
    logic [TIME_W-1:0] t;
    int decides;
    int flips;
    int protocol_before;
    forget(b);
    forget(b + 16'd1);
    linger[c] = 1'b1;
    set_builder(c, B_PREPARED, b);
    tbc_vote(c, b);
    tbc_wait_acked(1 << c, 2000);
    t = reg_time + 64'd400;
    tbc_decide(c, FRM_COMMIT, b, t);
    tbc_decide(c, FRM_ABORT, b + 16'd1, '0);
    set_next(c, B_IDLE, 16'd0);
    decides = decide_count[c];
    flips = flip_count[c];
    protocol_before = protocol_count[c];
    while (reg_time + 64'd2 * 64'(d) < t) @(posedge clk);
    #0.1;
    tbc_offer(c, FRM_COMMIT, b, '0, DECISION_NONE, t);
    repeat (200) @(posedge clk);
    check(decide_count[c] == decides + 1 && flip_count[c] == flips + 1 && card_decision[c][b % MAX_BATCH] == 1,
          $sformatf("card %0d: COMMIT %0d again %0d cycles before its time gave %0d decisions and %0d flips", c, b, d,
                    decide_count[c] - decides, flip_count[c] - flips));
    check(protocol_count[c] == protocol_before, $sformatf("card %0d: COMMIT %0d again raised the protocol-error interrupt", c, b));
    check(part_status[c] == part_word(b + 16'd1, DECISION_ABORT, 0, 1, 0) && part_time[c] == '0,
          $sformatf("card %0d: status %h after COMMIT %0d again, expected ABORT %0d held", c, part_status[c], b, b + 16'd1));
    linger[c] = 1'b0;
    @(negedge clk);
    set_builder(c, B_FAILED, b + 16'd1);
    repeat (40) @(posedge clk);
    check(card_decision[c][(b + 16'd1) % MAX_BATCH] == 2, $sformatf("card %0d: held ABORT %0d not taken", c, b + 16'd1));
    @(negedge clk);
    set_builder(c, B_IDLE, 16'd0);
    repeat (40) @(posedge clk);
  endtask

  // ABORT h + 1 held and a record of h + 1 aborted, a copy of ABORT h offered e cycles before the builder shows h
  task automatic abort_copy_at_settle(int c, int e, logic [BATCH_W-1:0] h);
    int decides;
    int protocol_before;
    forget(h);
    forget(h + 16'd1);
    linger[c] = 1'b1;
    set_builder(c, B_BUILDING, h);
    set_next(c, B_IDLE, 16'd0);
    tbc_decide(c, FRM_ABORT, h + 16'd1, '0);
    tbc_send_record(c, FRM_STATUS_REQ, '0, h + 16'd1, DECISION_ABORT, '0);
    tbc_wait_acked(1 << c, 2000);
    repeat (40) @(posedge clk);
    decides = decide_count[c];
    protocol_before = protocol_count[c];
    #0.1;
    tbc_offer(c, FRM_ABORT, h, '0, DECISION_NONE, '0);
    repeat (e) @(posedge clk);
    @(negedge clk);
    set_builder(c, B_PREPARED, h);
    repeat (100) @(posedge clk);
    check(decide_count[c] == decides + 1 && card_decision[c][h % MAX_BATCH] == 2,
          $sformatf("card %0d: ABORT %0d offered %0d cycles before %0d was shown gave %0d decisions", c, h, e, h,
                    decide_count[c] - decides));
    check(protocol_count[c] == protocol_before, $sformatf("card %0d: ABORT %0d again raised the protocol-error interrupt", c, h));
    linger[c] = 1'b0;
    @(negedge clk);
    set_builder(c, B_IDLE, 16'd0);
    repeat (40) @(posedge clk);
  endtask

  // COORD_START of b + 1 timed s cycles before the activation time of b, through the coordinator of card 0
  task automatic start_at_flip(int s, logic [BATCH_W-1:0] b);
    logic [TIME_W-1:0] t;
    for (int c = 0; c < N; c++) begin
      linger[c] = 1'b1;
      set_builder(c, B_PREPARED, b);
      set_next(c, B_PREPARED, b + 16'd1);
    end
    forget(b);
    forget(b + 16'd1);
    run_start(b);
    wait_coord_idle(20000);
    t = commit_time_sent(b);
    check(coord_status[0][5:4] == DECISION_COMMIT && coord_status[0][31:16] == b, $sformatf("coordinator outcome of %0d", b));
    while (reg_time + 64'd2 * 64'(s) < t) @(posedge clk);
    run_start(b + 16'd1);
    wait_coord_idle(20000);
    check(coord_status[0][5:4] == DECISION_COMMIT && coord_status[0][31:16] == b + 16'd1,
          $sformatf("start of %0d %0d cycles before the activation time of %0d: COORD_STATUS %h, COORD_VOTES %h", b + 16'd1, s, b,
                    coord_status[0], coord_votes[0]));
    if (coord_status[0][5:4] == DECISION_COMMIT) begin
      wait_time(commit_time_sent(b + 16'd1));
      check_decided(b + 16'd1, '1, 1);
    end
    for (int c = 0; c < N; c++) linger[c] = 1'b0;
    repeat (60) @(posedge clk);
  endtask

  // a decision meets a PREPARE, a vote or a copy of itself in one cycle, or leaves a PREPARE of its batch open
  task automatic decision_meet_tests();
    int first;
    int held_first[N];
    int protocol_before;
    int sync_before;
    int wait_limit;
    logic [TIME_W-1:0] t;

    loss_pct = 0;
    dup_pct = 0;
    max_delay = 4;

    // a PREPARE delivered in the flip cycle, the cycle a held ABORT is taken or the cycle of a settle stays open
    reset_all();
    for (int d = 30; d <= 44; d++) prepare_at_flip(1, d, 16'(100 + 2 * (d - 30)));
    reset_all();
    for (int e = 0; e <= 10; e++) prepare_at_held_abort(2, e, 16'(2 + 2 * e));
    reset_all();
    for (int e = 0; e <= 10; e++) prepare_at_settle(3, e, 16'(30 + 2 * e));

    // a copy of the decision of a batch still shown behind a later held ABORT changes nothing
    reset_all();
    for (int d = -4; d <= 12; d++) commit_copy_at_flip(3, d, 16'(2 + 2 * (d + 4)));
    reset_all();
    for (int e = 0; e <= 10; e++) abort_copy_at_settle(2, e, 16'(2 + 2 * e));

    // card 3: PREPARE 42 while building, ABORT 42 held, then 40 shown, which no record names yet
    reset_all();
    forget(16'd40);
    forget(16'd42);
    set_builder(3, B_BUILDING, 16'd39);
    first = vote_sent[3].size();
    tbc_send_record(3, FRM_PREPARE, 16'd42, 16'd39, DECISION_ABORT, '0);
    tbc_wait_acked(4'b1000, 2000);
    tbc_decide(3, FRM_ABORT, 16'd42, '0);
    check(part_status[3] == part_word(16'd42, DECISION_ABORT, 0, 1, 0),
          $sformatf("card 3: status %h, ABORT 42 not held or its PREPARE still open", part_status[3]));
    @(negedge clk);
    set_builder(3, B_PREPARED, 16'd40);
    repeat (100) @(posedge clk);
    check_no_vote(3, first, "40 shown after ABORT 42 was held");
    check(card_decision[3][40] == 0 && part_status[3] == part_word(16'd42, DECISION_ABORT, 0, 1, 0),
          $sformatf("card 3: status %h with 40 shown, 40 decided %0d", part_status[3], card_decision[3][40]));

    // card 2: PREPARE 50 while building, ABORT 50 held and replaced by ABORT 51, then 50 shown, then a PREPARE that
    // records 51 aborted settles 50 as aborted, because the card never voted YES on it
    reset_all();
    forget(16'd50);
    forget(16'd52);
    sync_before = out_of_sync_count[2];
    set_builder(2, B_BUILDING, 16'd49);
    first = vote_sent[2].size();
    tbc_send_record(2, FRM_PREPARE, 16'd50, 16'd48, DECISION_COMMIT, reg_time);
    tbc_wait_acked(4'b0100, 2000);
    tbc_decide(2, FRM_ABORT, 16'd50, '0);
    tbc_decide(2, FRM_ABORT, 16'd51, '0);
    check(part_status[2] == part_word(16'd51, DECISION_ABORT, 0, 1, 0),
          $sformatf("card 2: status %h, ABORT 51 not held over ABORT 50", part_status[2]));
    @(negedge clk);
    set_builder(2, B_PREPARED, 16'd50);
    repeat (100) @(posedge clk);
    check_no_vote(2, first, "50 shown after its ABORT was held and replaced");
    tbc_send_record(2, FRM_PREPARE, 16'd52, 16'd51, DECISION_ABORT, '0);
    tbc_wait_acked(4'b0100, 2000);
    repeat (60) @(posedge clk);
    check(card_decision[2][50] == 2 && out_of_sync_count[2] == sync_before,
          $sformatf("card 2: 50 decided %0d with %0d out-of-sync interrupts, expected aborted from the record", card_decision[2][50],
                    out_of_sync_count[2] - sync_before));

    // card 1 rebuilds 5 against the reload rule: PREPARE 5, COMMIT 5 refused, ABORT 6 held, then 5 shown is armed by the
    // refused COMMIT and activated, and neither 5 nor a later batch shown without a PREPARE gets a VOTE
    reset_all();
    forget(16'd5);
    forget(16'd6);
    forget(16'd7);
    protocol_before = protocol_count[1];
    linger[1] = 1'b1;
    set_builder(1, B_BUILDING, 16'd4);
    first = vote_sent[1].size();
    tbc_send(1, FRM_PREPARE, 16'd5, '0);
    tbc_wait_acked(4'b0010, 2000);
    t = reg_time + 64'd300;
    tbc_decide(1, FRM_COMMIT, 16'd5, t);
    tbc_decide(1, FRM_ABORT, 16'd6, '0);
    check(protocol_count[1] == protocol_before + 1, "card 1: COMMIT 5 while building not refused with the protocol-error interrupt");
    set_next(1, B_FAILED, 16'd6);
    @(negedge clk);
    set_builder(1, B_PREPARED, 16'd5);
    repeat (10) @(posedge clk);
    check(part_status[1] == part_word(16'd6, DECISION_ABORT, 1, 1, 0),
          $sformatf("card 1: status %h with 5 armed, expected ABORT 6 held and no PREPARE open", part_status[1]));
    wait_time(t);
    repeat (100) @(posedge clk);
    check(card_decision[1][5] == 1 && card_decision[1][6] == 2,
          $sformatf("card 1: 5 decided %0d and 6 decided %0d, expected 5 activated and 6 aborted", card_decision[1][5],
                    card_decision[1][6]));
    linger[1] = 1'b0;
    while (bst[1] != B_IDLE) @(posedge clk);
    @(negedge clk);
    set_builder(1, B_PREPARED, 16'd7);
    repeat (100) @(posedge clk);
    check_no_vote(1, first, "5 armed from its refused COMMIT, then 7 shown without a PREPARE");
    check(protocol_count[1] == protocol_before + 1, "card 1: a second protocol-error interrupt");
    tbc_decide(1, FRM_ABORT, 16'd7, '0);

    if (COORD_EN) begin
      // the next start lands its PREPARE in the flip cycle of a card, the coordinator's own card among them
      reset_all();
      for (int s = -4; s <= 40; s++) start_at_flip(s, 16'(200 + 2 * (s + 4)));

      // cards 1 to 3 build 2 slowly, the coordinator's card is reset before any vote, recovery finds nothing of 2, and 3
      // aborts by the vote timeout while cards 1 to 3 still build, so they hold ABORT 3 when 2 is shown
      reset_all();
      for (int b = 1; b <= 4; b++) forget(16'(b));
      coord_commit(16'd1, 0);
      repeat (100) @(posedge clk);
      for (int c = 0; c < N; c++) set_builder(c, B_BUILDING, 16'd1);
      run_start(16'd2);
      repeat (600) @(posedge clk);
      reset_card(0, 3);
      set_builder(0, B_IDLE, 16'd0);
      repeat (10) @(posedge clk);
      run_start(16'd3);
      wait_coord_idle(40000);
      repeat (100) @(posedge clk);
      check(coord_status[0][5:4] == DECISION_ABORT && coord_status[0][31:16] == 16'd3,
            $sformatf("coordinator status %h, expected 3 aborted", coord_status[0]));
      for (int c = 1; c < N; c++) begin
        check(part_status[c] == part_word(16'd3, DECISION_ABORT, 0, 1, 0),
              $sformatf("card %0d: status %h, ABORT 3 not held or its PREPARE still open", c, part_status[c]));
        held_first[c] = vote_sent[c].size();
      end
      @(negedge clk);
      for (int c = 1; c < N; c++) set_builder(c, B_PREPARED, 16'd2);
      repeat (200) @(posedge clk);
      for (int c = 1; c < N; c++) check_no_vote(c, held_first[c], "2 shown after ABORT 3 was held");
      for (int c = 0; c < N; c++) set_next(c, B_PREPARED, 16'd4);
      @(negedge clk);
      set_builder(0, B_PREPARED, 16'd4);
      run_start(16'd4);
      wait_coord_idle(40000);
      check(coord_status[0][5:4] == DECISION_COMMIT && coord_status[0][31:16] == 16'd4,
            $sformatf("coordinator status %h, expected 4 committed", coord_status[0]));
      wait_time(commit_time_sent(16'd4));
      repeat (50) @(posedge clk);
      check_decided(16'd2, 4'b1110, 2);
      check_decided(16'd4, '1, 1);

      // card 3 builds 2 slowly and is cut off, 2 aborts by the vote timeout with card 3 lagging, card 2 is cut off through
      // batch 3, and card 3 returns while 3 is decided, so its held ABORT 2 is replaced by ABORT 3 before 2 is shown
      reset_all();
      ack_wait = 32'd2000;
      for (int b = 1; b <= 4; b++) forget(16'(b));
      coord_commit(16'd1, 0);
      repeat (100) @(posedge clk);
      for (int c = 0; c < N; c++) set_builder(c, c == 3 ? B_BUILDING : B_PREPARED, c == 3 ? 16'd1 : 16'd2);
      for (int c = 0; c < 3; c++) set_next(c, B_PREPARED, 16'd3);
      run_start(16'd2);
      repeat (600) @(posedge clk);
      check(part_status[3][3], $sformatf("card 3: status %h, no PREPARE 2 open", part_status[3]));
      cut = 4'b1000;
      wait_coord_idle(20000);
      check(coord_status[0][5:4] == DECISION_ABORT && coord_unacked[0] == 16'h0008,
            $sformatf("coordinator status %h unacked %h, expected 2 aborted with card 3 lagging", coord_status[0], coord_unacked[0]));
      while (!(bst[0] == B_PREPARED && bnum[0] == 16'd3 && bst[1] == B_PREPARED && bnum[1] == 16'd3)) @(posedge clk);
      @(negedge clk);
      set_builder(2, B_PREPARED, 16'd3);
      for (int c = 0; c < 3; c++) set_next(c, B_PREPARED, 16'd4);
      cut = 4'b1100;
      run_start(16'd3);
      wait_limit = 0;
      while (coord_status[0][2:0] != 3'd4 && wait_limit < 20000) begin
        @(posedge clk);
        wait_limit++;
      end
      repeat (20) @(posedge clk);
      cut = 4'b0100;
      wait_limit = 0;
      while (!(part_status[3][31:16] == 16'd3 && part_status[3][6]) && wait_limit < 3000) begin
        @(posedge clk);
        wait_limit++;
      end
      check(part_status[3] == part_word(16'd3, DECISION_ABORT, 0, 1, 0),
            $sformatf("card 3: status %h, ABORT 3 not held or the PREPARE of 2 still open", part_status[3]));
      first = vote_sent[3].size();
      sync_before = out_of_sync_count[3];
      set_next(3, B_PREPARED, 16'd4);
      @(negedge clk);
      set_builder(3, B_PREPARED, 16'd2);
      repeat (100) @(posedge clk);
      check_no_vote(3, first, "2 shown after its ABORT was held and replaced");
      cut = '0;
      wait_coord_idle(20000);
      repeat (200) @(posedge clk);
      run_start(16'd4);
      wait_coord_idle(40000);
      repeat (100) @(posedge clk);
      check(card_decision[3][2] == 2 && out_of_sync_count[3] == sync_before,
            $sformatf("card 3: 2 decided %0d with %0d out-of-sync interrupts, expected aborted", card_decision[3][2],
                      out_of_sync_count[3] - sync_before));
      ack_wait = '0;
    end

    loss_pct = 10;
    dup_pct = 10;
    max_delay = 30;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    chassis_time = 64'd1000;
    reg_time = '0;
    rst_n = '0;
    start = 0;
    start_batch = '0;
    lead = 64'd4000;
    vote_timeout = 32'd3000;
    ack_wait = 32'd0;
    coord_mask = 16'hf;
    loss_pct = 10;
    dup_pct = 10;
    max_delay = 30;
    drop_commit_to = '0;
    cut = '0;
    offer_in_reset = 0;
    tbc_inc = 64'h0000_0000_0000_1001;
    tbc_peer_inc = '0;
    tbc_tx_seq = '0;
    tbc_rx_seq = '0;
    tbc_pending = '0;
    tbc_replied = '0;
    tbc_mute = 0;
    hold_0 = 0;
    acked_by_0 = '0;
    for (int c = 0; c < N; c++) begin
      set_builder(c, B_IDLE, 16'd0);
      set_next(c, B_IDLE, 16'd0);
      linger[c] = 1'b0;
      leave_next[c] = 1'b0;
      fail_reason[c] = FAIL_POOL;
      busy_until[c] = 0;
      tx_wait[c] = 0;
      decide_count[c] = 0;
      protocol_count[c] = 0;
      late_count[c] = 0;
      ack_timeout_count[c] = 0;
      recovery_wait_count[c] = 0;
      out_of_sync_count[c] = 0;
      last_flip_cycle[c] = -1;
      flip_count[c] = 0;
      tbc_delivered[c] = 0;
      tbc_retransmits[c] = 0;
      direct_frame[c].delete();
      for (int b = 0; b < MAX_BATCH; b++) card_decision[c][b] = 0;
    end
    for (int b = 0; b < MAX_BATCH; b++) batch_decision[b] = 0;
    for (int i = 0; i < NET; i++) net_used[i] = 0;
    repeat (5) @(posedge clk);
    rst_n = '1;
    repeat (5) @(posedge clk);

    if (COORD_EN) full_build_tests();
    modelled_tests();
    vote_tests();
    burst_tests();
    finished_record_tests();
    held_abort_tests();
    held_vote_tests();
    decision_meet_tests();

    if (errors == 0) $display("RESULT: PASS tb_tpc");
    else $display("RESULT: FAIL tb_tpc (%0d errors)", errors);
    $finish;
  end

  initial begin
    #4000000;
    $error("watchdog");
    $finish;
  end
endmodule
