module bf_build_tree_chk
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic op_valid,
  input logic op_ready,
  input logic op_high,
  input logic op_done,
  input logic [$clog2(OP_QUEUE_DEPTH):0] queue_count,
  input logic shadow_epoch,
  input logic batch_begin,
  input logic engine_idle,
  input probe_t probe,
  input logic probe_taken,
  input node_write_t [LEVELS-1:0] write,
  input logic [LEVELS-1:0] write_done,
  input logic [LEVELS-1:0] alloc,
  input logic [LEVELS-1:0] alloc_valid,
  input logic [LEVELS-1:0] alloc_ok,
  input logic [LEVELS-1:0][PTR_W-1:0] alloc_index,
  input logic [LEVELS-1:0] replace,
  input logic [LEVELS-1:0][PTR_W-1:0] replace_index,
  input logic [LEVELS-1:0] ret_valid,
  input logic [LEVELS-1:0][PTR_W-1:0] ret_addr,
  input logic [LEVELS-1:0] ret_fresh,
  input logic ret_live,
  input logic replace_abandon,
  input logic [5:0] entry_writers,
  input logic [2:0] parent_writers,
  input logic [1:0] node_pushers,
  input logic route_write,
  input logic walk_done,
  input logic walk_awaited,
  input logic split_done,
  input logic split_awaited,
  input logic slot_done,
  input logic slot_awaited,
  input logic join_done,
  input logic join_awaited,
  input logic sep_done,
  input logic sep_awaited,
  input logic cow_done,
  input logic cow_awaited,
  input logic shift_levels_agree,
  input logic shift_level_matches
);

`ifndef SYNTHESIS

  // ops in flight, counted at their high endpoint
  logic [4:0] open_ops_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_ops_q <= '0;
    else open_ops_q <= open_ops_q + 5'(op_valid && op_ready && op_high) - 5'(op_done);
  end

  a_ops_bounded: assert property (@(posedge clk) disable iff (!rst_n) open_ops_q <= 5'(OP_QUEUE_DEPTH + 1));
  a_done_once_per_op: assert property (@(posedge clk) disable iff (!rst_n) op_done |-> open_ops_q != '0);
  a_queue_counted: assert property (@(posedge clk) disable iff (!rst_n) 5'(queue_count) <= open_ops_q);
  a_idle_no_ops: assert property (@(posedge clk) disable iff (!rst_n) engine_idle |-> open_ops_q == 5'(op_done));
  a_batch_begin_idle: assert property (@(posedge clk) disable iff (!rst_n) batch_begin |-> engine_idle);

  a_probe_held: assert property (@(posedge clk) disable iff (!rst_n)
    probe.valid && !probe_taken |=> probe.valid && $stable(probe));
  a_probe_shadow: assert property (@(posedge clk) disable iff (!rst_n) probe.valid |-> probe.epoch == shadow_epoch);
  a_idle_quiet: assert property (@(posedge clk) disable iff (!rst_n) engine_idle |-> !probe.valid);

  // units take turns on the path cache and the write queues
  a_one_entry_writer: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_writers));
  a_one_parent_writer: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(parent_writers));
  a_one_node_pusher: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(node_pushers));
  a_route_write_alone: assert property (@(posedge clk) disable iff (!rst_n)
    route_write |-> (entry_writers == '0) && (parent_writers == '0));

  // a unit reports done only while the sequencer waits for it
  a_walk_done_awaited: assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> walk_awaited);
  a_split_done_awaited: assert property (@(posedge clk) disable iff (!rst_n) split_done |-> split_awaited);
  a_slot_done_awaited: assert property (@(posedge clk) disable iff (!rst_n) slot_done |-> slot_awaited);
  a_join_done_awaited: assert property (@(posedge clk) disable iff (!rst_n) join_done |-> join_awaited);
  a_sep_done_awaited: assert property (@(posedge clk) disable iff (!rst_n) sep_done |-> sep_awaited);
  a_cow_done_awaited: assert property (@(posedge clk) disable iff (!rst_n) cow_done |-> cow_awaited);

  // The path cache's level copies for the shift agree, and hold the shift's level, while the shift
  // runs. The random start state of the unit tests parts them until their first load.
  a_shift_levels_agree: assert property (@(posedge clk) disable iff (!rst_n) shift_levels_agree);
  a_shift_level_matches: assert property (@(posedge clk) disable iff (!rst_n) shift_level_matches);

  // Nodes allocated in the open batch, kept apart from the engine's own record. Pool nodes are
  // written only when allocated in this batch and replaced only when allocated before it, and a
  // probe return is fresh exactly when its node was allocated in this batch.
  bit allocated [LEVELS][int];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < LEVELS; j++) allocated[j].delete();
    end else begin
      for (int j = 1; j < LEVELS; j++) begin
        if (write[j].valid && !allocated[j].exists(int'(write[j].addr)))
          $error("level %0d write to node %0d, not allocated in this batch", j, write[j].addr);
        if (replace[j] && !replace_abandon && allocated[j].exists(int'(replace_index[j])))
          $error("level %0d replace of node %0d, allocated in this batch", j, replace_index[j]);
        if (ret_live && ret_valid[j] && (ret_fresh[j] != allocated[j].exists(int'(ret_addr[j]))))
          $error("level %0d probe return of node %0d taken as %s", j, ret_addr[j], ret_fresh[j] ? "fresh" : "old");
      end
      for (int j = 1; j < LEVELS; j++) begin
        if (batch_begin) allocated[j].delete();
        else if (alloc_valid[j] && alloc_ok[j]) allocated[j][int'(alloc_index[j])] = 1'b1;
      end
    end
  end

  for (genvar j = 0; j < LEVELS; j++) begin : g_level
    a_write_held: assert property (@(posedge clk) disable iff (!rst_n)
      write[j].valid && !write_done[j] |=> write[j].valid && $stable(write[j]));
    a_done_with_write: assert property (@(posedge clk) disable iff (!rst_n) write_done[j] |-> write[j].valid);
    a_idle_written: assert property (@(posedge clk) disable iff (!rst_n) engine_idle |-> !write[j].valid);
    if (j == 0) begin : g_root
      a_root_shadow: assert property (@(posedge clk) disable iff (!rst_n)
        write[j].valid |-> write[j].addr[ROOT_ADDR_W-1] == shadow_epoch);
    end else begin : g_pool
      a_alloc_pulse: assert property (@(posedge clk) disable iff (!rst_n) alloc[j] |=> !alloc[j]);
      a_alloc_answered: assert property (@(posedge clk) disable iff (!rst_n) alloc[j] |=> alloc_valid[j]);
    end
  end

`endif

endmodule

bind bf_build_tree bf_build_tree_chk u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .op_valid(op_valid),
  .op_ready(op_ready),
  .op_high(op_high),
  .op_done(op_done),
  .queue_count(u_seq.queue_count),
  .shadow_epoch(shadow_epoch),
  .batch_begin(batch_begin),
  .engine_idle(engine_idle),
  .probe(probe),
  .probe_taken(probe_taken),
  .write(write),
  .write_done(write_done),
  .alloc(alloc),
  .alloc_valid(alloc_valid),
  .alloc_ok(alloc_ok),
  .alloc_index(alloc_index),
  .replace(replace),
  .replace_index(replace_index),
  .ret_valid(path_units_ret_valid),
  .ret_addr(path_units_ret_addr),
  .ret_fresh(seq_units_ret_fresh),
  .ret_live(!abort && (u_seq.fail_hold_q == bf_pkg::FAIL_NONE)),
  .replace_abandon(join_seq_replace_abandon),
  .entry_writers({merge_path_entry.valid, slot_path_write.valid, split_path_entry.valid, shift_path_entry.valid,
                  join_path_entry.valid, sep_path_entry.valid}),
  .parent_writers({split_path_parent.valid, shift_path_parent.valid, join_path_parent.valid}),
  .node_pushers({split_wq_push.valid, shift_wq_push.valid}),
  .route_write(slot_path_route.valid),
  .walk_done(path_seq_walk_done),
  .walk_awaited(u_seq.state_q == u_seq.ST_WALK),
  .split_done(split_seq_done),
  .split_awaited(u_seq.state_q == u_seq.ST_INSERT),
  .slot_done(slot_seq_done),
  .slot_awaited(u_seq.state_q == u_seq.ST_SLOT),
  .join_done(join_seq_done),
  .join_awaited(u_seq.state_q == u_seq.ST_UNDERFLOW),
  .sep_done(sep_seq_done),
  .sep_awaited(u_seq.state_q == u_seq.ST_SEPARATOR),
  .cow_done(path_seq_cow_done),
  .cow_awaited(u_seq.state_q == u_seq.ST_COW),
  .shift_levels_agree((u_shift.state_q == u_shift.H_IDLE)
    || (u_path.shift_level_q === {(bf_build_tree_pkg::WIDE_KEYS + bf_build_tree_pkg::WIDE_SLOTS){u_path.shift_level_q[0]}})),
  .shift_level_matches((u_shift.state_q == u_shift.H_IDLE) || (u_path.shift_level_q[0] === u_shift.level_q))
);
