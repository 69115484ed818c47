module bf_build_tree_miter
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic op_valid,
  input route_op_t op,
  input logic op_high,
  input logic shadow_epoch,
  input logic batch_begin,
  input logic probe_taken,
  input probe_return_t [LEVELS-1:0] probe_return,
  input logic [LEVELS-1:0] write_done,
  input logic [LEVELS-1:0] alloc_valid,
  input logic [LEVELS-1:0] alloc_ok,
  input logic [LEVELS-1:0][PTR_W-1:0] alloc_index,
  input logic [LEVELS-1:0] retired_alloc,
  input logic [LEVELS-1:0][PTR_W-1:0] retired_alloc_index
);

  bf_build_tree clean (
    .clk, .rst_n, .op_valid, .op, .op_high, .op_ready(), .op_done(), .op_fail(), .shadow_epoch, .batch_begin,
    .engine_idle(), .probe(), .probe_taken, .probe_return, .write(), .write_done, .alloc(), .alloc_valid, .alloc_ok,
    .alloc_index, .retired_alloc, .retired_alloc_index, .replace(), .replace_index(), .root_touched(),
    .root_touched_vrf(), .root_touched_family()
  );

  bf_build_tree mutant (
    .clk, .rst_n, .op_valid, .op, .op_high, .op_ready(), .op_done(), .op_fail(), .shadow_epoch, .batch_begin,
    .engine_idle(), .probe(), .probe_taken, .probe_return, .write(), .write_done, .alloc(), .alloc_valid, .alloc_ok,
    .alloc_index, .retired_alloc, .retired_alloc_index, .replace(), .replace_index(), .root_touched(),
    .root_touched_vrf(), .root_touched_family()
  );

  // proved of bf_build by the guarantee task, and also assumes reset in the first cycle
  bf_build_tree_first_op u_first_op (
    .clk,
    .rst_n,
    .batch_begin,
    .op_valid
  );

  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;

  logic begun;
  assign begun = u_first_op.begun_q;

  // registers without a reset start from the same unknown value in both copies
  always_comb begin
    if (first_q) begin
      assume (clean.u_seq.op_q == mutant.u_seq.op_q);
      assume (clean.u_seq.last_q == mutant.u_seq.last_q);
      assume (clean.u_seq.event_q == mutant.u_seq.event_q);
      assume (clean.u_seq.event_high_q == mutant.u_seq.event_high_q);
      assume (clean.u_seq.event_key_q == mutant.u_seq.event_key_q);
      assume (clean.u_seq.run_key_q == mutant.u_seq.run_key_q);
      assume (clean.u_seq.run_leaf_q == mutant.u_seq.run_leaf_q);
      assume (clean.u_seq.run_level_q == mutant.u_seq.run_level_q);
      assume (clean.u_seq.run_lo_q == mutant.u_seq.run_lo_q);
      assume (clean.u_seq.run_hi_q == mutant.u_seq.run_hi_q);
      assume (clean.u_seq.merge_le_q == mutant.u_seq.merge_le_q);
      assume (clean.u_seq.merge_eq_q == mutant.u_seq.merge_eq_q);
      assume (clean.u_seq.merge_lo_eq_q == mutant.u_seq.merge_lo_eq_q);
      assume (clean.u_seq.merge_pos_q == mutant.u_seq.merge_pos_q);
      assume (clean.u_seq.merge_present_q == mutant.u_seq.merge_present_q);
    end
  end

  // The script cuts the outputs of every unit in both copies, and they are shared here. This is sound
  // while each unit sees equal inputs in both copies, which is asserted below. The keys of the path,
  // slot, separator and split differ until the first batch begin, while those units are idle and their
  // starts are low, and 71_key.ys proves that they then ignore their key.
  always_comb begin
    assume (clean.path_seq_walk_skip == mutant.path_seq_walk_skip);
    assume (clean.path_seq_walk_done == mutant.path_seq_walk_done);
    assume (clean.path_seq_present == mutant.path_seq_present);
    assume (clean.path_slot_le == mutant.path_slot_le);
    assume (clean.path_slot_eq == mutant.path_slot_eq);
    assume (clean.path_seq_cow_done == mutant.path_seq_cow_done);
    assume (clean.path_seq_fail == mutant.path_seq_fail);
    assume (clean.path_seq_fail_reason == mutant.path_seq_fail_reason);
    assume (clean.path_seq_flush_ready == mutant.path_seq_flush_ready);
    assume (clean.path_join_flush_ready == mutant.path_join_flush_ready);
    assume (clean.path_wq_push == mutant.path_wq_push);
    assume (clean.path_wq_root_addr == mutant.path_wq_root_addr);
    assume (clean.path_wq_family == mutant.path_wq_family);
    assume (clean.path_seq_root_touched == mutant.path_seq_root_touched);
    assume (clean.path_shift_probe_done == mutant.path_shift_probe_done);
    assume (clean.probe == mutant.probe);
    assume (clean.path_wq_select == mutant.path_wq_select);
    assume (clean.path_units_ret_valid == mutant.path_units_ret_valid);
    assume (clean.path_units_ret_addr == mutant.path_units_ret_addr);
    assume (clean.path_seq_ret_take == mutant.path_seq_ret_take);
    assume (clean.path_seq_alloc == mutant.path_seq_alloc);
    assume (clean.path_seq_replace == mutant.path_seq_replace);
    assume (clean.path_seq_replace_index == mutant.path_seq_replace_index);
    assume (clean.path_units_addr == mutant.path_units_addr);
    assume (clean.path_units_lo == mutant.path_units_lo);
    assume (clean.path_units_hi == mutant.path_units_hi);
    assume (clean.path_units_idx == mutant.path_units_idx);
    assume (clean.path_slot_cpl == mutant.path_slot_cpl);
    assume (clean.slot_seq_done == mutant.slot_seq_done);
    assume (clean.slot_seq_removed == mutant.slot_seq_removed);
    assume (clean.slot_path_write == mutant.slot_path_write);
    assume (clean.slot_path_route == mutant.slot_path_route);
    assume (clean.sep_seq_done == mutant.sep_seq_done);
    assume (clean.sep_seq_removed == mutant.sep_seq_removed);
    assume (clean.sep_path_probe == mutant.sep_path_probe);
    assume (clean.sep_path_drain == mutant.sep_path_drain);
    assume (clean.sep_path_probe_key == mutant.sep_path_probe_key);
    assume (clean.sep_path_entry == mutant.sep_path_entry);
    assume (clean.split_seq_done == mutant.split_seq_done);
    assume (clean.split_seq_fail == mutant.split_seq_fail);
    assume (clean.split_seq_fail_reason == mutant.split_seq_fail_reason);
    assume (clean.split_shift_start == mutant.split_shift_start);
    assume (clean.split_shift_level == mutant.split_shift_level);
    assume (clean.split_shift_over == mutant.split_shift_over);
    assume (clean.split_shift_over_idx == mutant.split_shift_over_idx);
    assume (clean.split_seq_alloc == mutant.split_seq_alloc);
    assume (clean.split_seq_replace == mutant.split_seq_replace);
    assume (clean.split_seq_replace_index == mutant.split_seq_replace_index);
    assume (clean.split_path_entry == mutant.split_path_entry);
    assume (clean.split_path_parent == mutant.split_path_parent);
    assume (clean.split_wq_push == mutant.split_wq_push);
    assume (clean.shift_units_done == mutant.shift_units_done);
    assume (clean.shift_units_outcome == mutant.shift_units_outcome);
    assume (clean.shift_units_sibling == mutant.shift_units_sibling);
    assume (clean.shift_units_sibling_addr == mutant.shift_units_sibling_addr);
    assume (clean.shift_units_right == mutant.shift_units_right);
    assume (clean.shift_units_sibling_slot == mutant.shift_units_sibling_slot);
    assume (clean.shift_units_separator == mutant.shift_units_separator);
    assume (clean.shift_units_sibling_lo == mutant.shift_units_sibling_lo);
    assume (clean.shift_units_sibling_hi == mutant.shift_units_sibling_hi);
    assume (clean.shift_units_path_span_result == mutant.shift_units_path_span_result);
    assume (clean.shift_units_sibling_span_result == mutant.shift_units_sibling_span_result);
    assume (clean.shift_join_path_node == mutant.shift_join_path_node);
    assume (clean.shift_join_path_addr == mutant.shift_join_path_addr);
    assume (clean.shift_join_path_lo == mutant.shift_join_path_lo);
    assume (clean.shift_join_path_hi == mutant.shift_join_path_hi);
    assume (clean.shift_join_parent == mutant.shift_join_parent);
    assume (clean.shift_join_path_slot == mutant.shift_join_path_slot);
    assume (clean.shift_path_probe == mutant.shift_path_probe);
    assume (clean.shift_path_drain == mutant.shift_path_drain);
    assume (clean.shift_path_probe_key == mutant.shift_path_probe_key);
    assume (clean.shift_seq_alloc == mutant.shift_seq_alloc);
    assume (clean.shift_seq_replace == mutant.shift_seq_replace);
    assume (clean.shift_seq_replace_index == mutant.shift_seq_replace_index);
    assume (clean.shift_seq_fail == mutant.shift_seq_fail);
    assume (clean.shift_path_entry == mutant.shift_path_entry);
    assume (clean.shift_path_parent == mutant.shift_path_parent);
    assume (clean.shift_wq_push == mutant.shift_wq_push);
    assume (clean.join_seq_done == mutant.join_seq_done);
    assume (clean.join_shift_start == mutant.join_shift_start);
    assume (clean.join_shift_level == mutant.join_shift_level);
    assume (clean.join_seq_replace == mutant.join_seq_replace);
    assume (clean.join_seq_replace_index == mutant.join_seq_replace_index);
    assume (clean.join_seq_replace_abandon == mutant.join_seq_replace_abandon);
    assume (clean.join_path_entry == mutant.join_path_entry);
    assume (clean.join_path_parent == mutant.join_path_parent);
    assume (clean.join_path_flush == mutant.join_path_flush);
    assume (clean.join_path_touched == mutant.join_path_touched);
    assume (clean.wq_units_full == mutant.wq_units_full);
    assume (clean.wq_path_empty == mutant.wq_path_empty);
    assume (clean.write == mutant.write);
    assume (clean.wq_path_match == mutant.wq_path_match);
    assume (clean.seq_units_ret_fresh == mutant.seq_units_ret_fresh);
    assume (clean.u_seq.queue_full == mutant.u_seq.queue_full);
    assume (clean.u_seq.queue_head == mutant.u_seq.queue_head);
    assume (clean.u_seq.queue_empty == mutant.u_seq.queue_empty);
    assume (clean.u_seq.queue_count == mutant.u_seq.queue_count);
    for (int j = 0; j < LEVELS; j++) begin
      assume (clean.path_units_ret_word[j] == mutant.path_units_ret_word[j]);
      assume (clean.path_units_node[j] == mutant.path_units_node[j]);
      assume (clean.wq_path_word[j] == mutant.wq_path_word[j]);
    end
  end

  // proved of the clean engine by the quiet task, under the same assumption
`ifndef FIRST_OP_FREE
  always_comb begin
    if (!begun) begin
      assume (clean.u_seq.queue_empty);
      assume (!clean.path_seq_fail);
      assume (!clean.split_seq_fail);
      assume (!clean.shift_seq_fail);
    end
  end
`endif

  // unit starts as connected in bf_build_tree, with the states by their encodings
  localparam logic [4:0] STATE_PASS = 5'd5;
  localparam logic [4:0] STATE_ACTION = 5'd7;
  localparam logic [4:0] STATE_COW = 5'd8;
  localparam logic [4:0] STATE_INSERT = 5'd9;
  localparam logic [4:0] STATE_SEPARATOR = 5'd11;
  localparam logic [4:0] STATE_PASS_END = 5'd12;
  localparam logic [4:0] STATE_UNDERFLOW = 5'd13;

`define WALK_START(d) ((d.u_seq.state_q == STATE_PASS) && !d.u_seq.pass_skip)
`define COW_START(d) (((d.u_seq.state_q == STATE_ACTION) && (d.u_seq.pass_kind == PASS_INSERT) && (!d.path_seq_present || d.u_seq.run_pass_q)) || (d.u_seq.state_q == STATE_PASS_END))
`define SLOT_START(d) ((d.u_seq.state_q == STATE_ACTION) && (d.u_seq.pass_kind == PASS_SLOT))
`define REMOVE_START(d) ((d.u_seq.state_q == STATE_ACTION) && (d.u_seq.pass_kind == PASS_REMOVE))
`define SEP_START(d) ((d.u_seq.state_q == STATE_SEPARATOR) && !d.slot_seq_removed)
`define SPLIT_START(d) ((d.u_seq.state_q == STATE_COW) && d.path_seq_cow_done && (d.u_seq.cow_return_q == STATE_INSERT))
`define JOIN_START(d) ((d.u_seq.state_q == STATE_COW) && d.path_seq_cow_done && (d.u_seq.cow_return_q == STATE_UNDERFLOW))

  // every unit input that the engine forms itself, the rest being ports or shared unit outputs
  always_comb begin
    assert (clean.u_seq.op_q == mutant.u_seq.op_q);
    assert (clean.abort == mutant.abort);
    assert (clean.u_seq.state_q == mutant.u_seq.state_q);
    assert (clean.u_seq.second_slot_pass == mutant.u_seq.second_slot_pass);
    assert (`WALK_START(clean) == `WALK_START(mutant));
    assert (`COW_START(clean) == `COW_START(mutant));
    assert (`SLOT_START(clean) == `SLOT_START(mutant));
    assert (`REMOVE_START(clean) == `REMOVE_START(mutant));
    assert (`SEP_START(clean) == `SEP_START(mutant));
    assert (`SPLIT_START(clean) == `SPLIT_START(mutant));
    assert (`JOIN_START(clean) == `JOIN_START(mutant));
    assert (clean.units_path_entry == mutant.units_path_entry);
    assert (clean.units_path_parent == mutant.units_path_parent);
    assert (clean.units_wq_push == mutant.units_wq_push);
    assert (clean.u_seq.queue_push == mutant.u_seq.queue_push);
    assert (clean.u_seq.event_q == mutant.u_seq.event_q);
    assert (clean.u_seq.queue_pop == mutant.u_seq.queue_pop);
    if (begun) assert (clean.u_seq.pass_key == mutant.u_seq.pass_key);
  end

  // The starts of the units whose keys differ are low until the first batch begin. Without the
  // assumption these and the idle state below do not hold, so they are left out to let the sanity task
  // show a difference between the copies.
`ifndef FIRST_OP_FREE
  always_comb begin
    if (!begun) begin
      assert (!`WALK_START(clean));
      assert (!`SLOT_START(clean));
      assert (!`REMOVE_START(clean));
      assert (!`SEP_START(clean));
      assert (!`SPLIT_START(clean));
    end
  end
`endif

  // the copies keep the same registers, but for the run-pass flag before the first batch begin
  always_comb begin
    if (begun) assert (clean.u_seq.run_pass_q == mutant.u_seq.run_pass_q);
`ifndef FIRST_OP_FREE
    if (!begun) begin
      assert (clean.u_seq.state_q == '0);
      assert (clean.u_seq.pass_q == '0);
      assert (!clean.u_seq.draining_q);
      assert (!clean.u_seq.event_pending_q);
      assert (!clean.u_seq.run_open_q);
      assert (!clean.u_seq.run_pass_q);
    end
`endif
    assert (clean.u_seq.state_q == mutant.u_seq.state_q);
    assert (clean.u_seq.cow_return_q == mutant.u_seq.cow_return_q);
    assert (clean.u_seq.pass_q == mutant.u_seq.pass_q);
    assert (clean.u_seq.fail_q == mutant.u_seq.fail_q);
    assert (clean.u_seq.op_done_q == mutant.u_seq.op_done_q);
    assert (clean.u_seq.op_fail_q == mutant.u_seq.op_fail_q);
    assert (clean.u_seq.root_touched_q == mutant.u_seq.root_touched_q);
    assert (clean.u_seq.op_active_q == mutant.u_seq.op_active_q);
    assert (clean.u_seq.fail_hold_q == mutant.u_seq.fail_hold_q);
    assert (clean.u_seq.event_pending_q == mutant.u_seq.event_pending_q);
    assert (clean.u_seq.draining_q == mutant.u_seq.draining_q);
    assert (clean.u_seq.run_open_q == mutant.u_seq.run_open_q);
    assert (clean.u_seq.merge_write_q == mutant.u_seq.merge_write_q);
    assert (clean.u_seq.removed_q == mutant.u_seq.removed_q);
    assert (clean.u_seq.op_q == mutant.u_seq.op_q);
    assert (clean.u_seq.last_q == mutant.u_seq.last_q);
    assert (clean.u_seq.event_q == mutant.u_seq.event_q);
    assert (clean.u_seq.event_high_q == mutant.u_seq.event_high_q);
    assert (clean.u_seq.event_key_q == mutant.u_seq.event_key_q);
    assert (clean.u_seq.run_key_q == mutant.u_seq.run_key_q);
    assert (clean.u_seq.run_leaf_q == mutant.u_seq.run_leaf_q);
    assert (clean.u_seq.run_level_q == mutant.u_seq.run_level_q);
    assert (clean.u_seq.run_lo_q == mutant.u_seq.run_lo_q);
    assert (clean.u_seq.run_hi_q == mutant.u_seq.run_hi_q);
    assert (clean.u_seq.merge_le_q == mutant.u_seq.merge_le_q);
    assert (clean.u_seq.merge_eq_q == mutant.u_seq.merge_eq_q);
    assert (clean.u_seq.merge_lo_eq_q == mutant.u_seq.merge_lo_eq_q);
    assert (clean.u_seq.merge_pos_q == mutant.u_seq.merge_pos_q);
    assert (clean.u_seq.merge_present_q == mutant.u_seq.merge_present_q);
  end

  // the changed reset value is seen out of reset
  always_comb cover (rst_n && (clean.u_seq.run_pass_q != mutant.u_seq.run_pass_q));

  // every output in every cycle
  always_comb begin
    assert (clean.op_ready == mutant.op_ready);
    assert (clean.op_done == mutant.op_done);
    assert (clean.op_fail == mutant.op_fail);
    assert (clean.engine_idle == mutant.engine_idle);
    assert (clean.probe == mutant.probe);
    assert (clean.write == mutant.write);
    assert (clean.alloc == mutant.alloc);
    assert (clean.replace == mutant.replace);
    assert (clean.replace_index == mutant.replace_index);
    assert (clean.root_touched == mutant.root_touched);
    assert (clean.root_touched_vrf == mutant.root_touched_vrf);
    assert (clean.root_touched_family == mutant.root_touched_family);
  end

endmodule

config bf_build_tree_miter_config;
  design work.bf_build_tree_miter;
  default liblist work;
  instance bf_build_tree_miter.mutant liblist mutant work;
endconfig
