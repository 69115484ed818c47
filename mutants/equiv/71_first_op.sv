module bf_build_tree_first_op (
  input logic clk,
  input logic rst_n,
  input logic batch_begin,
  input logic op_valid
);

  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  logic begun_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      begun_q <= 1'b0;
    end else if (batch_begin) begin
      begun_q <= 1'b1;
    end
  end

  // no op reaches the route engine before its first batch begin after a reset
  always_comb begin
    if (!started_q) assume (!rst_n);
`ifdef FIRST_OP_ASSUME
    if (rst_n && !begun_q && !batch_begin) assume (!op_valid);
`elsif FIRST_OP_FREE
`else
    if (rst_n && !begun_q && !batch_begin) assert (!op_valid);
`endif
  end

endmodule

`ifdef FIRST_OP_BUILD
bind bf_build bf_build_tree_first_op u_first_op (
  .clk(clk),
  .rst_n(rst_n),
  .batch_begin(build_engine_batch_begin),
  .op_valid(build_engine_op_valid)
);
`endif
