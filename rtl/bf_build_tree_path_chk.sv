module bf_build_tree_path_chk
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic walk_start,
  input logic walk_idle,
  input logic cow_start,
  input logic cow_idle,
  input logic [3:0] probe_requests,
  input logic probe_idle,
  input logic [3:0] flushes,
  input logic cache_write,
  input logic [LEVELS-1:0] written_levels,
  input logic [LEVELS-1:0] cached_levels,
  input logic [LEVELS-1:0] wq_push,
  input logic [LEVELS-1:0] wq_full,
  input logic [LEVELS-1:0] ret_load,
  input node_t ret_word [LEVELS],
  input logic [LEVELS-1:1][PTR_W-1:0] ret_edge_expect,
  input route_t [LEVELS-1:1] ret_edge_result,
  input logic locating,
  input logic [KEY_W-1:0] walk_key,
  input logic [LEVELS-1:1][SPAN_W-1:0] span_lo,
  input logic [LEVELS-1:1][SPAN_W-1:0] span_hi,
  input logic [LEVELS-1:1] in_span
);

`ifndef SYNTHESIS

  // requests reach an idle sequencer, one at a time
  a_walk_start_idle: assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> walk_idle);
  a_cow_start_idle: assert property (@(posedge clk) disable iff (!rst_n) cow_start |-> cow_idle);
  a_one_probe_request: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(probe_requests));
  a_probe_request_idle: assert property (@(posedge clk) disable iff (!rst_n) (probe_requests != '0) |-> probe_idle);
  a_one_flush: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(flushes));

  // other units change only nodes that are cached, and never while a walk runs
  a_write_cached: assert property (@(posedge clk) disable iff (!rst_n) (written_levels & ~cached_levels) == '0);
  a_write_after_walk: assert property (@(posedge clk) disable iff (!rst_n) cache_write |-> walk_idle);

  // a queue push never meets a full queue
  a_push_room: assert property (@(posedge clk) disable iff (!rst_n) (wq_push & wq_full) == '0);

  // the registered right edge equals its select from the return words once those are loaded
  logic [LEVELS-1:0] ret_loaded_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ret_loaded_q <= '0;
    else ret_loaded_q <= ret_loaded_q | ret_load;
  end

  for (genvar j = 1; j < LEVELS; j++) begin : g_edge
    a_edge_expect: assert property (@(posedge clk) disable iff (!rst_n) ret_loaded_q[j-1]
        |-> (ret_edge_expect[j] === ret_word[j-1].child[ret_word[j-1].header.count]));
    a_edge_result: assert property (@(posedge clk) disable iff (!rst_n) ret_loaded_q[j]
        |-> (ret_edge_result[j] === ret_word[j].result[ret_word[j].header.count]));
  end

  // the span compares taken in the start cycle and joined in W_LOCATE equal the whole compares
  for (genvar j = 1; j < LEVELS; j++) begin : g_span
    a_in_span: assert property (@(posedge clk) disable iff (!rst_n) locating
        |-> (in_span[j] === ((span_lo[j] <= {1'b0, walk_key}) && (span_hi[j] > {1'b0, walk_key}))));
  end

`endif

endmodule

bind bf_build_tree_path bf_build_tree_path_chk u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .walk_start(seq_path_walk_start),
  .walk_idle(walk_state_q == W_IDLE),
  .cow_start(seq_path_cow_start),
  .cow_idle(cow_state_q == C_IDLE),
  .probe_requests({walk_probe, walk_drain, shift_path_probe, shift_path_drain}),
  .probe_idle(probe_state_q == P_IDLE),
  .flushes({walk_state_q == W_EVICT, probe_state_q == P_PUSH, seq_path_flush, join_path_flush}),
  .cache_write(units_path_entry.valid || units_path_parent.valid || slot_path_route.valid),
  .written_levels(((units_path_entry.valid && !units_path_entry.enter) ? LEVELS'(1) << units_path_entry.level : '0)
      | (units_path_parent.valid ? LEVELS'(1) << units_path_parent.level : '0)
      | (slot_path_route.valid ? LEVELS'(1) << slot_path_route.level : '0)),
  .cached_levels(c_valid_q),
  .wq_push(path_wq_push),
  .wq_full(wq_path_full),
  .ret_load(raw_valid_q),
  .ret_word(ret_word_q),
  .ret_edge_expect(path_units_ret_edge_expect),
  .ret_edge_result(path_units_ret_edge_result),
  .locating(walk_state_q == W_LOCATE),
  .walk_key(walk_key_q),
  .span_lo(c_lo_q[LEVELS-1:1]),
  .span_hi(c_hi_q[LEVELS-1:1]),
  .in_span(in_span)
);
