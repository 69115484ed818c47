module bf_build_tree_join_hold
  import bf_build_tree_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic window,
  input logic right,
  input logic [SPAN_W-1:0] path_lo,
  input logic [SPAN_W-1:0] path_hi,
  input logic [SPAN_W-1:0] sibling_lo,
  input logic [SPAN_W-1:0] sibling_hi
);

  logic started_q = 1'b0;
  logic right_q;
  logic [SPAN_W-1:0] path_lo_q;
  logic [SPAN_W-1:0] path_hi_q;
  logic [SPAN_W-1:0] sibling_lo_q;
  logic [SPAN_W-1:0] sibling_hi_q;
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    right_q <= right;
    path_lo_q <= path_lo;
    path_hi_q <= path_hi;
    sibling_lo_q <= sibling_lo;
    sibling_hi_q <= sibling_hi;
  end

  logic held;
  assign held = (right == right_q) && (path_lo == path_lo_q) && (path_hi == path_hi_q)
      && (sibling_lo == sibling_lo_q) && (sibling_hi == sibling_hi_q);

  // reset at the start
  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // the span sources hold from the cycle of the shift's done through J_TRIM
  always_comb begin
`ifdef HOLD_ASSUME
    if (started_q && window) assume (held);
`else
    if (started_q && window) assert (held);
`endif
  end

endmodule

bind bf_build_tree_join bf_build_tree_join_hold u_hold (
  .clk(clk),
  .rst_n(rst_n),
  .window((state_q >= J_SPAN) && (state_q <= J_TRIM)),
  .right(shift_units_right),
  .path_lo(shift_join_path_lo),
  .path_hi(shift_join_path_hi),
  .sibling_lo(shift_units_sibling_lo),
  .sibling_hi(shift_units_sibling_hi)
);
