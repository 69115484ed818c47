module bf_build_tree_shift_chk
  import bf_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic split_start,
  input logic join_start,
  input logic idle,
  input logic done,
  input logic probe_request,
  input logic probe_done
);

`ifndef SYNTHESIS

  // one caller at a time, and only while the unit is idle
  a_one_caller: assert property (@(posedge clk) disable iff (!rst_n) !(split_start && join_start));
  a_start_idle: assert property (@(posedge clk) disable iff (!rst_n) split_start || join_start |-> idle);
  a_done_busy: assert property (@(posedge clk) disable iff (!rst_n) done |-> !idle);

  // a sibling probe is answered before the next one is asked
  logic open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else if (probe_request) open_q <= 1'b1;
    else if (probe_done || idle) open_q <= 1'b0;
  end
  a_probe_once: assert property (@(posedge clk) disable iff (!rst_n) probe_request |-> !open_q);

`endif

endmodule

bind bf_build_tree_shift bf_build_tree_shift_chk u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .split_start(split_shift_start),
  .join_start(join_shift_start),
  .idle(state_q == H_IDLE),
  .done(shift_units_done),
  .probe_request(shift_path_probe || shift_path_drain),
  .probe_done(path_shift_probe_done)
);
