// a checker samples the reset for disable iff
/* verilator lint_off SYNCASYNCNET */
module bf_mem_pool_chk import bf_pkg::*; #(
  parameter int LEVEL = 1,
  parameter int LOG_LIMIT = 4096
) (
  input logic             clk,
  input logic             rst_n,
  input logic             alloc_ok,
  input logic [PTR_W-1:0] alloc_index,
  input logic             replace,
  input logic [PTR_W-1:0] replace_index,
  input logic             batch_begin,
  input logic             drain,
  input logic             drain_commit,
  input logic             drained,
  input logic [PTR_W:0]   free_count,
  input logic             free_push,
  input logic [PTR_W-1:0] free_index
);

`ifndef SYNTHESIS

  localparam int NODES = level_nodes(LEVEL);
  localparam int FREE_W = PTR_W + 1;
  localparam int LOG_DEPTH = (NODES < LOG_LIMIT) ? NODES : LOG_LIMIT;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // nodes handed out, and those the open batch created or replaced
  localparam int SLOT_W = (NODES > 1) ? $clog2(NODES) : 1;

  bit owned_q [NODES];
  bit created_q [NODES];
  bit replaced_q [NODES];
  int owned_count_q;
  int created_count_q;
  int replaced_count_q;
  logic [FREE_W-1:0] begin_free_q;
  logic begun_q;
  logic drain_q;

  logic alloc_in_range;
  logic free_in_range;
  logic replace_in_range;
  logic [SLOT_W-1:0] alloc_slot;
  logic [SLOT_W-1:0] free_slot;
  logic [SLOT_W-1:0] replace_slot;
  logic alloc_owned;
  logic free_owned;
  logic free_created;
  logic free_replaced;
  logic replace_live;
  logic drain_end;

  assign alloc_in_range = alloc_index < PTR_W'(NODES);
  assign free_in_range = free_index < PTR_W'(NODES);
  assign replace_in_range = replace_index < PTR_W'(NODES);
  assign alloc_slot = alloc_index[SLOT_W-1:0];
  assign free_slot = free_index[SLOT_W-1:0];
  assign replace_slot = replace_index[SLOT_W-1:0];
  assign alloc_owned = alloc_in_range && owned_q[alloc_slot];
  assign free_owned = free_in_range && owned_q[free_slot];
  assign free_created = free_in_range && created_q[free_slot];
  assign free_replaced = free_in_range && replaced_q[free_slot];
  assign replace_live = replace_in_range && owned_q[replace_slot];
  assign drain_end = drain_q && !drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int node = 0; node < NODES; node++) begin
        owned_q[node] <= 1'b0;
        created_q[node] <= 1'b0;
        replaced_q[node] <= 1'b0;
      end
      owned_count_q <= 0;
      created_count_q <= 0;
      replaced_count_q <= 0;
      begin_free_q <= '0;
      begun_q <= 1'b0;
      drain_q <= 1'b0;
    end else begin
      int owned_count;
      int created_count;
      int replaced_count;
      owned_count = owned_count_q;
      created_count = created_count_q;
      replaced_count = replaced_count_q;

      if (drain_end) begin
        for (int node = 0; node < NODES; node++) begin
          created_q[node] <= 1'b0;
          replaced_q[node] <= 1'b0;
        end
        created_count = 0;
        replaced_count = 0;
      end
      if (alloc_ok && alloc_in_range && !alloc_owned) begin
        owned_q[alloc_slot] <= 1'b1;
        created_q[alloc_slot] <= 1'b1;
        owned_count++;
        created_count++;
      end
      if (replace && replace_live && !replaced_q[replace_slot]) begin
        replaced_q[replace_slot] <= 1'b1;
        replaced_count++;
      end
      if (free_push && free_owned) begin
        owned_q[free_slot] <= 1'b0;
        owned_count--;
        if (created_q[free_slot] && !drain_end) begin
          created_q[free_slot] <= 1'b0;
          created_count--;
        end
        if (replaced_q[free_slot] && !drain_end) begin
          replaced_q[free_slot] <= 1'b0;
          replaced_count--;
        end
      end

      owned_count_q <= owned_count;
      created_count_q <= created_count;
      replaced_count_q <= replaced_count;
      drain_q <= drain;
      if (batch_begin) begin
        begin_free_q <= free_count;
        begun_q <= 1'b1;
      end else if (drain_end) begin
        begun_q <= 1'b0;
      end
    end
  end

  // A join or a root lowering can also replace a node of the open batch, which then leaves through
  // the replaced log on a commit and through the new log on an abort.
  a_replace_live: assert property (replace |-> replace_live)
    else $error("level %0d: replaced node %0d is not in use", LEVEL, replace_index);

  // free-list exclusivity
  a_grant_free: assert property (alloc_ok |-> alloc_in_range && !alloc_owned)
    else $error("level %0d: node %0d handed out while in use", LEVEL, alloc_index);
  a_free_owned: assert property (free_push |-> free_in_range && free_owned)
    else $error("level %0d: node %0d freed while free", LEVEL, free_index);
  a_free_batch: assert property (free_push |-> drain && (drain_commit ? free_replaced : free_created))
    else $error("level %0d: node %0d freed outside the open batch's list", LEVEL, free_index);
  a_free_count: assert property (int'(free_count) + owned_count_q + int'(alloc_ok) == NODES)
    else $error("level %0d: free count %0d against %0d nodes in use", LEVEL, free_count, owned_count_q);

  // retirement frees one node a cycle from each log and settles within a few cycles more
  int drain_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_cycles_q <= 0;
    end else if (drain && !drained) begin
      drain_cycles_q <= drain_cycles_q + 1;
    end else begin
      drain_cycles_q <= 0;
    end
  end

  a_drain_bound: assert property (drain_cycles_q <= LOG_DEPTH + 4)
    else $error("level %0d: drain not done after %0d cycles", LEVEL, drain_cycles_q);

  // retirement ends with the batch's list freed, and an abort restores the count
  a_commit_done: assert property (drain && drain_commit && drained |-> replaced_count_q == 0)
    else $error("level %0d: commit drained with replaced nodes still held", LEVEL);
  a_abort_done: assert property (drain && !drain_commit && drained |->
                                 created_count_q == 0 && (!begun_q || free_count == begin_free_q))
    else $error("level %0d: abort drained with free count %0d, %0d at batch begin", LEVEL, free_count, begin_free_q);

`endif

endmodule

bind bf_mem_pool bf_mem_pool_chk #(
  .LEVEL(LEVEL),
  .LOG_LIMIT(LOG_LIMIT)
) u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .alloc_ok(alloc_ok),
  .alloc_index(alloc_index),
  .replace(replace),
  .replace_index(replace_index),
  .batch_begin(batch_begin),
  .drain(drain),
  .drain_commit(drain_commit),
  .drained(drained),
  .free_count(free_count),
  .free_push(free_push),
  .free_index(free_index)
);
