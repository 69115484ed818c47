module bf_build_tree_chk
  import bf_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic op_valid,
  input logic op_ready,
  input logic op_done,
  input logic shadow_epoch,
  input logic batch_begin,
  input logic engine_idle,
  input probe_t probe,
  input logic probe_taken,
  input node_write_t [LEVELS-1:0] write,
  input logic [LEVELS-1:0] write_done,
  input logic [LEVELS-1:0] write_fresh,
  input logic [LEVELS-1:0] alloc,
  input logic [LEVELS-1:0] alloc_valid,
  input logic [LEVELS-1:0] replace,
  input logic [LEVELS-1:0] replace_fresh,
  input logic replace_abandon
);

`ifndef SYNTHESIS

  // ops in flight
  logic [1:0] open_ops_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_ops_q <= '0;
    else open_ops_q <= open_ops_q + 2'(op_valid && op_ready) - 2'(op_done);
  end

  a_one_op_at_a_time: assert property (@(posedge clk) disable iff (!rst_n) op_valid && op_ready |-> open_ops_q == 2'(op_done));
  a_done_once_per_op: assert property (@(posedge clk) disable iff (!rst_n) op_done |-> open_ops_q == 2'd1);
  a_batch_begin_idle: assert property (@(posedge clk) disable iff (!rst_n) batch_begin |-> engine_idle);

  a_probe_held: assert property (@(posedge clk) disable iff (!rst_n)
    probe.valid && !probe_taken |=> probe.valid && $stable(probe));
  a_probe_shadow: assert property (@(posedge clk) disable iff (!rst_n) probe.valid |-> probe.epoch == shadow_epoch);
  a_idle_quiet: assert property (@(posedge clk) disable iff (!rst_n) engine_idle |-> !probe.valid);

  for (genvar j = 0; j < LEVELS; j++) begin : g_level
    a_write_held: assert property (@(posedge clk) disable iff (!rst_n)
      write[j].valid && !write_done[j] |=> write[j].valid && $stable(write[j]));
    a_done_with_write: assert property (@(posedge clk) disable iff (!rst_n) write_done[j] |-> write[j].valid);
    a_idle_written: assert property (@(posedge clk) disable iff (!rst_n) engine_idle |-> !write[j].valid);
    if (j == 0) begin : g_root
      a_root_shadow: assert property (@(posedge clk) disable iff (!rst_n)
        write[j].valid |-> write[j].addr[ROOT_ADDR_W-1] == shadow_epoch);
    end else begin : g_pool
      a_write_new_node: assert property (@(posedge clk) disable iff (!rst_n) write[j].valid |-> write_fresh[j]);
      a_replace_old_node: assert property (@(posedge clk) disable iff (!rst_n) replace[j] && !replace_abandon |-> !replace_fresh[j]);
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
  .op_done(op_done),
  .shadow_epoch(shadow_epoch),
  .batch_begin(batch_begin),
  .engine_idle(engine_idle),
  .probe(probe),
  .probe_taken(probe_taken),
  .write(write),
  .write_done(write_done),
  .write_fresh(write_fresh),
  .alloc(alloc),
  .alloc_valid(alloc_valid),
  .replace(replace),
  .replace_fresh(replace_fresh),
  .replace_abandon(replace_abandon_q)
);
