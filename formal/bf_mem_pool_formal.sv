module bf_mem_pool_formal import bf_pkg::*; #(
  parameter int LEVEL = 1
) (
  input logic             clk,
  input logic             rst_n,
  input logic             alloc,
  input logic             replace,
  input logic [PTR_W-1:0] replace_index,
  input logic             batch_begin,
  input logic             drain_start,
  input logic             drain_commit_choice,
  input logic             drain_stop
);

  localparam int NODES = level_nodes(LEVEL);
  localparam int FREE_W = PTR_W + 1;

  typedef enum logic [1:0] {
    S_IDLE,
    S_OPEN,
    S_DRAIN
  } state_e;

  logic alloc_valid;
  logic alloc_ok;
  logic [PTR_W-1:0] alloc_index;
  logic drain;
  logic drain_commit;
  logic drained;
  logic log_overflow;
  logic [FREE_W-1:0] free_count;
  logic free_push;
  logic [PTR_W-1:0] free_index;
  logic [FREE_W-1:0] fresh_mark;

  state_e state_q;
  logic commit_q;
  logic started_q = 1'b0;
  logic [NODES-1:0] owned_q;
  logic [NODES-1:0] created_q;
  logic [NODES-1:0] replaced_q;
  logic [FREE_W-1:0] begin_free_q;
  logic [FREE_W-1:0] owned_count;
  logic [7:0] drain_cycles_q;

  assign drain = state_q == S_DRAIN;
  assign drain_commit = commit_q;

  bf_mem_pool #(
    .LEVEL(LEVEL)
  ) u_pool (
    .clk(clk),
    .rst_n(rst_n),
    .alloc(alloc),
    .alloc_valid(alloc_valid),
    .alloc_ok(alloc_ok),
    .alloc_index(alloc_index),
    .replace(replace),
    .replace_index(replace_index),
    .batch_begin(batch_begin),
    .drain(drain),
    .drain_commit(drain_commit),
    .drained(drained),
    .log_overflow(log_overflow),
    .free_count(free_count),
    .free_push(free_push),
    .free_index(free_index),
    .fresh_mark(fresh_mark)
  );

  // reset at the start
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // the memory unit's use of the pool
  // A batch opens, allocates and replaces, then drains once, held until drained. A replaced
  // node is a live node of an older batch, replaced at most once. An overflowed log aborts.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (!batch_begin || state_q == S_IDLE);
    assume (!(alloc || replace) || (state_q == S_OPEN && !drain_start));
    assume (!drain_start || (state_q == S_OPEN && !alloc_valid));
    assume (!drain_start || !log_overflow || !drain_commit_choice);
    assume (!replace || (replace_index < PTR_W'(NODES) && owned_q[replace_index[$clog2(NODES)-1:0]] &&
                         !created_q[replace_index[$clog2(NODES)-1:0]] &&
                         !replaced_q[replace_index[$clog2(NODES)-1:0]]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      commit_q <= 1'b0;
    end else begin
      case (state_q)
        S_IDLE: if (batch_begin) state_q <= S_OPEN;
        S_OPEN: begin
          if (drain_start) begin
            state_q <= S_DRAIN;
            commit_q <= drain_commit_choice;
          end
        end
        default: if (drained && drain_stop) state_q <= S_IDLE;
      endcase
    end
  end

  // cycles spent draining, to bound retirement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_cycles_q <= '0;
    end else if (state_q == S_DRAIN && !drained) begin
      drain_cycles_q <= drain_cycles_q + 8'd1;
    end else begin
      drain_cycles_q <= '0;
    end
  end

  // reference sets: nodes handed out, created by the open batch and replaced by it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      created_q <= '0;
      replaced_q <= '0;
      begin_free_q <= '0;
    end else begin
      if (batch_begin) begin
        begin_free_q <= free_count;
      end
      for (int node = 0; node < NODES; node++) begin
        if (alloc_ok && alloc_index == PTR_W'(node)) begin
          owned_q[node] <= 1'b1;
          created_q[node] <= 1'b1;
        end
        if (replace && replace_index == PTR_W'(node)) begin
          replaced_q[node] <= 1'b1;
        end
        if (free_push && free_index == PTR_W'(node)) begin
          owned_q[node] <= 1'b0;
          created_q[node] <= 1'b0;
          replaced_q[node] <= 1'b0;
        end
      end
      if (state_q == S_DRAIN && drained && drain_stop) begin
        created_q <= '0;
        replaced_q <= '0;
      end
    end
  end

  always_comb begin
    owned_count = '0;
    for (int node = 0; node < NODES; node++) begin
      owned_count = owned_count + FREE_W'(owned_q[node]);
    end
  end

  // Invariants that make the properties inductive. They tie each node to exactly one place:
  // in use, being granted, on the returned list, in the head register or above the fresh mark.
  // During an abort's drain the created nodes are in use and already above the restored mark.
  localparam int SLOTS = NODES;
  localparam int SLOT_W = $clog2(NODES);

  logic abort_drain;
  logic commit_drain;
  logic [FREE_W-1:0] created_count;
  logic [FREE_W-1:0] begin_mark;

  assign abort_drain = state_q == S_DRAIN && !commit_q;
  assign commit_drain = state_q == S_DRAIN && commit_q;
  assign begin_mark = u_pool.begin_left_q ? FREE_W'(u_pool.begin_fresh_q) : FREE_W'(NODES);

  always_comb begin
    created_count = '0;
    for (int node = 0; node < NODES; node++) begin
      created_count = created_count + FREE_W'(created_q[node]);
    end
  end

  for (genvar node = 0; node < NODES; node++) begin : g_node
    logic [3:0] returned_held;
    logic [3:0] new_held;
    logic [3:0] old_held;
    logic fresh;
    logic head;
    logic grant;
    logic transit;

    always_comb begin
      returned_held = '0;
      new_held = '0;
      old_held = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (FREE_W'(slot) < FREE_W'(u_pool.u_returned.count_q) &&
            u_pool.u_returned.g_flops.mem_q[SLOT_W'(u_pool.u_returned.g_flops.read_ptr_q + SLOT_W'(slot))] == SLOT_W'(node)) begin
          returned_held = returned_held + 4'd1;
        end
        if (FREE_W'(slot) < FREE_W'(u_pool.u_new_log.count_q) &&
            u_pool.u_new_log.g_flops.mem_q[SLOT_W'(u_pool.u_new_log.g_flops.read_ptr_q + SLOT_W'(slot))] == SLOT_W'(node)) begin
          new_held = new_held + 4'd1;
        end
        if (FREE_W'(slot) < FREE_W'(u_pool.u_old_log.count_q) &&
            u_pool.u_old_log.g_flops.mem_q[SLOT_W'(u_pool.u_old_log.g_flops.read_ptr_q + SLOT_W'(slot))] == SLOT_W'(node)) begin
          old_held = old_held + 4'd1;
        end
      end
      fresh = u_pool.fresh_left_q && SLOT_W'(node) >= u_pool.fresh_q;
      head = u_pool.head_valid_q && u_pool.head_q == SLOT_W'(node);
      grant = alloc_ok && alloc_index == PTR_W'(node);
      transit = u_pool.drain_push_q && u_pool.drain_index_q == SLOT_W'(node);
    end

    always_comb begin
      if (rst_n && started_q) begin
        h_one_place: assert (4'(owned_q[node]) + 4'(grant) + returned_held + 4'(head) +
                             4'(fresh && !(abort_drain && created_q[node])) == 4'd1);
        h_batch_sets: assert ((!created_q[node] && !replaced_q[node]) || owned_q[node]);
        h_disjoint: assert (!(created_q[node] && replaced_q[node]));
        h_idle_sets: assert (state_q != S_IDLE || (!created_q[node] && !replaced_q[node]));
        h_new_log: assert (state_q == S_DRAIN ? (commit_q ? new_held <= 4'(created_q[node]) :
                                                   new_held + 4'(transit) == 4'(created_q[node])) :
                                                new_held == 4'(created_q[node]) + 4'(grant));
        h_old_log: assert (state_q == S_DRAIN ? (commit_q ? old_held + 4'(transit) == 4'(replaced_q[node]) :
                                                   old_held <= 4'(replaced_q[node])) :
                                                old_held == 4'(replaced_q[node]));
        h_above_mark: assert (state_q == S_IDLE || FREE_W'(node) < begin_mark ||
                              fresh || created_q[node] || grant);
        h_below_mark: assert (state_q == S_IDLE || FREE_W'(node) >= begin_mark || !created_q[node] ||
                              !(fresh && !abort_drain));
      end
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      h_returned_ptrs: assert (SLOT_W'(u_pool.u_returned.g_flops.write_ptr_q - u_pool.u_returned.g_flops.read_ptr_q) ==
                               SLOT_W'(u_pool.u_returned.count_q) && u_pool.u_returned.count_q <= FREE_W'(NODES) &&
                               u_pool.u_returned.full_q == (u_pool.u_returned.count_q == FREE_W'(NODES)));
      h_new_ptrs: assert (SLOT_W'(u_pool.u_new_log.g_flops.write_ptr_q - u_pool.u_new_log.g_flops.read_ptr_q) ==
                          SLOT_W'(u_pool.u_new_log.count_q) && u_pool.u_new_log.count_q <= FREE_W'(NODES) &&
                          u_pool.u_new_log.full_q == (u_pool.u_new_log.count_q == FREE_W'(NODES)));
      h_old_ptrs: assert (SLOT_W'(u_pool.u_old_log.g_flops.write_ptr_q - u_pool.u_old_log.g_flops.read_ptr_q) ==
                          SLOT_W'(u_pool.u_old_log.count_q) && u_pool.u_old_log.count_q <= FREE_W'(NODES) &&
                          u_pool.u_old_log.full_q == (u_pool.u_old_log.count_q == FREE_W'(NODES)));
      h_transit: assert (!u_pool.drain_push_q || (state_q == S_DRAIN &&
                         u_pool.drain_fresh_q == (!commit_q && FREE_W'(u_pool.drain_index_q) >= begin_mark)));
      h_answer: assert (!u_pool.ok_q || (u_pool.fresh_left_q || u_pool.head_valid_q));
      h_mark_order: assert (state_q == S_IDLE || !u_pool.fresh_left_q ||
                            (u_pool.begin_left_q && u_pool.fresh_q >= u_pool.begin_fresh_q));
      h_begin_free: assert (!(state_q == S_OPEN || abort_drain) ||
                            begin_free_q == free_count + created_count + FREE_W'(alloc_ok));
      h_grant_valid: assert (!alloc_ok || alloc_valid);
      h_drain_logs: assert (state_q != S_DRAIN ||
                            (9'(drain_cycles_q) + 9'(u_pool.u_new_log.count_q) <= 9'(NODES + 1) &&
                             9'(drain_cycles_q) + 9'(u_pool.u_old_log.count_q) <= 9'(NODES + 1)) ||
                            (u_pool.u_new_log.count_q == '0 && u_pool.u_old_log.count_q == '0));
      h_idle_logs: assert (state_q == S_DRAIN || drain_cycles_q == '0);
    end
  end

  // properties
  always_comb begin
    if (rst_n && started_q) begin
      p_grant_free: assert (!alloc_ok || (alloc_index < PTR_W'(NODES) &&
                                          !owned_q[alloc_index[$clog2(NODES)-1:0]]));
      p_free_owned: assert (!free_push || (free_index < PTR_W'(NODES) &&
                                           owned_q[free_index[$clog2(NODES)-1:0]]));
      p_free_batch: assert (!free_push || (drain && (drain_commit ? replaced_q[free_index[$clog2(NODES)-1:0]] :
                                                                    created_q[free_index[$clog2(NODES)-1:0]])));
      p_count: assert (free_count + owned_count + FREE_W'(alloc_ok) == FREE_W'(NODES));
      p_commit_done: assert (!(drain && drain_commit && drained) || replaced_q == '0);
      p_drain_bound: assert (drain_cycles_q <= 8'(NODES + 4));
      p_abort_done: assert (!(drain && !drain_commit && drained) || (created_q == '0 && free_count == begin_free_q));
    end
  end

endmodule
