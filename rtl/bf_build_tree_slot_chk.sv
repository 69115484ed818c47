module bf_build_tree_slot_chk (
  input logic clk,
  input logic rst_n,
  input logic idle,
  input logic fetch_valid,
  input logic compare_valid,
  input logic rule_valid
);

`ifndef SYNTHESIS

  // The pass pipeline drains before the unit goes idle, and holds nothing out of reset. Reset
  // is part of the antecedent instead of a disable iff, because the simulator kept memory for
  // every attempt of this nearly always true antecedent under disable iff, over 300 MB a card
  // in the first 50,000 cycles of a top-level test.
  a_idle_drained: assert property (@(posedge clk)
    rst_n && idle |-> !fetch_valid && !compare_valid && !rule_valid);

`endif

endmodule

bind bf_build_tree_slot bf_build_tree_slot_chk u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .idle(state_q == S_IDLE),
  .fetch_valid(fetch_valid_q),
  .compare_valid(cmp_valid_q),
  .rule_valid(rule_valid_q)
);
