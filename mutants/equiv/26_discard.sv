module bf_build_discard_check (
  input logic clk,
  input logic rst_n,
  input logic discard,
  input logic parse_in_body
);

  // reset in the first cycle
  logic first_q = 1'b1;
  logic discard_q = 1'b0;
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    discard_q <= discard;
  end

  // the parser is never in the body of a record when the discard falls
  always_comb begin
    if (first_q) assume (!rst_n);
    if (discard_q && !discard) assert (!parse_in_body);
  end

endmodule

// the parser's state names cannot be reached from here, so P_BODY is given by its encoding
bind bf_build bf_build_discard_check u_discard_check (
  .clk(clk),
  .rst_n(rst_n),
  .discard(parse_discard),
  .parse_in_body(u_parse.state_q == 4'd1)
);
