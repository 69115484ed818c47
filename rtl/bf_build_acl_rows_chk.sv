// a checker reads parts of whole buses and samples the reset for disable iff
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module bf_build_acl_rows_chk
  import bf_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input acl_access_t [ACL_WAYS-1:0]                           build_acl_access,
    input logic        [ACL_WAYS-1:0]                           acl_build_access_done,
    input acl_return_t [ACL_WAYS-1:0]                           acl_build_return,
    input logic        [ACL_TUPLES-1:0][ACL_ENTRY_COUNT_W-1:0]  entries,
    input logic                                                 touch_valid,
    input logic        [ACL_TUPLE_W:0]                          touch_bank,
    input logic        [ACL_BUCKET_W-1:0]                       touch_bucket,
    input logic                                                 touch_busy,
    input logic                                                 replay_start,
    input logic                                                 replay_busy,
    input logic                                                 scan_check,
    input logic        [ACL_TUPLE_W:0]                          scan_bank,
    input logic        [ACL_BUCKET_W-1:0]                       scan_bucket,
    input logic                                                 scan_touched,
    input logic                                                 scan_bank_check,
    input logic                                                 sync_done
);

`ifndef SYNTHESIS
  // The entry count takes each row write against the row the op last read in that way, so a write
  // must follow a read of the same tuple and bucket.
  logic [ACL_WAYS-1:0] read_seen_q;
  logic [ACL_WAYS-1:0][ACL_TUPLE_W-1:0] read_tuple_q;
  logic [ACL_WAYS-1:0][ACL_BUCKET_W-1:0] read_bucket_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen_q <= '0;
    end else begin
      for (int w = 0; w < ACL_WAYS; w++) begin
        if (acl_build_return[w].valid) begin
          read_seen_q[w] <= 1'b1;
          read_tuple_q[w] <= build_acl_access[w].tuple;
          read_bucket_q[w] <= build_acl_access[w].bucket;
        end
      end
    end
  end

  for (genvar w = 0; w < ACL_WAYS; w++) begin : g_way
    a_write_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        acl_build_access_done[w] && build_acl_access[w].write |->
        read_seen_q[w] && read_tuple_q[w] == build_acl_access[w].tuple &&
        read_bucket_q[w] == build_acl_access[w].bucket);
  end

  for (genvar t = 0; t < ACL_TUPLES; t++) begin : g_tuple
    a_entries_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        entries[t] <= ACL_ENTRY_COUNT_W'(ACL_WAYS * ACL_BUCKETS * ACL_SLOTS));
  end

  // A touch is a read and a write of its bank's word, which is exact only while no other touch
  // or scan uses the word.
  a_touch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) touch_valid |-> !touch_busy);

  a_touch_outside_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (touch_valid || touch_busy) |-> !replay_busy && !replay_start);

  // touched rows as the replay must find them
  logic [ACL_TUPLES*ACL_WAYS-1:0][ACL_BUCKETS-1:0] model_touched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_touched_q <= '0;
    end else begin
      if (touch_valid) begin
        model_touched_q[touch_bank][touch_bucket] <= 1'b1;
      end
      if (sync_done) begin
        model_touched_q[scan_bank][scan_bucket] <= 1'b0;
      end
    end
  end

  a_scan_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_check |-> scan_touched == model_touched_q[scan_bank][scan_bucket]);

  a_untouched_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_bank_check |-> model_touched_q[scan_bank] == '0);

  a_replay_clears_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_busy ##1 !replay_busy |-> model_touched_q == '0);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind bf_build_acl_rows bf_build_acl_rows_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .build_acl_access(build_acl_access),
    .acl_build_access_done(acl_build_access_done),
    .acl_build_return(acl_build_return),
    .entries(entries),
    .touch_valid(touch_valid),
    .touch_bank({tuple_q, touch_way}),
    .touch_bucket(touch_bucket),
    .touch_busy(touch_q != T_IDLE),
    .replay_start(replay_start),
    .replay_busy(replay_busy),
    .scan_check(replay_q == R_SCAN && scan_loaded_q),
    .scan_bank_check(replay_q == R_SCAN && !bank_touched_q[bank_q]),
    .scan_bank(bank_q),
    .scan_bucket(bucket_q),
    .scan_touched(scan_touched),
    .sync_done(replay_q == R_WAIT && installer_done)
);
