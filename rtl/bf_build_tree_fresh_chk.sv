module bf_build_tree_fresh_chk (
  input logic clk,
  input logic rst_n,
  input logic lookup,
  input logic set,
  input logic clear,
  input logic queue_full,
  input logic queue_empty,
  input logic set_busy
);

`ifndef SYNTHESIS

  a_set_room: assert property (@(posedge clk) disable iff (!rst_n) set |-> !queue_full);

  // Retirement clears whole words, which is exact only while no set of the batch is still open.
  a_clear_alone: assert property (@(posedge clk) disable iff (!rst_n)
    clear |-> !lookup && !set && queue_empty && !set_busy);

`endif

endmodule

bind bf_build_tree_fresh bf_build_tree_fresh_chk u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .lookup(lookup),
  .set(set),
  .clear(clear),
  .queue_full(queue_full),
  .queue_empty(queue_empty),
  .set_busy(state_q != S_IDLE)
);
