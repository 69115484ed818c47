// a checker reads parts of whole buses and samples the reset for disable iff
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module bf_nh_chk
  import bf_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input tree_result_t             tree_nh_result_c25,
    input nh_access_t               build_nh_access,
    input logic                     nh_build_access_done,
    input nh_return_t               nh_build_return,
    input logic                     m_res_tvalid,
    input logic         [RES_W-1:0] m_res_tdata,
    input logic                     nh_mem_exit,
    input logic                     nh_mem_exit_epoch,
    input mem_error_t               nh_csr_corrected,
    input mem_error_t               nh_csr_uncorrectable
);

`ifndef SYNTHESIS
  localparam int DELAY = LATENCY - 25;

  result_t result;
  logic group_op;
  logic [DELAY-1:0] valid_pipe_q;
  logic [DELAY-1:0] exit_pipe_q;
  logic [DELAY-1:0] epoch_pipe_q;
  logic [DELAY-1:0] group_done_pipe_q;
  logic [DELAY-1:0] nh_done_pipe_q;
  logic [DELAY-1:0] read_pipe_q;

  assign result = result_t'(m_res_tdata);
  assign group_op = build_nh_access.op == NH_OP_READ_GROUP || build_nh_access.op == NH_OP_WRITE_GROUP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
      exit_pipe_q <= '0;
      epoch_pipe_q <= '0;
      group_done_pipe_q <= '0;
      nh_done_pipe_q <= '0;
      read_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[DELAY-2:0], tree_nh_result_c25.valid};
      exit_pipe_q <= {exit_pipe_q[DELAY-2:0], tree_nh_result_c25.valid || tree_nh_result_c25.probe};
      epoch_pipe_q <= {epoch_pipe_q[DELAY-2:0], tree_nh_result_c25.epoch};
      group_done_pipe_q <= {
        group_done_pipe_q[DELAY-2:0], tree_nh_result_c25.slot && build_nh_access.valid && group_op
      };
      nh_done_pipe_q <= {
        nh_done_pipe_q[DELAY-2:0], tree_nh_result_c25.slot && build_nh_access.valid && !group_op
      };
      read_pipe_q <= {read_pipe_q[DELAY-2:0], !build_nh_access.op[0]};
    end
  end

  // input token
  a_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n) tree_nh_result_c25.slot |-> !tree_nh_result_c25.valid);
  a_probe_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) tree_nh_result_c25.probe |-> tree_nh_result_c25.slot);

  // fixed latency through the unit
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_tvalid == valid_pipe_q[DELAY-1]);
  a_exit :
  assert property (@(posedge clk) disable iff (!rst_n) nh_mem_exit == exit_pipe_q[DELAY-1]);
  a_exit_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) nh_mem_exit |-> nh_mem_exit_epoch == epoch_pipe_q[DELAY-1]);
  a_result_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_tvalid |-> result.epoch == epoch_pipe_q[DELAY-1]);

  // builder access in slot positions only
  a_access_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      nh_build_access_done == (group_done_pipe_q[2] || nh_done_pipe_q[DELAY-1]));
  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_nh_access.valid && !nh_build_access_done |=> build_nh_access.valid && $stable(
      build_nh_access
  ));
  a_return_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      nh_build_return.valid |-> nh_build_access_done);
  a_return_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      nh_build_access_done |-> nh_build_return.valid == (group_done_pipe_q[2] ? read_pipe_q[2] : read_pipe_q[DELAY-1]));
  a_poison_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_nh_access.valid && build_nh_access.poison |-> build_nh_access.op[0]);

  // result fields
  a_uncorrectable_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_res_tvalid && result.uncorrectable |-> !result.route_hit);
  a_miss_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_res_tvalid && !result.route_hit |-> result.source == SRC_NONE && result.prefix_len == '0 && !result.ecmp &&
      result.member == '0 && result.nh_index == '0 && result.nh_data == '0);
  a_member_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_tvalid && !result.ecmp |-> result.member == '0);
  a_pad_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_res_tvalid |-> result.pad == '0);

  // error events
  a_corrected_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      nh_csr_corrected.valid |-> nh_csr_corrected.table_id inside {4'd6, 4'd7});
  a_uncorrectable_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      nh_csr_uncorrectable.valid |-> nh_csr_uncorrectable.table_id inside {4'd6, 4'd7});
  a_events_from_lookups :
  assert property (@(posedge clk) disable iff (!rst_n)
      nh_csr_corrected.valid || nh_csr_uncorrectable.valid |-> m_res_tvalid);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind bf_nh bf_nh_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tree_nh_result_c25(tree_nh_result_c25),
    .build_nh_access(build_nh_access),
    .nh_build_access_done(nh_build_access_done),
    .nh_build_return(nh_build_return),
    .m_res_tvalid(m_res_tvalid),
    .m_res_tdata(m_res_tdata),
    .nh_mem_exit(nh_mem_exit),
    .nh_mem_exit_epoch(nh_mem_exit_epoch),
    .nh_csr_corrected(nh_csr_corrected),
    .nh_csr_uncorrectable(nh_csr_uncorrectable)
);
