module bf_build_host import bf_pkg::*; (
  input  logic clk,
  input  logic rst_n,
  input  logic shadow_epoch,

  // host routes from the parser
  input  logic op_valid,
  input  host_op_t op,
  output logic op_ready,

  // batch
  output logic fail,
  output fail_reason_e fail_reason,
  output logic idle,
  output logic log_overflow,
  input  logic replay_start,
  output logic replay_busy,

  // entries in use
  output logic [15:0] count_a,
  output logic [15:0] count_b,

  // host rows
  output host_a_access_t build_host_a_access,
  input  host_a_return_t host_build_a_return,
  output host_b_access_t build_host_b_access,
  input  host_b_return_t host_build_b_return
);

  localparam int LOG_DEPTH = REDUCED ? 256 : 2048;
  localparam logic [1:0] OP_SET = 2'd0;
  localparam logic [1:0] OP_DELETE = 2'd1;
  localparam logic [1:0] OP_SYNC = 2'd2;
  localparam int ADDR_HIGH_W = ADDR_W / 2;
  localparam logic [HOST_B_KEY_W-1:0] B_GROUP_MASK = {{VRF_IDX_W{1'b1}}, {ADDR_HIGH_W{1'b1}},
                                                      {(ADDR_HIGH_W + PLEN_W){1'b0}}};

  // route copy
  // The route is copied here before it goes to an installer, because the installers' accepts
  // enable several hundred key flops and must not wait on the parser's head. The parser is
  // released when an installer takes the copy.
  logic held_q;
  host_op_t held_op_q;
  logic held_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (!held_q) begin
      held_q <= op_valid;
    end else if (held_ready) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!held_q) begin
      held_op_q <= op;
    end
  end

  // keys and payload
  logic [HOST_A_KEY_W-1:0] key_a;
  logic [HOST_B_KEY_W-1:0] key_b;
  logic [HOST_DATA_W-1:0] data;
  logic [1:0] kind;

  assign key_a = {held_op_q.vrf, held_op_q.family, held_op_q.addr};
  assign key_b = {held_op_q.vrf, held_op_q.addr, held_op_q.length};
  assign data = {held_op_q.ecmp, held_op_q.index};
  assign kind = held_op_q.remove ? OP_DELETE : OP_SET;

  // table A
  logic a_valid;
  logic a_ready;
  logic [1:0] a_kind;
  logic a_way;
  logic [HOST_A_BUCKET_W-1:0] a_bucket;
  logic a_done;
  fail_reason_e a_reason;
  logic a_taken;
  logic [2:0] a_freed;
  logic a_idle;
  logic a_touch_valid;
  logic a_touch_way;
  logic [HOST_A_BUCKET_W-1:0] a_touch_bucket;
  logic a_overflow;
  logic a_replay_busy;
  logic a_sync_valid;
  logic a_sync_way;
  logic [HOST_A_BUCKET_W-1:0] a_sync_bucket;

  assign a_valid = a_replay_busy ? a_sync_valid : held_q && !held_op_q.table_b;
  assign a_kind = a_replay_busy ? OP_SYNC : kind;
  assign a_way = a_sync_way;
  assign a_bucket = a_sync_bucket;

  bf_build_cuckoo #(
    .KEY_W(HOST_A_KEY_W),
    .DATA_W(HOST_DATA_W),
    .WAYS(2),
    .BUCKETS(HOST_A_BUCKETS),
    .ENTRIES(HOST_ENTRIES),
    .BOUND(HOST_BOUND),
    .HASH_LATENCY(HOST_HASH_LATENCY)
  ) u_cuckoo_a (
    .clk(clk),
    .rst_n(rst_n),
    .shadow_epoch(shadow_epoch),
    .op_valid(a_valid),
    .op_ready(a_ready),
    .op_kind(a_kind),
    .op_key(key_a),
    .op_data(data),
    .op_way(a_way),
    .op_bucket(a_bucket),
    .done(a_done),
    .done_reason(a_reason),
    .done_taken(a_taken),
    .done_freed(a_freed),
    .idle(a_idle),
    .touch_valid(a_touch_valid),
    .touch_way(a_touch_way),
    .touch_bucket(a_touch_bucket),
    .hash_key(build_host_a_access.hash_key),
    .hash_bucket(host_build_a_return.hash_bucket),
    .access_valid(build_host_a_access.valid),
    .access_write(build_host_a_access.write),
    .access_bucket(build_host_a_access.bucket),
    .access_row(build_host_a_access.row),
    .access_done(host_build_a_return.done),
    .return_valid(host_build_a_return.return_valid),
    .return_row(host_build_a_return.row),
    .return_uncorrectable(host_build_a_return.uncorrectable)
  );

  bf_build_host_log #(
    .BUCKETS(HOST_A_BUCKETS),
    .DEPTH(LOG_DEPTH)
  ) u_log_a (
    .clk(clk),
    .rst_n(rst_n),
    .touch_valid(a_touch_valid),
    .touch_way(a_touch_way),
    .touch_bucket(a_touch_bucket),
    .overflow(a_overflow),
    .start(replay_start),
    .busy(a_replay_busy),
    .sync_valid(a_sync_valid),
    .sync_way(a_sync_way),
    .sync_bucket(a_sync_bucket),
    .sync_ready(a_ready),
    .sync_done(a_done)
  );

  // table B, at most eight entries in use per VRF and /64
  logic b_valid;
  logic b_ready;
  logic [1:0] b_kind;
  logic b_way;
  logic [HOST_B_BUCKET_W-1:0] b_bucket;
  logic b_done;
  fail_reason_e b_reason;
  logic b_taken;
  logic [2:0] b_freed;
  logic b_idle;
  logic b_touch_valid;
  logic b_touch_way;
  logic [HOST_B_BUCKET_W-1:0] b_touch_bucket;
  logic b_overflow;
  logic b_replay_busy;
  logic b_sync_valid;
  logic b_sync_way;
  logic [HOST_B_BUCKET_W-1:0] b_sync_bucket;

  assign b_valid = b_replay_busy ? b_sync_valid : held_q && held_op_q.table_b;
  assign b_kind = b_replay_busy ? OP_SYNC : kind;
  assign b_way = b_sync_way;
  assign b_bucket = b_sync_bucket;

  bf_build_cuckoo #(
    .KEY_W(HOST_B_KEY_W),
    .DATA_W(HOST_DATA_W),
    .WAYS(2),
    .BUCKETS(HOST_B_BUCKETS),
    .ENTRIES(HOST_ENTRIES),
    .BOUND(HOST_BOUND),
    .GROUP_LIMIT(HOST_B_LIMIT),
    .GROUP_MASK(B_GROUP_MASK),
    .HASH_LATENCY(HOST_HASH_LATENCY)
  ) u_cuckoo_b (
    .clk(clk),
    .rst_n(rst_n),
    .shadow_epoch(shadow_epoch),
    .op_valid(b_valid),
    .op_ready(b_ready),
    .op_kind(b_kind),
    .op_key(key_b),
    .op_data(data),
    .op_way(b_way),
    .op_bucket(b_bucket),
    .done(b_done),
    .done_reason(b_reason),
    .done_taken(b_taken),
    .done_freed(b_freed),
    .idle(b_idle),
    .touch_valid(b_touch_valid),
    .touch_way(b_touch_way),
    .touch_bucket(b_touch_bucket),
    .hash_key(build_host_b_access.hash_key),
    .hash_bucket(host_build_b_return.hash_bucket),
    .access_valid(build_host_b_access.valid),
    .access_write(build_host_b_access.write),
    .access_bucket(build_host_b_access.bucket),
    .access_row(build_host_b_access.row),
    .access_done(host_build_b_return.done),
    .return_valid(host_build_b_return.return_valid),
    .return_row(host_build_b_return.row),
    .return_uncorrectable(host_build_b_return.uncorrectable)
  );

  bf_build_host_log #(
    .BUCKETS(HOST_B_BUCKETS),
    .DEPTH(LOG_DEPTH)
  ) u_log_b (
    .clk(clk),
    .rst_n(rst_n),
    .touch_valid(b_touch_valid),
    .touch_way(b_touch_way),
    .touch_bucket(b_touch_bucket),
    .overflow(b_overflow),
    .start(replay_start),
    .busy(b_replay_busy),
    .sync_valid(b_sync_valid),
    .sync_way(b_sync_way),
    .sync_bucket(b_sync_bucket),
    .sync_ready(b_ready),
    .sync_done(b_done)
  );

  // the parser waits for the installer of its table
  assign held_ready = !a_replay_busy && !b_replay_busy && (held_op_q.table_b ? b_ready : a_ready);
  assign op_ready = held_q && held_ready;

  // failures, table A first when both end in one cycle
  always_comb begin
    fail = 1'b0;
    fail_reason = FAIL_NONE;
    if (a_done && a_reason != FAIL_NONE) begin
      fail = 1'b1;
      fail_reason = a_reason;
    end else if (b_done && b_reason != FAIL_NONE) begin
      fail = 1'b1;
      fail_reason = b_reason;
    end
  end

  // entries in use, from the placement of a new key to the replay that frees it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_a <= '0;
      count_b <= '0;
    end else begin
      if (a_done) begin
        count_a <= count_a + 16'(a_taken) - 16'(a_freed);
      end
      if (b_done) begin
        count_b <= count_b + 16'(b_taken) - 16'(b_freed);
      end
    end
  end

  assign idle = a_idle && b_idle && !held_q;
  assign log_overflow = a_overflow || b_overflow;
  assign replay_busy = a_replay_busy || b_replay_busy;

endmodule
