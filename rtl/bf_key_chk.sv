// a checker reads parts of whole buses and samples the reset for disable iff
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module bf_key_chk
  import bf_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               mem_key_init_done,
    input logic               tpc_key_epoch,
    input logic               s_req_tvalid,
    input logic               s_req_tready,
    input logic   [REQ_W-1:0] s_req_tdata,
    input probe_t             build_key_probe,
    input logic               key_build_probe_taken,
    input token_t             key_tree_token_c1,
    input logic               key_mem_enter,
    input logic               key_mem_enter_epoch
);

`ifndef SYNTHESIS
  logic [3:0] frame_count_q;
  logic accept;
  logic slot_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q <= '0;
    end else begin
      frame_count_q <= frame_count_q + 1'b1;
    end
  end

  assign accept = s_req_tvalid && s_req_tready;
  assign slot_cycle = frame_count_q == 4'(SLOT_CYCLE);

  // ready pattern
  a_ready_pattern :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_key_init_done |-> s_req_tready == !slot_cycle);
  a_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !mem_key_init_done |-> !s_req_tready);

  // request port rules, as the slave sees them
  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_req_tvalid, s_req_tready}));
  a_req_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_tvalid && !s_req_tready |=> s_req_tvalid);
  a_req_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_tvalid && !s_req_tready |=> $stable(
      s_req_tdata
  ));

  // token
  a_token_valid :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> key_tree_token_c1.valid);
  a_token_no_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !accept |=> !key_tree_token_c1.valid);
  a_token_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> key_tree_token_c1.epoch == $past(
      tpc_key_epoch
  ));
  a_token_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_cycle |=> key_tree_token_c1.slot);
  a_token_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_cycle |=> !key_tree_token_c1.slot);
  a_token_probe_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) key_tree_token_c1.probe |-> key_tree_token_c1.slot);
  a_token_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n) key_tree_token_c1.slot |-> !key_tree_token_c1.valid);

  // probe handshake
  a_probe_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_cycle && mem_key_init_done && build_key_probe.valid |=> key_build_probe_taken);
  a_probe_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot_cycle && mem_key_init_done && build_key_probe.valid) |=> !key_build_probe_taken);
  a_probe_token :
  assert property (@(posedge clk) disable iff (!rst_n) key_build_probe_taken == key_tree_token_c1.probe);
  a_probe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_key_probe.valid && !key_build_probe_taken |=> build_key_probe.valid && $stable(
      build_key_probe
  ));

  // in-flight accounting
  a_enter :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_mem_enter == (key_tree_token_c1.valid || key_tree_token_c1.probe));
  a_enter_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_mem_enter |-> key_mem_enter_epoch == key_tree_token_c1.epoch);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind bf_key bf_key_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mem_key_init_done(mem_key_init_done),
    .tpc_key_epoch(tpc_key_epoch),
    .s_req_tvalid(s_req_tvalid),
    .s_req_tready(s_req_tready),
    .s_req_tdata(s_req_tdata),
    .build_key_probe(build_key_probe),
    .key_build_probe_taken(key_build_probe_taken),
    .key_tree_token_c1(key_tree_token_c1),
    .key_mem_enter(key_mem_enter),
    .key_mem_enter_epoch(key_mem_enter_epoch)
);
