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
    input logic        [ACL_TUPLES-1:0][ACL_ENTRY_COUNT_W-1:0]  entries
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
    .entries(entries)
);
