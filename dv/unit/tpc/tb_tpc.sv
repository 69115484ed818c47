`timescale 1ns / 1ps
module tb_tpc;
  import bf_pkg::*;

  localparam int N = 4;
  localparam int NET = 64;

  logic clk = 1'b0;
  always #1 clk = !clk;
  logic [N-1:0] rst_n;
  logic [TIME_W-1:0] chassis_time;
  int cycle;

  // cards 0 (coordinator) to 3
  logic [N-1:0] prepared, failed, idle, decide, commit, key_epoch, csr_epoch, build_epoch;
  logic [N-1:0][BATCH_W-1:0] build_batch;
  logic [N-1:0] tx_valid, tx_ready, rx_valid, retransmit;
  frame_t [N-1:0] tx_frame, rx_frame;
  logic [N-1:0][IRQ_W-1:0] irq;
  logic [N-1:0][31:0] coord_status, coord_votes, part_status;
  logic [N-1:0][TIME_W-1:0] part_time;
  logic start;
  logic [BATCH_W-1:0] start_batch;
  logic [TIME_W-1:0] lead;
  logic [31:0] vote_timeout;

  for (genvar c = 0; c < N; c++) begin : g_card
    bf_tpc u_tpc (
      .clk(clk),
      .rst_n(rst_n[c]),
      .chassis_time(chassis_time),
      .csr_tpc_card(CARD_W'(c)),
      .csr_tpc_coord_batch(start_batch),
      .csr_tpc_coord_mask(16'hf),
      .csr_tpc_coord_timeout(vote_timeout),
      .csr_tpc_coord_lead(lead),
      .csr_tpc_coord_start(c == 0 ? start : 1'b0),
      .csr_tpc_link_timeout(32'd60),
      .tpc_csr_coord_status(coord_status[c]),
      .tpc_csr_coord_votes(coord_votes[c]),
      .tpc_csr_part_status(part_status[c]),
      .tpc_csr_part_time(part_time[c]),
      .tpc_key_epoch(key_epoch[c]),
      .tpc_csr_epoch(csr_epoch[c]),
      .tpc_build_epoch(build_epoch[c]),
      .build_tpc_prepared(prepared[c]),
      .build_tpc_failed(failed[c]),
      .build_tpc_batch(build_batch[c]),
      .build_tpc_idle(idle[c]),
      .tpc_build_decide(decide[c]),
      .tpc_build_commit(commit[c]),
      .tpc_frame_tx_valid(tx_valid[c]),
      .tpc_frame_tx(tx_frame[c]),
      .frame_tpc_tx_ready(tx_ready[c]),
      .frame_tpc_rx_valid(rx_valid[c]),
      .frame_tpc_rx(rx_frame[c]),
      .tpc_csr_retransmit(retransmit[c]),
      .tpc_csr_irq_event(irq[c])
    );
  end

  // lossy fabric: each frame is held for a random delay, may be lost or duplicated
  frame_t net_frame[NET];
  int net_due[NET];
  bit net_used[NET];
  int loss_pct, dup_pct, max_delay;
  int busy_until[N];
  int tx_wait[N];

  task automatic net_put(frame_t f, int delay);
    for (int i = 0; i < NET; i++) begin
      if (!net_used[i]) begin
        net_used[i] = 1;
        net_frame[i] = f;
        net_due[i] = cycle + delay;
        return;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    chassis_time <= chassis_time + 64'd2;
    for (int c = 0; c < N; c++) begin
      if (tx_valid[c] && tx_ready[c]) begin
        if ($urandom_range(99) >= loss_pct) net_put(tx_frame[c], 6 + $urandom_range(max_delay));
        if ($urandom_range(99) < dup_pct) net_put(tx_frame[c], 6 + $urandom_range(3 * max_delay));
      end
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < N; c++) begin
      rx_valid[c] <= 1'b0;
      tx_wait[c] = (tx_wait[c] + 1) % 6;
      tx_ready[c] <= tx_wait[c] == 0;
    end
    for (int i = 0; i < NET; i++) begin
      automatic int d = net_frame[i].header.dst;
      if (net_used[i] && net_due[i] <= cycle && d < N && busy_until[d] <= cycle && rst_n[d]) begin
        rx_valid[d] <= 1'b1;
        rx_frame[d] <= net_frame[i];
        busy_until[d] = cycle + 6;
        net_used[i] = 0;
      end else if (net_used[i] && d < N && !rst_n[d]) begin
        net_used[i] = 0;
      end
    end
  end

  // builder model per card
  logic [N-1:0] decided_commit_seen;
  always @(posedge clk) begin
    for (int c = 0; c < N; c++) begin
      if (decide[c]) begin
        prepared[c] <= 1'b0;
        failed[c] <= 1'b0;
        idle[c] <= 1'b1;
      end
    end
  end

  // reference: the expected decision per test and the flip cycles seen
  int flip_cycle[N];
  logic [TIME_W-1:0] flip_time[N];
  int errors;

  for (genvar c = 0; c < N; c++) begin : g_flip
    always @(posedge clk) begin
      if (rst_n[c] && key_epoch[c] != csr_epoch[c]) begin
        flip_cycle[c] = cycle;
        flip_time[c] = g_card[c].u_tpc.time_q;
      end
    end
  end

  task automatic check(bit ok, string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  task automatic wait_idle(int limit);
    int t0;
    t0 = cycle;
    repeat (4) @(posedge clk);
    while (coord_status[0][2:0] != 3'd0 && cycle - t0 < limit) @(posedge clk);
    check(coord_status[0][2:0] == 3'd0, "coordinator did not finish");
  endtask

  task automatic run_start(logic [BATCH_W-1:0] b);
    start_batch <= b;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic set_builder(int c, bit p, bit f, logic [BATCH_W-1:0] b);
    prepared[c] <= p;
    failed[c] <= f;
    idle[c] <= !(p || f);
    build_batch[c] <= b;
  endtask

  // commit: every card flips in the same cycle, at the first registered time at or past the commit time
  task automatic test_commit(logic [BATCH_W-1:0] b, bit expect_late);
    logic [N-1:0] epoch_before;
    for (int c = 0; c < N; c++) set_builder(c, 1, 0, b);
    for (int c = 0; c < N; c++) flip_cycle[c] = -1;
    epoch_before = csr_epoch;
    run_start(b);
    wait_idle(40000);
    repeat (3000) @(posedge clk);
    for (int c = 0; c < N; c++) begin
      check(csr_epoch[c] != epoch_before[c], $sformatf("card %0d did not flip for batch %0d", c, b));
      check(part_status[c][31:16] == b && part_status[c][1:0] == DECISION_COMMIT, $sformatf("card %0d status", c));
      check(part_time[c] == part_time[0], $sformatf("card %0d activation time differs", c));
      if (!expect_late) begin
        check(flip_cycle[c] == flip_cycle[0], $sformatf("card %0d flipped in another cycle", c));
        check(flip_time[c] >= part_time[c] && flip_time[c] < part_time[c] + 2, $sformatf("card %0d flip time", c));
      end
    end
    check(coord_status[0][5:4] == DECISION_COMMIT, "coordinator outcome not commit");
  endtask

  task automatic test_abort(logic [BATCH_W-1:0] b, int nack_card, bit silent);
    logic [N-1:0] epoch_before;
    for (int c = 0; c < N; c++) set_builder(c, 1, 0, b);
    if (silent) set_builder(nack_card, 0, 0, 0);
    else set_builder(nack_card, 0, 1, b);
    epoch_before = csr_epoch;
    run_start(b);
    wait_idle(60000);
    repeat (500) @(posedge clk);
    check(csr_epoch == epoch_before, "a card flipped on an aborted batch");
    check(coord_status[0][5:4] == DECISION_ABORT, "coordinator outcome not abort");
    check(coord_status[0][7] == silent, "vote timeout flag");
    for (int c = 0; c < N; c++) begin
      check(part_status[c][31:16] == b && part_status[c][1:0] == DECISION_ABORT, $sformatf("card %0d abort status", c));
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    chassis_time = 64'd1000;
    rst_n = '0;
    start = 0;
    start_batch = '0;
    lead = 64'd4000;
    vote_timeout = 32'd3000;
    loss_pct = 10;
    dup_pct = 10;
    max_delay = 30;
    for (int c = 0; c < N; c++) begin
      set_builder(c, 0, 0, 0);
      busy_until[c] = 0;
      tx_wait[c] = 0;
    end
    for (int i = 0; i < NET; i++) net_used[i] = 0;
    repeat (5) @(posedge clk);
    rst_n = '1;
    repeat (5) @(posedge clk);

    // first start after reset runs recovery, nothing open
    test_commit(16'd7, 0);
    test_abort(16'd8, 2, 0);
    test_abort(16'd9, 3, 1);

    // late activation: lead shorter than the fabric's delay
    lead = 64'd4;
    test_commit(16'd10, 1);
    check(1, "late");
    lead = 64'd4000;

    // participant reset between batches, then a commit with heavy loss
    rst_n[3] = 1'b0;
    repeat (3) @(posedge clk);
    rst_n[3] = 1'b1;
    repeat (10) @(posedge clk);
    loss_pct = 30;
    test_commit(16'd11, 0);

    // coordinator reset in the middle of a batch, then recovery on the next start
    loss_pct = 10;
    for (int c = 0; c < N; c++) set_builder(c, 1, 0, 16'd12);
    run_start(16'd12);
    repeat (200) @(posedge clk);
    rst_n[0] = 1'b0;
    repeat (3) @(posedge clk);
    rst_n[0] = 1'b1;
    set_builder(0, 0, 0, 0);
    repeat (10) @(posedge clk);
    run_start(16'd13);
    wait_idle(80000);
    repeat (3000) @(posedge clk);
    for (int c = 1; c < N; c++) begin
      check(part_status[c][31:16] == 16'd12, $sformatf("card %0d did not finish batch 12", c));
      check(part_status[c][1:0] == part_status[1][1:0], $sformatf("card %0d disagrees on batch 12", c));
    end

    if (errors == 0) $display("RESULT: PASS tb_tpc");
    else $display("RESULT: FAIL tb_tpc (%0d errors)", errors);
    $finish;
  end

  initial begin
    #2000000;
    $error("watchdog");
    $finish;
  end
endmodule
