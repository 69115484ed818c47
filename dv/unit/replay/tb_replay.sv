module tb_replay;

  import bf_pkg::*;

  localparam int BATCHES = 12;
  localparam int BATCH_CYCLES = 3000;
  localparam int ROOT_INDEX_W = VRF_IDX_W + 1;
  localparam int POOL_WORDS = 16;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;

  always #5 clk = !clk;

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog");
      $finish;
    end
  end

  logic root_touched = 1'b0;
  logic [VRF_W-1:0] root_vrf = '0;
  logic root_family = 1'b0;
  logic table_valid = 1'b0;
  logic [1:0] table_kind = 2'd1;
  logic [15:0] table_index = '0;
  logic table_ready;
  logic pending;
  logic overflow;
  logic start = 1'b0;
  logic active_epoch = 1'b0;
  logic busy;
  logic done;
  probe_t probe;
  logic probe_taken;
  probe_return_t probe_return;
  node_write_t write;
  logic write_done;
  nh_access_t access;
  logic access_done;
  nh_return_t access_return;

  bf_build_replay u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .root_touched(root_touched),
    .root_vrf(root_vrf),
    .root_family(root_family),
    .table_valid(table_valid),
    .table_kind(table_kind),
    .table_index(table_index),
    .table_ready(table_ready),
    .pending(pending),
    .overflow(overflow),
    .start(start),
    .active_epoch(active_epoch),
    .busy(busy),
    .done(done),
    .probe(probe),
    .probe_taken(probe_taken),
    .probe_return(probe_return),
    .write(write),
    .write_done(write_done),
    .access(access),
    .access_done(access_done),
    .access_return(access_return)
  );

  // table side, taking each request after a random wait, read data random and uncorrectable
  // one time in four
  logic take_q;
  logic [1:0] return_q;
  logic access_return_q;
  nh_return_t table_return_q;

  always @(posedge clk) begin
    take_q <= $urandom_range(3) != 0;
    return_q <= {return_q[0], probe_taken};
    access_return_q <= access_done && !access.op[0];
    if (access_done && !access.op[0]) begin
      table_return_q.data <= $urandom();
      table_return_q.size <= 7'($urandom_range(1, 64));
      for (int m = 0; m < MEMBERS; m++) begin
        table_return_q.members[m] <= MEMBER_DATA_W'($urandom());
      end
      table_return_q.uncorrectable <= $urandom_range(3) == 0;
    end
  end

  assign probe_taken = probe.valid && take_q;
  assign write_done = write.valid && take_q;
  assign access_done = access.valid && take_q;

  always_comb begin
    probe_return = '0;
    probe_return.valid = return_q[1];
    access_return = '0;
    if (access_return_q) begin
      access_return = table_return_q;
    end
    access_return.valid = access_return_q;
  end

  // every copy write carries what its read returned, poisoned when the read was uncorrectable
  nh_access_t read_q;
  nh_return_t read_return_q;
  int copies_poisoned = 0;
  int copies_clean = 0;

  always @(posedge clk) begin
    if (busy && access_done && !access.op[0]) begin
      read_q <= access;
    end
    if (access_return.valid) begin
      read_return_q <= access_return;
    end
    if (busy && access_done && access.op[0]) begin
      if (access.epoch == active_epoch || access.index != read_q.index || access.op[1] != read_q.op[1] ||
          access.epoch == read_q.epoch) begin
        $error("copy of %0h written to epoch %0d index %0h", read_q.index, access.epoch, access.index);
        errors++;
      end
      if (access.poison != read_return_q.uncorrectable) begin
        $error("copy of %0h: poison %0d after a read returned uncorrectable %0d", access.index, access.poison,
               read_return_q.uncorrectable);
        errors++;
      end
      if (access.op == NH_OP_WRITE_NH ? access.data != read_return_q.data :
          access.size != read_return_q.size || access.members != read_return_q.members) begin
        $error("copy of %0h: data not as read", access.index);
        errors++;
      end
      if (access.poison) begin
        copies_poisoned++;
      end else begin
        copies_clean++;
      end
    end
  end

  // copies seen during the replay
  int probed[int];
  int copied[int];

  always @(posedge clk) begin
    if (busy && probe_taken) begin
      probed[{probe.vrf[VRF_IDX_W-1:0], probe.family}]++;
    end
    if (busy && access_done && access.op[0]) begin
      copied[int'(access.op[1]) * 65536 + int'(access.index)]++;
    end
  end

  // touches: a root is held for a few cycles and changes only after a cycle without one,
  // as the route engine changes its root only between operations
  task automatic run_batch(input int batch);
    int root_words[POOL_WORDS];
    bit roots[int];
    bit tables[int];
    int run;
    int gap;
    logic [ROOT_INDEX_W-1:0] root;

    foreach (root_words[i]) root_words[i] = $urandom_range((1 << (ROOT_INDEX_W - 5)) - 1);
    run = 0;
    gap = 0;
    for (int c = 0; c < BATCH_CYCLES; c++) begin
      @(negedge clk);
      root_touched = 1'b0;
      table_valid = 1'b0;
      if (run > 0) begin
        root_touched = 1'b1;
        run--;
      end else if (gap > 0) begin
        gap--;
      end else if ($urandom_range(2) == 0) begin
        root = ROOT_INDEX_W'({root_words[$urandom_range(POOL_WORDS - 1)], 5'($urandom)});
        root_vrf = VRF_W'(root >> 1);
        root_family = root[0];
        roots[int'(root)] = 1'b1;
        root_touched = 1'b1;
        run = $urandom_range(3);
        gap = $urandom_range(3);
      end
      if (!root_touched && $urandom_range(3) == 0) begin
        table_kind = ($urandom_range(1) == 0) ? 2'd1 : 2'd2;
        table_index = 16'($urandom_range(63));
        tables[int'(table_kind[1]) * 65536 + int'(table_index)] = 1'b1;
        table_valid = 1'b1;
      end
    end
    @(negedge clk);
    root_touched = 1'b0;
    table_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (overflow) begin
      $error("batch %0d: log overflow with %0d roots", batch, roots.size());
      errors++;
    end

    // replay
    probed.delete();
    copied.delete();
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (busy) @(negedge clk);

    foreach (roots[r]) begin
      if (!probed.exists(r) || probed[r] != 1) begin
        $error("batch %0d: root %0d copied %0d times", batch, r, probed.exists(r) ? probed[r] : 0);
        errors++;
      end
    end
    foreach (probed[r]) begin
      if (!roots.exists(r)) begin
        $error("batch %0d: root %0d copied but never touched", batch, r);
        errors++;
      end
    end
    foreach (tables[t]) begin
      if (!copied.exists(t)) begin
        $error("batch %0d: table entry %0h never copied", batch, t);
        errors++;
      end
    end
    foreach (copied[t]) begin
      if (!tables.exists(t)) begin
        $error("batch %0d: table entry %0h copied but never touched", batch, t);
        errors++;
      end
    end
    $display("batch %0d: %0d roots, %0d table entries", batch, roots.size(), tables.size());
    active_epoch = !active_epoch;
  endtask

  initial begin
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    for (int b = 0; b < BATCHES; b++) run_batch(b);
    $display("copies %0d clean, %0d poisoned", copies_clean, copies_poisoned);
    if (copies_clean < 20 || copies_poisoned < 20) begin
      $error("too few copies of each kind");
      errors++;
    end
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
