module bf_build_tree_slot
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic seq_slot_remove,
  input  logic seq_slot_family,
  input  logic [KEY_W-1:0] seq_slot_low,
  input  logic [KEY_W-1:0] seq_slot_high,
  input  route_t seq_slot_result,
  input  route_t seq_slot_cover,
  input  logic [KEY_W-1:0] seq_slot_key,
  input  logic seq_slot_abort,
  input  logic seq_slot_start,
  input  logic seq_slot_remove_start,
  output logic slot_seq_done,
  output logic slot_seq_removed,
  input  logic [HEIGHT_W-1:0] path_units_height,
  input  logic [LEVEL_W-1:0] path_units_leaf_level,
  input  wide_node_t path_units_leaf,

  // The path cache registers the issued level's entries as the fetch stage, and the cover level's
  // slot and result a cycle behind the cache.
  output logic slot_path_issue,
  output logic [LEVEL_W-1:0] slot_path_level,
  input  wide_node_t path_slot_node,
  input  logic [SPAN_W-1:0] path_slot_lo,
  input  logic [SPAN_W-1:0] path_slot_hi,
  input  span_cpl_t path_slot_cpl,
  output logic [LEVEL_W-1:0] slot_path_cover_level,
  input  logic [SLOT_IDX_W-1:0] path_slot_cover_idx,
  input  logic path_slot_cover_valid,
  input  logic [PLEN_W-1:0] path_slot_cover_length,
  input  logic [WIDE_KEYS-1:0] path_slot_le,
  input  logic [WIDE_KEYS-1:0] path_slot_eq,
  output path_write_t slot_path_write,
  output path_route_t slot_path_route
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_RUN,
    S_COVER_READ,
    S_COVER,
    S_COVER_WRITE,
    S_REMOVE,
    S_REMOVE_WRITE
  } slot_state_e;

  slot_state_e state_q;

  // The path's levels go through four stages, one level a cycle: fetch, bound compares, placement
  // rule and the cache write.
  logic issuing_q;
  logic [LEVEL_W-1:0] level_q;
  logic fetch_valid_q;
  logic fetch_last_q;
  logic [LEVEL_W-1:0] fetch_level_q;
  logic cmp_valid_q;
  logic cmp_last_q;
  logic [LEVEL_W-1:0] cmp_level_q;
  wide_node_t cmp_node_q;
  span_cpl_t cmp_cpl_q;
  logic [WIDE_KEYS-1:0] ge_low_q;
  logic [WIDE_KEYS-1:0] le_high_q;
  logic span_ge_low_q;
  logic span_le_high_q;
  logic rule_valid_q;
  logic rule_last_q;
  logic rule_changed_q;
  logic [LEVEL_W-1:0] rule_level_q;
  wide_node_t rule_node_q;
  logic [LEVELS-1:0] allow_cover_q;
  logic need_up_q;
  path_route_t cover_write_q;

  // endpoint removal
  logic removed_q;
  wide_node_t removed_node_q;
  logic [SLOT_IDX_W-1:0] removed_idx_q;

  logic family;
  logic [HEIGHT_W-1:0] height;
  logic [LEVEL_W-1:0] leaf_level;
  logic issue_last;

  assign family = seq_slot_family;
  assign height = path_units_height;
  assign leaf_level = path_units_leaf_level;
  assign issue_last = walk_last(level_q, height);

  wide_node_t leaf_node;
  assign leaf_node = path_units_leaf;

  // the fetch stage, held in the path cache
  assign slot_path_issue = (state_q == S_RUN) && issuing_q;
  assign slot_path_level = level_q;

  // placement rule on one path node
  wide_node_t slot_node;
  logic slot_changed;
  logic slot_allow_cover;
  logic slot_need_up;
  always_comb begin
    logic [WIDE_SLOTS-1:0] covered;
    logic allow;
    slot_node = cmp_node_q;
    slot_changed = 1'b0;
    slot_need_up = 1'b0;
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      logic lo_ok;
      logic hi_ok;
      lo_ok = (i == 0) ? span_ge_low_q : ge_low_q[i-1];
      hi_ok = (i == int'(cmp_node_q.count)) ? span_le_high_q : ((i < WIDE_KEYS) ? le_high_q[i] : 1'b0);
      covered[i] = (i <= int'(cmp_node_q.count)) && lo_ok && hi_ok;
    end
    allow = !covers_span(seq_slot_result.length, cmp_cpl_q);
    slot_allow_cover = !covers_span(seq_slot_cover.length, cmp_cpl_q);
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      if (!seq_slot_remove) begin
        if (covered[i] && allow && (!cmp_node_q.result[i].valid || (cmp_node_q.result[i].length <= seq_slot_result.length))
            && (cmp_node_q.result[i] != seq_slot_result)) begin
          slot_node.result[i] = seq_slot_result;
          slot_changed = 1'b1;
        end
      end else begin
        if (covered[i] && cmp_node_q.result[i].valid && (cmp_node_q.result[i].length == seq_slot_result.length)) begin
          slot_changed = 1'b1;
          if (seq_slot_cover.valid && slot_allow_cover) begin
            slot_node.result[i] = seq_slot_cover;
          end else begin
            slot_node.result[i] = '0;
            if (seq_slot_cover.valid) slot_need_up = 1'b1;
          end
        end
      end
    end
  end

  // nearest ancestor that may hold the cover
  logic [LEVEL_W-1:0] cover_level;
  logic [SLOT_IDX_W-1:0] cover_slot;
  logic cover_replaces;
  always_comb begin
    logic old_valid;
    logic [PLEN_W-1:0] old_length;
    cover_level = '0;
    for (int j = 1; j < LEVELS; j++) begin
      if (level_real(LEVEL_W'(j), height) && allow_cover_q[j]) cover_level = LEVEL_W'(j);
    end
    cover_slot = path_slot_cover_idx;
    old_valid = path_slot_cover_valid;
    old_length = path_slot_cover_length;
    cover_replaces = !old_valid || (old_length <= seq_slot_cover.length);
  end

  assign slot_path_cover_level = cover_level;

  // Endpoint removal in the leaf. The key goes when no result on either side ends or starts at it. The
  // sides may still differ, because a delete writes the cover of the batch's final state while a longer
  // container that the batch deletes later is still stored beside it, so the merged interval keeps the
  // shorter result, which covers both.
  logic remove_ok;
  logic remove_take_right;
  logic [SLOT_IDX_W-1:0] remove_idx;
  logic [SLOT_IDX_W-1:0] remove_key_idx;
  always_comb begin
    route_t left_result;
    route_t right_result;
    remove_idx = ones_count(path_slot_le);
    remove_key_idx = remove_idx - 1'b1;
    left_result = leaf_node.result[slot_index(remove_key_idx)];
    right_result = leaf_node.result[slot_index(remove_idx)];
    remove_ok = (|path_slot_eq) && (remove_idx != '0) && crosses_key(left_result, seq_slot_key, family)
        && crosses_key(right_result, seq_slot_key, family);
    remove_take_right = right_is_shorter(left_result, right_result);
  end

  // sequencer
  logic run_end;
  assign run_end = rule_valid_q && rule_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      issuing_q <= 1'b0;
      level_q <= '0;
      fetch_valid_q <= 1'b0;
      cmp_valid_q <= 1'b0;
      rule_valid_q <= 1'b0;
      allow_cover_q <= '0;
      need_up_q <= 1'b0;
      removed_q <= 1'b0;
    end else if (seq_slot_abort) begin
      state_q <= S_IDLE;
      issuing_q <= 1'b0;
      fetch_valid_q <= 1'b0;
      cmp_valid_q <= 1'b0;
      rule_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= (state_q == S_RUN) && issuing_q;
      cmp_valid_q <= fetch_valid_q;
      rule_valid_q <= cmp_valid_q;
      if (cmp_valid_q) begin
        allow_cover_q[cmp_level_q] <= slot_allow_cover;
        if (slot_need_up) need_up_q <= 1'b1;
      end
      case (state_q)
        S_IDLE: begin
          if (seq_slot_start) begin
            issuing_q <= 1'b1;
            level_q <= '0;
            need_up_q <= 1'b0;
            allow_cover_q <= '0;
            state_q <= S_RUN;
          end else if (seq_slot_remove_start) begin
            state_q <= S_REMOVE;
          end
        end

        S_RUN: begin
          if (issuing_q) begin
            if (issue_last) issuing_q <= 1'b0;
            level_q <= walk_child(level_q, height);
          end
          if (run_end) state_q <= seq_slot_remove ? S_COVER_READ : S_IDLE;
        end

        // the cover level's entries follow a cycle after the leaf's last write
        S_COVER_READ: begin
          state_q <= S_COVER;
        end

        S_COVER: begin
          state_q <= S_COVER_WRITE;
        end

        S_COVER_WRITE: begin
          state_q <= S_IDLE;
        end

        S_REMOVE: begin
          removed_q <= remove_ok;
          state_q <= S_REMOVE_WRITE;
        end

        S_REMOVE_WRITE: begin
          state_q <= S_IDLE;
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // pipeline registers
  always_ff @(posedge clk) begin
    if ((state_q == S_RUN) && issuing_q) begin
      fetch_last_q <= issue_last;
      fetch_level_q <= level_q;
    end

    if (fetch_valid_q) begin
      cmp_last_q <= fetch_last_q;
      cmp_level_q <= fetch_level_q;
      cmp_node_q <= path_slot_node;
      cmp_cpl_q <= path_slot_cpl;
      for (int i = 0; i < WIDE_KEYS; i++) begin
        ge_low_q[i] <= path_slot_node.key[i] >= seq_slot_low;
        le_high_q[i] <= path_slot_node.key[i] <= seq_slot_high;
      end
      span_ge_low_q <= path_slot_lo >= {1'b0, seq_slot_low};
      span_le_high_q <= path_slot_hi <= {1'b0, seq_slot_high};
    end

    if (cmp_valid_q) begin
      rule_last_q <= cmp_last_q;
      rule_level_q <= cmp_level_q;
      rule_node_q <= slot_node;
      rule_changed_q <= slot_changed;
    end

    if (state_q == S_REMOVE) begin
      removed_node_q <= remove_endpoint(leaf_node, remove_key_idx, remove_take_right);
      removed_idx_q <= remove_key_idx;
    end

    if (state_q == S_COVER) begin
      cover_write_q.valid <= need_up_q && cover_replaces;
      cover_write_q.level <= cover_level;
      cover_write_q.slot <= cover_slot;
      cover_write_q.route <= seq_slot_cover;
    end
  end

  assign slot_seq_done = (run_end && !seq_slot_remove) || (state_q == S_COVER_WRITE) || (state_q == S_REMOVE_WRITE);
  assign slot_seq_removed = removed_q;

  // cache writes
  always_comb begin
    slot_path_write = '{default: '0};
    slot_path_route = '0;
    if (rule_valid_q && rule_changed_q) begin
      slot_path_write.valid = 1'b1;
      slot_path_write.level = rule_level_q;
      slot_path_write.node = rule_node_q;
    end
    if ((state_q == S_REMOVE_WRITE) && removed_q) begin
      slot_path_write.valid = 1'b1;
      slot_path_write.level = leaf_level;
      slot_path_write.node = removed_node_q;
      slot_path_write.idx_en = 1'b1;
      slot_path_write.idx = removed_idx_q;
    end
    if (state_q == S_COVER_WRITE) slot_path_route = cover_write_q;
  end

endmodule
