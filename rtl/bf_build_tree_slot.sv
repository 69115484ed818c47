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
  input  wide_node_t [LEVELS-1:0] path_units_node,
  input  logic [LEVELS-1:0][SPAN_W-1:0] path_units_lo,
  input  logic [LEVELS-1:0][SPAN_W-1:0] path_units_hi,
  input  logic [LEVELS-1:0][SLOT_IDX_W-1:0] path_units_idx,
  input  span_cpl_t [LEVELS-1:0] path_slot_cpl,
  input  logic [WIDE_KEYS-1:0] path_slot_le,
  input  logic [WIDE_KEYS-1:0] path_slot_eq,
  output path_write_t slot_path_write,
  output path_route_t slot_path_route
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_SEL,
    S_CMP,
    S_APPLY,
    S_COVER,
    S_REMOVE
  } slot_state_e;

  slot_state_e state_q;
  logic [LEVEL_W-1:0] level_q;
  wide_node_t node_q;
  logic [WIDE_KEYS-1:0] ge_low_q;
  logic [WIDE_KEYS-1:0] le_high_q;
  logic span_ge_low_q;
  logic span_le_high_q;
  logic [LEVELS-1:0] allow_cover_q;
  logic need_up_q;
  logic removed_q;

  logic family;
  logic [HEIGHT_W-1:0] height;
  logic [LEVEL_W-1:0] leaf_level;
  logic [LEVEL_W-1:0] next_level;
  logic last_level;

  assign family = seq_slot_family;
  assign height = path_units_node[0].height;
  assign leaf_level = leaf_level_of(height);
  assign next_level = walk_child(level_q, height);
  assign last_level = walk_last(level_q, height);

  // placement rule on one path node
  wide_node_t slot_node;
  logic slot_changed;
  logic slot_allow_cover;
  logic slot_need_up;
  always_comb begin
    logic [WIDE_SLOTS-1:0] covered;
    logic allow;
    span_cpl_t c;
    c = path_slot_cpl[level_q];
    slot_node = node_q;
    slot_changed = 1'b0;
    slot_need_up = 1'b0;
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      logic lo_ok;
      logic hi_ok;
      lo_ok = (i == 0) ? span_ge_low_q : ge_low_q[i-1];
      hi_ok = (i == int'(node_q.count)) ? span_le_high_q : ((i < WIDE_KEYS) ? le_high_q[i] : 1'b0);
      covered[i] = (i <= int'(node_q.count)) && lo_ok && hi_ok;
    end
    allow = !covers_span(seq_slot_result.length, c);
    slot_allow_cover = !covers_span(seq_slot_cover.length, c);
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      if (!seq_slot_remove) begin
        if (covered[i] && allow && (!node_q.result[i].valid || (node_q.result[i].length <= seq_slot_result.length))
            && (node_q.result[i] != seq_slot_result)) begin
          slot_node.result[i] = seq_slot_result;
          slot_changed = 1'b1;
        end
      end else begin
        if (covered[i] && node_q.result[i].valid && (node_q.result[i].length == seq_slot_result.length)) begin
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
  logic cover_replaces;
  always_comb begin
    logic old_valid;
    logic [PLEN_W-1:0] old_length;
    cover_level = '0;
    for (int j = 1; j < LEVELS; j++) begin
      if (level_real(LEVEL_W'(j), height) && allow_cover_q[j]) cover_level = LEVEL_W'(j);
    end
    old_valid = path_units_node[cover_level].result[path_units_idx[cover_level]].valid;
    old_length = path_units_node[cover_level].result[path_units_idx[cover_level]].length;
    cover_replaces = !old_valid || (old_length <= seq_slot_cover.length);
  end

  // endpoint removal in the leaf
  logic remove_ok;
  logic [SLOT_IDX_W-1:0] remove_idx;
  logic [SLOT_IDX_W-1:0] remove_key_idx;
  always_comb begin
    route_t left_result;
    route_t right_result;
    remove_idx = ones_count(path_slot_le);
    remove_key_idx = remove_idx - 1'b1;
    left_result = path_units_node[leaf_level].result[remove_key_idx];
    right_result = path_units_node[leaf_level].result[remove_idx];
    remove_ok = (|path_slot_eq) && (remove_idx != '0) && (left_result == right_result)
        && (!left_result.valid || !block_start(seq_slot_key, left_result.length, family));
  end

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      level_q <= '0;
      allow_cover_q <= '0;
      need_up_q <= 1'b0;
      removed_q <= 1'b0;
    end else if (seq_slot_abort) begin
      state_q <= S_IDLE;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (seq_slot_start) begin
            level_q <= '0;
            need_up_q <= 1'b0;
            allow_cover_q <= '0;
            state_q <= S_SEL;
          end else if (seq_slot_remove_start) begin
            state_q <= S_REMOVE;
          end
        end

        S_SEL: begin
          state_q <= S_CMP;
        end

        S_CMP: begin
          state_q <= S_APPLY;
        end

        S_APPLY: begin
          allow_cover_q[level_q] <= slot_allow_cover;
          if (slot_need_up) need_up_q <= 1'b1;
          if (last_level) begin
            state_q <= seq_slot_remove ? S_COVER : S_IDLE;
          end else begin
            level_q <= next_level;
            state_q <= S_CMP;
          end
        end

        S_COVER: begin
          state_q <= S_IDLE;
        end

        S_REMOVE: begin
          removed_q <= remove_ok;
          state_q <= S_IDLE;
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // the level's node and its bound compares
  always_ff @(posedge clk) begin
    if (state_q == S_SEL) node_q <= path_units_node[level_q];
    if ((state_q == S_APPLY) && !last_level) node_q <= path_units_node[next_level];
    if (state_q == S_CMP) begin
      for (int i = 0; i < WIDE_KEYS; i++) begin
        ge_low_q[i] <= node_q.key[i] >= seq_slot_low;
        le_high_q[i] <= node_q.key[i] <= seq_slot_high;
      end
      span_ge_low_q <= path_units_lo[level_q] >= {1'b0, seq_slot_low};
      span_le_high_q <= path_units_hi[level_q] <= {1'b0, seq_slot_high};
    end
  end

  assign slot_seq_done = ((state_q == S_APPLY) && last_level && !seq_slot_remove) || (state_q == S_COVER)
      || (state_q == S_REMOVE);
  assign slot_seq_removed = removed_q;

  // cache writes
  always_comb begin
    slot_path_write = '0;
    slot_path_route = '0;
    if ((state_q == S_APPLY) && slot_changed) begin
      slot_path_write.valid = 1'b1;
      slot_path_write.level = level_q;
      slot_path_write.node = slot_node;
    end
    if ((state_q == S_REMOVE) && remove_ok) begin
      slot_path_write.valid = 1'b1;
      slot_path_write.level = leaf_level;
      slot_path_write.node = remove_key(path_units_node[leaf_level], remove_key_idx);
      slot_path_write.idx_en = 1'b1;
      slot_path_write.idx = remove_key_idx;
    end
    if ((state_q == S_COVER) && need_up_q && cover_replaces) begin
      slot_path_route.valid = 1'b1;
      slot_path_route.level = cover_level;
      slot_path_route.slot = path_units_idx[cover_level];
      slot_path_route.route = seq_slot_cover;
    end
  end

endmodule
