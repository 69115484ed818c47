module bf_acl_reduce
  import bf_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             valid_c7,
    input  logic                             epoch_c7,
    input  logic                             uncorrectable_c7,
    input  logic        [ACL_TUPLES-1:0]     hit_c7,
    input  acl_half_t   [ACL_TUPLES-1:0]     half_c7,
    input  acl_action_t [1:0]                default_action,
    output acl_result_t                      acl_nh_result_c25
);

  localparam int DELAY = 25 - 9;

  typedef struct packed {
    logic hit;
    logic [ACL_PRIORITY_W-1:0] rule_priority;
    acl_action_t action;
  } candidate_t;

  // the left candidate is the lower tuple, so it keeps a tie
  function automatic candidate_t better(input candidate_t left, input candidate_t right);
    if (right.hit && (!left.hit || right.rule_priority > left.rule_priority)) begin
      return right;
    end
    return left;
  endfunction

  // cycle 7: sixteen tuples down to four
  candidate_t [ACL_TUPLES-1:0] tuple_c7;
  candidate_t [3:0] group_c7;
  candidate_t [3:0] group_c8;
  logic valid_c8;
  logic epoch_c8;
  logic uncorrectable_c8;

  always_comb begin
    candidate_t [7:0] pair;
    for (int t = 0; t < ACL_TUPLES; t++) begin
      tuple_c7[t].hit = hit_c7[t];
      tuple_c7[t].rule_priority = half_c7[t].rule_priority;
      tuple_c7[t].action = half_c7[t].action;
    end
    for (int p = 0; p < 8; p++) begin
      pair[p] = better(tuple_c7[2*p], tuple_c7[2*p+1]);
    end
    for (int g = 0; g < 4; g++) begin
      group_c7[g] = better(pair[2*g], pair[2*g+1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c8 <= 1'b0;
    end else begin
      valid_c8 <= valid_c7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c7) begin
      group_c8 <= group_c7;
      epoch_c8 <= epoch_c7;
      uncorrectable_c8 <= uncorrectable_c7;
    end
  end

  // cycle 8: four down to one, then the default action or the error result
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t best_c8;
  /* verilator lint_on UNUSEDSIGNAL */
  acl_result_t result_c8;

  always_comb begin
    best_c8 = better(better(group_c8[0], group_c8[1]), better(group_c8[2], group_c8[3]));
    result_c8 = '0;
    if (uncorrectable_c8) begin
      result_c8.uncorrectable = 1'b1;
      result_c8.action = ACL_DENY;
    end else if (best_c8.hit) begin
      result_c8.hit = 1'b1;
      result_c8.action = best_c8.action.action;
      result_c8.count = best_c8.action.count;
      result_c8.redirect_ecmp = best_c8.action.redirect_ecmp;
      result_c8.redirect_index = best_c8.action.redirect_index;
    end else begin
      result_c8.action = default_action[epoch_c8].action;
      result_c8.count = default_action[epoch_c8].count;
      result_c8.redirect_ecmp = default_action[epoch_c8].redirect_ecmp;
      result_c8.redirect_index = default_action[epoch_c8].redirect_index;
    end
  end

  // cycles 9 to 25: the result waits for the route
  logic [DELAY-1:0] valid_q;
  acl_result_t result_q[DELAY+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DELAY-2:0], valid_c8};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c8) begin
      result_q[0] <= result_c8;
    end
    for (int i = 1; i <= DELAY; i++) begin
      if (valid_q[i-1]) begin
        result_q[i] <= result_q[i-1];
      end
    end
  end

  assign acl_nh_result_c25 = result_q[DELAY];

endmodule
