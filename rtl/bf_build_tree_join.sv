module bf_build_tree_join
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic seq_join_family,
  input  logic seq_join_abort,
  input  logic seq_join_start,
  output logic join_seq_done,

  // the root's count and first result, and the count at the level and the node below the root a
  // cycle behind the cache
  input  logic [HEIGHT_W-1:0] path_units_height,
  input  logic [WIDE_COUNT_W-1:0] path_join_root_count,
  input  route_t path_join_root_result,
  output logic [LEVEL_W-1:0] join_path_level,
  input  logic [WIDE_COUNT_W-1:0] path_join_count,
  input  wide_node_t path_join_child,
  input  logic [PTR_W-1:0] path_join_child_addr,
  input  logic [SLOT_IDX_W-1:0] path_join_child_idx,

  // sibling shift
  output logic join_shift_start,
  output logic [LEVEL_W-1:0] join_shift_level,
  input  logic shift_units_done,
  input  sibling_outcome_e shift_units_outcome,
  input  wide_node_t shift_units_sibling,
  input  logic [PTR_W-1:0] shift_units_sibling_addr,
  input  logic shift_units_right,
  input  logic [SLOT_IDX_W-1:0] shift_units_sibling_slot,
  input  logic [KEY_W-1:0] shift_units_separator,
  input  logic [SPAN_W-1:0] shift_units_sibling_lo,
  input  logic [SPAN_W-1:0] shift_units_sibling_hi,
  input  route_t shift_units_path_span_result,
  input  route_t shift_units_sibling_span_result,
  input  wide_node_t shift_join_path_node,
  input  logic [PTR_W-1:0] shift_join_path_addr,
  input  logic [SPAN_W-1:0] shift_join_path_lo,
  input  logic [SPAN_W-1:0] shift_join_path_hi,
  input  wide_node_t shift_join_parent,
  input  logic [SLOT_IDX_W-1:0] shift_join_path_slot,

  // pool and cache
  output logic [LEVELS-1:0] join_seq_replace,
  output logic [LEVELS-1:0][PTR_W-1:0] join_seq_replace_index,
  output logic join_seq_replace_abandon,
  output path_write_t join_path_entry,
  output path_parent_t join_path_parent,
  output logic join_path_flush,
  output logic join_path_touched,
  input  logic path_join_flush_ready
);

  typedef enum logic [3:0] {
    J_IDLE,
    J_READ,
    J_CHECK,
    J_SHIFT,
    J_SPAN,
    J_DIFF,
    J_CPL,
    J_MERGE,
    J_TRIM,
    J_LINK,
    J_LOWER,
    J_SEAT,
    J_FLUSH
  } join_state_e;

  join_state_e state_q;
  logic [LEVEL_W-1:0] level_q;
  logic touched_q;
  logic [SPAN_W-1:0] merged_lo_q;
  logic [SPAN_W-1:0] merged_hi_q;
  span_diff_t merged_diff_q;
  span_cpl_t merged_cpl_q;
  wide_node_t merged_q;
  route_t merged_span_q;
  wide_node_t merged_node_q;
  wide_node_t joined_parent_q;
  logic [SLOT_IDX_W-1:0] join_slot_q;
  logic [LEVELS-1:0] replace_q;
  logic [LEVELS-1:0][PTR_W-1:0] replace_index_q;
  logic abandon_q;

  logic family;
  logic [HEIGHT_W-1:0] height;
  logic [LEVEL_W-1:0] leaf_level;
  logic [LEVEL_W-1:0] parent;

  assign family = seq_join_family;
  assign height = path_units_height;
  assign leaf_level = leaf_level_of(height);
  assign parent = parent_level(level_q, height);

  // join of an underfull node with its sibling
  wide_node_t merged;
  route_t merged_span_result;
  bf_build_tree_merge u_merge (
    .left(shift_units_right ? shift_join_path_node : shift_units_sibling),
    .right(shift_units_right ? shift_units_sibling : shift_join_path_node),
    .separator(shift_units_separator),
    .left_span_result(shift_units_right ? shift_units_path_span_result : shift_units_sibling_span_result),
    .right_span_result(shift_units_right ? shift_units_sibling_span_result : shift_units_path_span_result),
    .merged_cpl(merged_cpl_q),
    .merged(merged),
    .merged_span_result(merged_span_result)
  );

  logic [SLOT_IDX_W-1:0] join_slot;
  assign join_slot = shift_units_right ? shift_join_path_slot : shift_units_sibling_slot;

  // a separator that comes down into a leaf goes under the rule of an endpoint removal in the leaf
  logic [SLOT_IDX_W-1:0] key_idx;
  logic trim;
  logic trim_take_right;
  wide_node_t merged_node;
  always_comb begin
    route_t left_result;
    route_t right_result;
    logic [SLOT_IDX_W-1:0] right_idx;
    key_idx = shift_units_right ? shift_join_path_node.count : shift_units_sibling.count;
    right_idx = key_idx + 1'b1;
    left_result = merged_q.result[slot_index(key_idx)];
    right_result = merged_q.result[slot_index(right_idx)];
    trim = (level_q == leaf_level) && crosses_key(left_result, shift_units_separator, family)
        && crosses_key(right_result, shift_units_separator, family);
    trim_take_right = right_is_shorter(left_result, right_result);
    merged_node = trim ? remove_endpoint(merged_q, key_idx, trim_take_right) : merged_q;
  end

  // the parent loses the separator and the sibling's slot
  wide_node_t joined_parent;
  always_comb begin
    joined_parent = remove_key(shift_join_parent, join_slot);
    joined_parent.child[join_slot] = shift_join_path_addr;
    joined_parent.result[join_slot] = merged_span_q;
  end

  logic underfull;
  assign underfull = (level_q != '0)
      && (int'(path_join_count) < max_keys(family) / 2);

  // a root left with one child hands its slot to that child
  logic lower;
  logic lower_go;
  logic [LEVEL_W-1:0] child_level;
  wide_node_t lowered_root;
  wide_node_t lowered_root_q;
  logic [LEVEL_W-1:0] lowered_level_q;
  logic [SLOT_IDX_W-1:0] lowered_idx_q;
  assign lower = (level_q == '0) && (height != '0) && (path_join_root_count == '0);
  assign lower_go = state_q == J_SEAT;
  assign child_level = walk_child('0, height);
  always_comb begin
    lowered_root = path_join_child;
    lowered_root.height = height - 1'b1;
    lowered_root.leaf = height == HEIGHT_W'(1);
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      if (i <= int'(lowered_root.count))
        lowered_root.result[i] = longer(lowered_root.result[i], path_join_root_result);
    end
  end

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= J_IDLE;
      level_q <= '0;
      touched_q <= 1'b0;
      replace_q <= '0;
      abandon_q <= 1'b0;
    end else begin
      replace_q <= '0;
      abandon_q <= 1'b0;
      if (seq_join_abort) begin
        state_q <= J_IDLE;
      end else begin
        case (state_q)
          J_IDLE: begin
            if (seq_join_start) begin
              level_q <= leaf_level;
              touched_q <= 1'b0;
              state_q <= J_READ;
            end
          end

          // the path cache's view of the level follows a cycle after the level or the cache changes
          J_READ: begin
            state_q <= J_CHECK;
          end

          // an underfull node joins its sibling or takes entries from it
          J_CHECK: begin
            if (underfull) state_q <= J_SHIFT;
            else if (lower) state_q <= J_LOWER;
            else state_q <= J_FLUSH;
          end

          J_SHIFT: begin
            if (shift_units_done) begin
              case (shift_units_outcome)
                SIB_JOIN: state_q <= J_SPAN;
                SIB_SHIFTED: begin
                  touched_q <= 1'b1;
                  state_q <= J_FLUSH;
                end
                default: state_q <= J_FLUSH;
              endcase
            end
          end

          J_SPAN: begin
            state_q <= J_DIFF;
          end

          J_DIFF: begin
            state_q <= J_CPL;
          end

          J_CPL: begin
            state_q <= J_MERGE;
          end

          J_MERGE: begin
            state_q <= J_TRIM;
          end

          J_TRIM: begin
            state_q <= J_LINK;
          end

          // the sibling leaves the tree and is reported for freeing
          J_LINK: begin
            replace_q[level_q] <= 1'b1;
            abandon_q <= 1'b1;
            touched_q <= 1'b1;
            level_q <= parent;
            state_q <= J_READ;
          end

          J_LOWER: begin
            state_q <= J_SEAT;
          end

          // The child is a node of this batch, so it leaves through the replaced log as a joined sibling
          // does. The flush still writes it once, which is harmless for the same reason.
          J_SEAT: begin
            replace_q[lowered_level_q] <= 1'b1;
            abandon_q <= 1'b1;
            touched_q <= 1'b1;
            state_q <= J_READ;
          end

          // spans below a rebalanced node may have moved, so the path is read again
          J_FLUSH: begin
            if (path_join_flush_ready) state_q <= J_IDLE;
          end

          default: state_q <= J_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == J_SPAN) begin
      merged_lo_q <= shift_units_right ? shift_join_path_lo : shift_units_sibling_lo;
      merged_hi_q <= shift_units_right ? shift_units_sibling_hi : shift_join_path_hi;
    end
    if (state_q == J_DIFF) merged_diff_q <= span_diff(merged_lo_q, merged_hi_q, family);
    if (state_q == J_CPL) merged_cpl_q <= span_length(merged_diff_q);
    if (state_q == J_MERGE) begin
      merged_q <= merged;
      merged_span_q <= merged_span_result;
    end
    if (state_q == J_TRIM) begin
      merged_node_q <= merged_node;
      joined_parent_q <= joined_parent;
      join_slot_q <= join_slot;
    end
    if (state_q == J_LINK) replace_index_q[level_q] <= shift_units_sibling_addr;
    if (state_q == J_LOWER) begin
      lowered_root_q <= lowered_root;
      lowered_level_q <= child_level;
      lowered_idx_q <= path_join_child_idx;
      replace_index_q[child_level] <= path_join_child_addr;
    end
  end

  assign join_shift_start = (state_q == J_CHECK) && underfull;
  assign join_shift_level = level_q;
  assign join_path_level = level_q;
  assign join_seq_done = (state_q == J_FLUSH) && path_join_flush_ready;
  assign join_seq_replace = replace_q;
  assign join_seq_replace_index = replace_index_q;
  assign join_seq_replace_abandon = abandon_q;
  assign join_path_flush = state_q == J_FLUSH;
  assign join_path_touched = touched_q;

  always_comb begin
    join_path_entry = '{default: '0};
    join_path_parent = '{default: '0};
    if (state_q == J_LINK) begin
      join_path_parent.valid = 1'b1;
      join_path_parent.level = parent;
      join_path_parent.node = joined_parent_q;
      join_path_parent.idx_en = 1'b1;
      join_path_parent.idx = join_slot_q;
      join_path_entry.valid = 1'b1;
      join_path_entry.level = level_q;
      join_path_entry.node = merged_node_q;
      join_path_entry.span_en = 1'b1;
      join_path_entry.lo = merged_lo_q;
      join_path_entry.hi = merged_hi_q;
      join_path_entry.cpl = merged_cpl_q;
    end
    if (lower_go) begin
      join_path_parent.valid = 1'b1;
      join_path_parent.level = '0;
      join_path_parent.node = lowered_root_q;
      join_path_parent.idx_en = 1'b1;
      join_path_parent.idx = lowered_idx_q;
    end
  end

endmodule
