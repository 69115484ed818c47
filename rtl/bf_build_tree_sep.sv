module bf_build_tree_sep
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic seq_sep_family,
  input  logic [KEY_W-1:0] seq_sep_key,
  input  logic seq_sep_abort,
  input  logic seq_sep_start,
  output logic sep_seq_done,
  output logic sep_seq_removed,

  // probe of the left side
  output logic sep_path_probe,
  output logic sep_path_drain,
  output logic [KEY_W-1:0] sep_path_probe_key,
  input  logic path_sep_probe_done,
  input  logic [LEVELS-1:0] path_units_ret_valid,
  input  logic [LEVELS-1:0][PTR_W-1:0] path_units_ret_addr,
  input  logic [LEVELS-1:1][PTR_W-1:0] path_units_ret_edge_expect,
  input  route_t [LEVELS-1:1] path_units_ret_edge_result,

  // path cache, with the rewritten level and the separator's level a cycle behind it
  input  logic [HEIGHT_W-1:0] path_units_height,
  input  logic [LEVEL_W-1:0] path_units_leaf_level,
  input  wide_node_t path_units_leaf,
  input  logic [SPAN_W-1:0] path_units_leaf_lo,
  input  logic [LEVELS-1:0][SLOT_IDX_W-1:0] path_units_idx,
  input  route_t [LEVELS-1:0] path_units_route,
  output logic [LEVEL_W-1:0] sep_path_level,
  output logic [LEVEL_W-1:0] sep_path_sep_level,
  input  wide_node_t path_sep_node,
  input  wide_node_t path_sep_level_node,
  input  logic [SPAN_W-1:0] path_sep_level_hi,
  output path_write_t sep_path_entry
);

  typedef enum logic [3:0] {
    R_IDLE,
    R_FIND,
    R_RIGHT,
    R_WAIT,
    R_CHAIN,
    R_MERGE,
    R_CHECK,
    R_DECIDE,
    R_NODE,
    R_CPL,
    R_LIFT,
    R_WRITE,
    R_READ,
    R_SEAT,
    R_TOP
  } sep_state_e;

  sep_state_e state_q;
  logic [LEVEL_W-1:0] sep_level_q;
  logic [SLOT_IDX_W-1:0] sep_slot_q;
  logic [LEVEL_W-1:0] level_q;
  logic drained_q;
  logic removed_q;
  logic [LEVELS-1:0] stale_q;
  route_t [LEVELS-1:0] edge_q;
  route_t [LEVELS-1:0] path_route_q;
  route_t shared_q;
  route_t sep_left_q;
  route_t right_q;
  route_t left_q;
  logic [KEY_W-1:0] successor_q;
  logic [KEY_W-1:0] below_key_q;
  wide_node_t node_q;
  span_diff_t span_diff_q;
  span_cpl_t cpl_q;
  route_t lifted_q;

  logic family;
  logic [HEIGHT_W-1:0] height;
  logic [LEVEL_W-1:0] leaf_level;
  wide_node_t leaf;
  logic [LEVEL_W-1:0] parent;

  assign family = seq_sep_family;
  assign height = path_units_height;
  assign leaf_level = path_units_leaf_level;
  assign leaf = path_units_leaf;
  assign parent = parent_level(level_q, height);
  assign sep_path_level = level_q;
  assign sep_path_sep_level = sep_level_q;

  // The walk of a key that is stored above the leaf ends in the leftmost leaf right of it, with the key as
  // the leaf's low bound. The deepest level whose slot is not the first holds the key.
  logic candidate;
  logic [LEVEL_W-1:0] find_level;
  logic [SLOT_IDX_W-1:0] find_slot;
  always_comb begin
    find_level = '0;
    find_slot = path_units_idx[0];
    for (int j = 1; j < LEVELS - 1; j++) begin
      if (level_real(LEVEL_W'(j), height) && (path_units_idx[j] != '0)) begin
        find_level = LEVEL_W'(j);
        find_slot = path_units_idx[j];
      end
    end
    candidate = (leaf_level != '0) && (path_units_idx[LEAF_LEVEL] == '0) && (leaf.count != '0)
        && (path_units_leaf_lo == {1'b0, seq_sep_key}) && (find_slot != '0);
  end

  // entries of the separator's level and of the level being rewritten
  wide_node_t sep_node;
  logic [PTR_W-1:0] sep_child;
  route_t sep_result;
  route_t sep_next_result;
  wide_node_t level_entry;
  logic [SPAN_W-1:0] level_hi;
  always_comb begin
    logic [SLOT_IDX_W-1:0] next_slot;
    next_slot = sep_slot_q + 1'b1;
    sep_node = path_sep_node;
    sep_child = sep_node.child[slot_index(sep_slot_q)];
    sep_result = sep_node.result[slot_index(sep_slot_q)];
    sep_next_result = sep_node.result[slot_index(next_slot)];
    level_entry = path_sep_level_node;
    level_hi = path_sep_level_hi;
  end

  // results on the walked path, above the separator's node and in all
  route_t shared;
  route_t right;
  always_comb begin
    route_t [7:0] pick_shared;
    route_t [7:0] pick_right;
    pick_shared = '0;
    pick_right = '0;
    for (int j = 0; j < LEVELS; j++) begin
      if (level_real(LEVEL_W'(j), height)) begin
        pick_right[j] = path_route_q[j];
        if (LEVEL_W'(j) < sep_level_q) pick_shared[j] = path_route_q[j];
      end
    end
    for (int step = 1; step < 8; step = step * 2) begin
      for (int i = 0; i + step < 8; i += 2 * step) begin
        pick_shared[i] = longer(pick_shared[i], pick_shared[i+step]);
        pick_right[i] = longer(pick_right[i], pick_right[i+step]);
      end
    end
    shared = pick_shared[0];
    right = pick_right[0];
  end

  // the probe path below the separator, and the results on its right edge
  logic [LEVELS-1:0] chain_stale;
  route_t [LEVELS-1:0] chain_edge;
  always_comb begin
    logic [PTR_W-1:0] expect_addr;
    chain_stale = '0;
    chain_edge = '0;
    expect_addr = '0;
    for (int j = 1; j < LEVELS; j++) begin
      if (level_real(LEVEL_W'(j), height) && (LEVEL_W'(j) > sep_level_q)) begin
        if (LEVEL_W'(j) == walk_child(sep_level_q, height))
          expect_addr = sep_child;
        else expect_addr = path_units_ret_edge_expect[j];
        chain_stale[j] = !path_units_ret_valid[j] || (path_units_ret_addr[j] != expect_addr);
        chain_edge[j] = path_units_ret_edge_result[j];
      end
    end
  end

  route_t left;
  always_comb begin
    route_t [7:0] pick;
    pick = '0;
    pick[0] = shared_q;
    pick[1] = sep_left_q;
    for (int j = 1; j < LEVELS; j++) pick[j+1] = edge_q[j];
    for (int step = 1; step < 8; step = step * 2) begin
      for (int i = 0; i + step < 8; i += 2 * step) pick[i] = longer(pick[i], pick[i+step]);
    end
    left = pick[0];
  end

  // No result on either side may end or start at the key. The left side's nodes keep their results and
  // take over the leaf's first interval, so their longest result must be no longer than the right side's,
  // which covers that interval.
  logic same_sides;
  assign same_sides = crosses_key(left_q, seq_sep_key, family) && crosses_key(right_q, seq_sep_key, family)
      && !right_is_shorter(left_q, right_q);

  // the leaf gives up its first key and interval, and every node up to the separator's begins at that key
  wide_node_t level_node;
  always_comb begin
    level_node = level_entry;
    if (level_q == leaf_level) begin
      for (int i = 0; i < WIDE_KEYS - 1; i++) level_node.key[i] = leaf.key[i+1];
      for (int i = 0; i < WIDE_SLOTS - 1; i++) level_node.result[i] = leaf.result[i+1];
      level_node.count = leaf.count - 1'b1;
    end else begin
      level_node.result[0] = longer(level_node.result[0], lifted_q);
    end
  end

  wide_node_t lift_node;
  route_t lift_route;
  always_comb lift_node = lift_clear(node_q, cpl_q, lift_route);

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= R_IDLE;
      drained_q <= 1'b0;
      removed_q <= 1'b0;
    end else if (seq_sep_abort) begin
      state_q <= R_IDLE;
    end else begin
      case (state_q)
        R_IDLE: begin
          if (seq_sep_start) begin
            removed_q <= 1'b0;
            drained_q <= 1'b0;
            state_q <= R_FIND;
          end
        end

        R_FIND: begin
          state_q <= candidate ? R_RIGHT : R_IDLE;
        end

        R_RIGHT: begin
          state_q <= R_WAIT;
        end

        R_WAIT: begin
          if (path_sep_probe_done) state_q <= R_CHAIN;
        end

        R_CHAIN: begin
          state_q <= R_MERGE;
        end

        R_MERGE: begin
          state_q <= R_CHECK;
        end

        // a path that changed under the probe is read again once every write has landed
        R_CHECK: begin
          if (|stale_q) begin
            drained_q <= 1'b1;
            state_q <= drained_q ? R_IDLE : R_WAIT;
          end else begin
            state_q <= R_DECIDE;
          end
        end

        R_DECIDE: begin
          state_q <= same_sides ? R_NODE : R_IDLE;
        end

        R_NODE: begin
          state_q <= R_CPL;
        end

        R_CPL: begin
          state_q <= R_LIFT;
        end

        R_LIFT: begin
          state_q <= R_WRITE;
        end

        R_WRITE: begin
          state_q <= (parent == sep_level_q) ? R_SEAT : R_READ;
        end

        // the path cache's view of the next level follows a cycle after the write
        R_READ: begin
          state_q <= R_NODE;
        end

        R_SEAT: begin
          state_q <= R_TOP;
        end

        R_TOP: begin
          removed_q <= 1'b1;
          state_q <= R_IDLE;
        end

        default: state_q <= R_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      R_FIND: begin
        sep_level_q <= find_level;
        sep_slot_q <= find_slot - 1'b1;
        path_route_q <= path_units_route;
        successor_q <= leaf.key[0];
        below_key_q <= seq_sep_key - 1'b1;
        level_q <= leaf_level;
      end

      R_RIGHT: begin
        shared_q <= shared;
        right_q <= right;
      end

      // the separator's node is read here, as its view follows a cycle after R_FIND
      R_CHAIN: begin
        sep_left_q <= sep_result;
        stale_q <= chain_stale;
        edge_q <= chain_edge;
      end

      R_MERGE: begin
        left_q <= left;
      end

      R_DECIDE: begin
        lifted_q <= '0;
      end

      R_NODE: begin
        node_q <= level_node;
        span_diff_q <= span_diff({1'b0, successor_q}, level_hi, family);
      end

      R_CPL: begin
        cpl_q <= span_length(span_diff_q);
      end

      R_LIFT: begin
        node_q <= lift_node;
        lifted_q <= lift_route;
      end

      R_WRITE: begin
        level_q <= parent;
      end

      // the separator's node takes the moved key and what its first child lifted
      R_SEAT: begin
        node_q <= sep_node;
        node_q.key[KEY_IDX_W'(sep_slot_q)] <= successor_q;
        node_q.result[sep_slot_q+1'b1] <= longer(sep_next_result, lifted_q);
      end

      default: ;
    endcase
  end

  assign sep_path_probe = state_q == R_RIGHT;
  assign sep_path_drain = (state_q == R_CHECK) && (|stale_q) && !drained_q;
  assign sep_path_probe_key = below_key_q;

  assign sep_seq_done = ((state_q == R_FIND) && !candidate) || ((state_q == R_CHECK) && (|stale_q) && drained_q)
      || ((state_q == R_DECIDE) && !same_sides) || (state_q == R_TOP);
  assign sep_seq_removed = removed_q;

  // cache writes, one level a cycle
  logic top_write;
  assign top_write = state_q == R_TOP;

  always_comb begin
    sep_path_entry = '{default: '0};
    if (state_q == R_WRITE) begin
      sep_path_entry.valid = 1'b1;
      sep_path_entry.level = level_q;
      sep_path_entry.node = node_q;
      sep_path_entry.span_en = 1'b1;
      sep_path_entry.lo = {1'b0, successor_q};
      sep_path_entry.hi = level_hi;
      sep_path_entry.cpl = cpl_q;
    end
    if (top_write) begin
      sep_path_entry.valid = 1'b1;
      sep_path_entry.level = sep_level_q;
      sep_path_entry.node = node_q;
    end
  end

endmodule
