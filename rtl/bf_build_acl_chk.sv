// a checker reads parts of whole buses and samples the reset for disable iff
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module bf_build_acl_chk
  import bf_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         record_valid,
    input record_head_t record_head,
    input logic         record_done,
    input logic         record_malformed,
    input logic         check_start,
    input logic         busy,
    input logic         fail,
    input logic         replay_start,
    input logic         replay_busy,
    input logic         rule_issue_q,
    input logic         rule_wait_q
);

`ifndef SYNTHESIS
  // record handshake with the parser
  a_done_for_record :
  assert property (@(posedge clk) disable iff (!rst_n) record_done |-> record_valid);
  a_malformed_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) record_malformed |-> record_done);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) record_done |=> !record_done);
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !record_done |=> record_valid && $stable(record_head));

  // one rule op at a time, and none across the batch end or the replay
  a_issue_or_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !(rule_issue_q && rule_wait_q));
  a_check_after_ops :
  assert property (@(posedge clk) disable iff (!rst_n) check_start |-> !rule_issue_q && !rule_wait_q);
  a_replay_after_ops :
  assert property (@(posedge clk) disable iff (!rst_n) replay_start |-> !busy && !replay_busy);
  a_no_record_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) replay_busy |-> !record_valid);
  a_fail_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fail |=> !fail);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind bf_build_acl bf_build_acl_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .record_valid(record_valid),
    .record_head(record_head),
    .record_done(record_done),
    .record_malformed(record_malformed),
    .check_start(check_start),
    .busy(busy),
    .fail(fail),
    .replay_start(replay_start),
    .replay_busy(replay_busy),
    .rule_issue_q(rule_issue_q),
    .rule_wait_q(rule_wait_q)
);
