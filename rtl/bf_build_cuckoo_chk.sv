// a checker samples the reset for disable iff
/* verilator lint_off SYNCASYNCNET */
module bf_build_cuckoo_chk #(
  parameter int BUCKET_W = 13,
  parameter int BOUND = 32,
  parameter int READS_W = 6
) (
  input logic clk,
  input logic rst_n,
  input logic op_valid,
  input logic op_ready,
  input logic done,
  input logic idle,
  input logic shadow_epoch,
  input logic touch_valid,
  input logic [1:0] access_valid,
  input logic [1:0] access_write,
  input logic [1:0][BUCKET_W-1:0] access_bucket,
  input logic [1:0] access_done,
  input logic [READS_W-1:0] reads_q
);

`ifndef SYNTHESIS
  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // op handshake
  a_op_held: assert property (op_valid && !op_ready |=> op_valid);
  a_ready_idle: assert property (op_ready |-> idle);
  a_done_pulse: assert property (done |=> !done);
  a_done_busy: assert property (done |-> !idle);
  a_epoch_held: assert property (!idle |-> $stable(shadow_epoch));

  // bank requests are held until taken
  for (genvar w = 0; w < 2; w++) begin : g_way
    a_request_held: assert property (access_valid[w] && !access_done[w] |=>
                                     access_valid[w] && $stable(access_write[w]) && $stable(access_bucket[w]));
    a_done_requested: assert property (access_done[w] |-> access_valid[w]);
  end

  // a write goes alone, so a move never writes two rows in one frame
  a_one_write: assert property ((access_valid & access_write) != '0 |-> $onehot(access_valid));
  a_touch_write: assert property (touch_valid |-> (access_done & access_valid & access_write) != '0);

  // the search spends at most the bound
  a_reads_bound: assert property (int'(reads_q) <= BOUND);
`endif

endmodule

bind bf_build_cuckoo bf_build_cuckoo_chk #(
  .BUCKET_W(BUCKET_W),
  .BOUND(BOUND),
  .READS_W(READS_W)
) u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .op_valid(op_valid),
  .op_ready(op_ready),
  .done(done),
  .idle(idle),
  .shadow_epoch(shadow_epoch),
  .touch_valid(touch_valid),
  .access_valid(access_valid),
  .access_write(access_write),
  .access_bucket(access_bucket),
  .access_done(access_done),
  .reads_q(reads_q)
);
