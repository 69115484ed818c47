module bf_acl_reduce
  import bf_pkg::*;
  import bf_acl_pkg::*;
#(
    // a power of two
    parameter int GROUPS = ACL_TUPLES / GROUP_TUPLES
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               valid_c7,
    input  logic                               epoch_c7,
    input  logic                               uncorrectable_c7,
    input  acl_candidate_t [GROUPS-1:0]        group_c8,
    input  acl_action_t    [1:0]               default_action,
    output acl_result_t                        acl_nh_result_c25
);

  localparam int DELAY = 25 - 9;

  if ((GROUPS & (GROUPS - 1)) != 0) begin : g_groups_check
    $error("bf_acl_reduce needs a power of two groups, not %0d", GROUPS);
  end

  logic valid_c8;
  logic epoch_c8;
  logic uncorrectable_c8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c8 <= 1'b0;
    end else begin
      valid_c8 <= valid_c7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c7) begin
      epoch_c8 <= epoch_c7;
      uncorrectable_c8 <= uncorrectable_c7;
    end
  end

  // cycle 8: the groups down to one in a tree, node i over nodes 2i and 2i+1, then the default
  // action or the error result
  acl_candidate_t [2*GROUPS-1:1] node_c8;
  /* verilator lint_off UNUSEDSIGNAL */
  acl_candidate_t best_c8;
  /* verilator lint_on UNUSEDSIGNAL */
  acl_result_t result_c8;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      node_c8[GROUPS+g] = group_c8[g];
    end
    for (int i = GROUPS - 1; i >= 1; i--) begin
      node_c8[i] = better(node_c8[2*i], node_c8[2*i+1]);
    end
    best_c8 = node_c8[1];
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
