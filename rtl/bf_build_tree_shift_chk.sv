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
  input logic probe_done,
  input logic copies_agree,
  input logic copies_match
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

  // The control copies agree, and hold their sources' values, where the shift reads them. The
  // random start state of the unit tests parts them until their first load.
  a_copies_agree: assert property (@(posedge clk) disable iff (!rst_n) copies_agree);
  a_copies_match: assert property (@(posedge clk) disable iff (!rst_n) copies_match);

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
  .probe_done(path_shift_probe_done),
  // the rotation keeps five control copies for each key place
  .copies_agree(((state_q != H_ROTATE)
    || ((u_select.place_ctl_q === {(bf_build_tree_pkg::WIDE_KEYS + WIDE_SLOTS){u_select.place_ctl_q[0]}})
    && (u_rotate.rotate_ctl_q === {(5 * bf_build_tree_pkg::WIDE_KEYS + 2 * WIDE_SLOTS){u_rotate.rotate_ctl_q[0]}})
    && (u_rotate.donor_span_q === {WIDE_SLOTS{u_rotate.donor_span_q[0]}})
    && (u_rotate.base_span_q === {WIDE_SLOTS{u_rotate.base_span_q[0]}})))
    && ((state_q != H_LIFT) || ((entry_cpl_q === {WIDE_SLOTS{entry_cpl_q[0]}})
    && (push_cpl_q === {WIDE_SLOTS{push_cpl_q[0]}})))),
  .copies_match(((state_q != H_CHECK) || (u_select.place_ctl_q[0].family === seq_shift_family))
    && ((state_q != H_ROTATE) || ((u_select.place_ctl_q[0].under === underflow_q) && (u_rotate.rotate_ctl_q[0].amount === amount_q)
    && (u_rotate.rotate_ctl_q[0].swap === (underflow_q || moved))
    && (u_rotate.rotate_ctl_q[0].to_right === (underflow_q ^ right_q)))))
);
