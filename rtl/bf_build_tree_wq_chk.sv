module bf_build_tree_wq_chk
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic push,
  input logic full,
  input logic near_full,
  input logic empty,
  input logic write_done,
  input logic [WQ_DEPTH-1:0] find_select,
  input logic [WQ_DEPTH-1:0] found,
  input logic [WQ_DEPTH-1:0] land,
  input node_t [WQ_DEPTH-1:0] word
);

`ifndef SYNTHESIS

  // a pushed node is never dropped, and only a pending write completes
  a_push_room: assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);
  a_done_pending: assert property (@(posedge clk) disable iff (!rst_n) write_done |-> !empty);

  // the split pushes on the near-full flag of the cycle before, so a clear flag must leave room a cycle on
  a_near_full_room: assert property (@(posedge clk) disable iff (!rst_n) !near_full |=> !full);

  // a word matched to a probe return is read a cycle later, so only its own landing may change it
  a_select_one: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(find_select));

  // the level returns the word of its own copy of the match, which must be the path's select
  a_select_found: assert property (@(posedge clk) disable iff (!rst_n) find_select != '0 |-> find_select == found);
  for (genvar s = 0; s < WQ_DEPTH; s++) begin : g_slot
    a_select_stable: assert property (@(posedge clk) disable iff (!rst_n) find_select[s] |-> $stable(word[s]) || $past(land[s]));
  end

`endif

endmodule

bind bf_build_tree_wq_level bf_build_tree_wq_chk u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .push(push),
  .full(full),
  .near_full(near_full),
  .empty(empty),
  .write_done(write_done),
  .find_select(find_select),
  .found(found_q),
  .land(land_q),
  .word(word_q)
);
