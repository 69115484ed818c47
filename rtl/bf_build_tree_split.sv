module bf_build_tree_split
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic seq_split_family,
  input  logic [KEY_W-1:0] seq_split_key,
  input  logic seq_split_abort,
  input  logic seq_split_start,
  output logic split_seq_done,
  output logic split_seq_fail,
  output fail_reason_e split_seq_fail_reason,

  // the root and the leaf, and the split level and its parent a cycle behind the cache
  input  logic [HEIGHT_W-1:0] path_units_height,
  input  wide_node_t path_units_leaf,
  input  logic [SLOT_IDX_W-1:0] path_units_leaf_idx,
  output logic [LEVEL_W-1:0] split_path_level,
  input  logic [PTR_W-1:0] path_split_addr,
  input  logic [SPAN_W-1:0] path_split_lo,
  input  logic [SPAN_W-1:0] path_split_hi,
  input  wide_node_t path_split_parent,
  input  logic [SLOT_IDX_W-1:0] path_split_parent_idx,
  input  logic [LEVELS-1:0] seq_units_ret_fresh,

  // sibling shift
  output logic split_shift_start,
  output logic [LEVEL_W-1:0] split_shift_level,
  output wide_node_t split_shift_over,
  output logic [SLOT_IDX_W-1:0] split_shift_over_idx,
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

  // pool, cache and write queues
  output logic [LEVELS-1:0] split_seq_alloc,
  output logic [LEVELS-1:0] split_seq_replace,
  output logic [LEVELS-1:0][PTR_W-1:0] split_seq_replace_index,
  input  logic [LEVELS-1:0] alloc_valid,
  input  logic [LEVELS-1:0] alloc_ok,
  input  logic [LEVELS-1:0][PTR_W-1:0] alloc_index,
  output path_write_t split_path_entry,
  output path_parent_t split_path_parent,
  output node_push_t split_wq_push,
  input  logic [LEVELS-1:0] wq_units_near_full
);

  typedef enum logic [4:0] {
    I_IDLE,
    I_LEAF,
    I_FIT,
    I_SHIFT,
    I_SPLIT_GO,
    I_SPLIT_ANSWER,
    I_SPLIT_FORM,
    I_SPLIT_DIFF,
    I_SPLIT_CPL,
    I_SPLIT_LIFT,
    I_SPLIT_LINK,
    I_TRI_START,
    I_TRI_ANSWER,
    I_TRI_ALLOC,
    I_TRI_COPY,
    I_TRI_MERGE,
    I_TRI_FORM,
    I_TRI_DIFF,
    I_TRI_CPL,
    I_TRI_LIFT,
    I_TRI_LINK,
    I_TRI_PUSH
  } split_state_e;

  split_state_e state_q;

  // the node that took the key, the level it sits at, its bounds and its parent
  wide_node_t over_q;
  logic [SLOT_IDX_W-1:0] over_idx_q;
  logic [LEVEL_W-1:0] split_level_q;
  logic [SPAN_W-1:0] split_lo_q;
  logic [SPAN_W-1:0] split_hi_q;
  logic [PTR_W-1:0] split_addr_q;
  wide_node_t parent_q;
  logic [SLOT_IDX_W-1:0] parent_idx_q;

  // two-way split
  logic split_first_q;
  logic [PTR_W-1:0] left_addr_q;
  logic [PTR_W-1:0] right_addr_q;
  wide_node_t left_q;
  wide_node_t right_q;
  logic [KEY_W-1:0] sep_q;
  span_diff_t left_diff_q;
  span_diff_t right_diff_q;
  span_cpl_t left_cpl_q;
  span_cpl_t right_cpl_q;
  logic [WIDE_SLOTS-1:0] left_cover_q;
  logic [WIDE_SLOTS-1:0] right_cover_q;
  route_t lift_left_q;
  route_t lift_right_q;
  logic go_right_q;
  logic [SLOT_IDX_W-1:0] half_idx_q;

  // two full siblings into three
  logic [PTR_W-1:0] tri_sib_addr_q;
  wide_node_t tri_node_q [3];
  logic [2:0][PTR_W-1:0] tri_addr_q;
  logic [2:0][SPAN_W-1:0] tri_lo_q;
  logic [2:0][SPAN_W-1:0] tri_hi_q;
  span_diff_t [2:0] tri_diff_q;
  span_cpl_t [2:0] tri_cpl_q;
  logic [2:0][WIDE_SLOTS-1:0] tri_cover_q;
  route_t [2:0] tri_lift_q;
  logic [KEY_W-1:0] tri_sep_first_q;
  logic [KEY_W-1:0] tri_sep_second_q;
  logic [1:0] tri_path_q;
  logic [SLOT_IDX_W-1:0] tri_path_idx_q;
  logic [1:0] tri_out_first_q;
  logic [1:0] tri_out_second_q;

  logic [LEVELS-1:0] alloc_q;
  logic [LEVELS-1:0] replace_q;
  logic [LEVELS-1:0][PTR_W-1:0] replace_index_q;

  logic family;
  logic [HEIGHT_W-1:0] height;
  logic [LEVEL_W-1:0] leaf_level;
  logic [LEVEL_W-1:0] top_pool_level;
  logic [LEVEL_W-1:0] half_level;
  logic [LEVEL_W-1:0] half_level_q;
  logic [LEVEL_W-1:0] parent;

  assign family = seq_split_family;
  assign height = path_units_height;
  assign leaf_level = leaf_level_of(height);
  assign top_pool_level = LEVEL_W'(LEVELS) - LEVEL_W'(height);
  assign half_level = (split_level_q == '0) ? top_pool_level - 1'b1 : split_level_q;
  assign parent = parent_level(split_level_q, height);

  // A push is decided on the queue flags of the cycle before, which the queue raises at one entry
  // from full. The queue takes at most one push a cycle, so the entry is still free on the push.
  logic [LEVELS-1:0] near_full_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) near_full_q <= '0;
    else near_full_q <= wq_units_near_full;
  end

  // entries of the split level, the level that takes the new half and the parent
  logic level_wq_near_full;
  logic level_alloc_valid;
  logic level_alloc_ok;
  logic [PTR_W-1:0] level_alloc_index;
  logic level_ret_fresh;
  logic half_wq_near_full;
  logic half_alloc_valid;
  logic half_alloc_ok;
  logic [PTR_W-1:0] half_alloc_index;
  always_comb begin
    level_wq_near_full = near_full_q[level_index(split_level_q)];
    level_alloc_valid = alloc_valid[level_index(split_level_q)];
    level_alloc_ok = alloc_ok[level_index(split_level_q)];
    level_alloc_index = alloc_index[level_index(split_level_q)];
    level_ret_fresh = seq_units_ret_fresh[level_index(split_level_q)];
    half_wq_near_full = near_full_q[level_index(half_level_q)];
    half_alloc_valid = alloc_valid[level_index(half_level_q)];
    half_alloc_ok = alloc_ok[level_index(half_level_q)];
    half_alloc_index = alloc_index[level_index(half_level_q)];
  end

  // the parent with a split's separator and two children
  wide_node_t link_parent;
  always_comb begin
    route_t old;
    old = parent_q.result[slot_index(parent_idx_q)];
    link_parent = insert_key(parent_q, parent_idx_q, sep_q);
    link_parent.child[parent_idx_q] = left_addr_q;
    link_parent.child[parent_idx_q+1] = right_addr_q;
    link_parent.result[parent_idx_q] = longer(old, lift_left_q);
    link_parent.result[parent_idx_q+1] = longer(old, lift_right_q);
  end

  // three nodes from a full node, its full sibling and their separator
  wide_node_t tri_first;
  wide_node_t tri_second;
  wide_node_t tri_third;
  logic [KEY_W-1:0] tri_sep_first;
  logic [KEY_W-1:0] tri_sep_second;
  bf_build_tree_tri u_tri (
    .clk(clk),
    .merge(state_q == I_TRI_MERGE),
    .left(shift_units_right ? over_q : shift_units_sibling),
    .right(shift_units_right ? shift_units_sibling : over_q),
    .separator(shift_units_separator),
    .left_span_result(shift_units_right ? shift_units_path_span_result : shift_units_sibling_span_result),
    .right_span_result(shift_units_right ? shift_units_sibling_span_result : shift_units_path_span_result),
    .first(tri_first),
    .second(tri_second),
    .third(tri_third),
    .first_separator(tri_sep_first),
    .second_separator(tri_sep_second)
  );

  // position of the key among the three
  logic [SLOT_IDX_W:0] tri_index;
  logic [SLOT_IDX_W-1:0] tri_part;
  logic [SLOT_IDX_W-1:0] tri_first_slot;
  assign tri_index = shift_units_right ? {1'b0, over_idx_q}
      : {1'b0, shift_units_sibling.count} + 1'b1 + {1'b0, over_idx_q};
  assign tri_part = tri_first.count;
  assign tri_first_slot = shift_units_right ? parent_idx_q : shift_units_sibling_slot;

  // the parent with two separators and three children
  wide_node_t tri_parent;
  always_comb begin
    tri_parent = insert_key(parent_q, tri_first_slot + 1'b1, tri_sep_second_q);
    tri_parent.key[KEY_IDX_W'(tri_first_slot)] = tri_sep_first_q;
    for (int i = 0; i < 3; i++) begin
      tri_parent.child[tri_first_slot+SLOT_IDX_W'(i)] = tri_addr_q[i];
      tri_parent.result[tri_first_slot+SLOT_IDX_W'(i)] = tri_lift_q[i];
    end
  end

  logic link_push;
  logic tri_push;
  logic [1:0] tri_out;
  assign link_push = (state_q == I_SPLIT_LINK) && !half_wq_near_full;
  assign tri_push = ((state_q == I_TRI_LINK) || (state_q == I_TRI_PUSH)) && !level_wq_near_full;
  assign tri_out = (state_q == I_TRI_LINK) ? tri_out_first_q : tri_out_second_q;

  // the node of the three that holds the key, and the one pushed to the write queue
  // A fourth place reads the third node, so the selects need no gate.
  wide_node_t tri_path_node;
  logic [PTR_W-1:0] tri_path_addr;
  logic [SPAN_W-1:0] tri_path_lo;
  logic [SPAN_W-1:0] tri_path_hi;
  span_cpl_t tri_path_cpl;
  wide_node_t tri_out_node;
  logic [PTR_W-1:0] tri_out_addr;
  always_comb begin
    tri_path_node = tri_node_q[(tri_path_q < 2'd3) ? tri_path_q : 2'd2];
    tri_path_addr = tri_addr_q[(tri_path_q < 2'd3) ? tri_path_q : 2'd2];
    tri_path_lo = tri_lo_q[(tri_path_q < 2'd3) ? tri_path_q : 2'd2];
    tri_path_hi = tri_hi_q[(tri_path_q < 2'd3) ? tri_path_q : 2'd2];
    tri_path_cpl = tri_cpl_q[(tri_path_q < 2'd3) ? tri_path_q : 2'd2];
    tri_out_node = tri_node_q[(tri_out < 2'd3) ? tri_out : 2'd2];
    tri_out_addr = tri_addr_q[(tri_out < 2'd3) ? tri_out : 2'd2];
  end

  // The slots whose result covers the node's span are found a cycle ahead of the lift, because
  // the compare and the longest-result tree together missed the cycle in the three-way split.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WIDE_SLOTS-1:0] cover_mask(input wide_node_t n, input span_cpl_t c);
    logic [WIDE_SLOTS-1:0] mask;
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      mask[i] = (i <= n.count) && n.result[i].valid && covers_span(n.result[i].length, c);
    end
    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic wide_node_t lift_masked(input wide_node_t n, input logic [WIDE_SLOTS-1:0] mask,
                                             output route_t lifted);
    wide_node_t r;
    route_t [31:0] pick;
    r = n;
    pick = '0;
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      if (mask[i]) begin
        pick[i] = n.result[i];
        r.result[i] = '0;
      end
    end
    for (int step = 1; step < 32; step = step * 2) begin
      for (int i = 0; i + step < 32; i += 2 * step) pick[i] = longer(pick[i], pick[i+step]);
    end
    lifted = pick[0];
    return r;
  endfunction

  logic fits;
  assign fits = int'(over_q.count) <= max_keys(family);

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= I_IDLE;
      split_first_q <= 1'b0;
      alloc_q <= '0;
      replace_q <= '0;
    end else begin
      alloc_q <= '0;
      replace_q <= '0;
      if (seq_split_abort) begin
        state_q <= I_IDLE;
      end else begin
        case (state_q)
          I_IDLE: begin
            if (seq_split_start) state_q <= I_LEAF;
          end

          I_LEAF: begin
            state_q <= I_FIT;
          end

          I_FIT: begin
            if (fits) state_q <= I_IDLE;
            else if ((split_level_q == '0) && (int'(height) == MAX_HEIGHT)) state_q <= I_IDLE;
            else if (split_level_q == '0) state_q <= I_SPLIT_GO;
            else state_q <= I_SHIFT;
          end

          I_SHIFT: begin
            if (shift_units_done) begin
              case (shift_units_outcome)
                SIB_NONE: state_q <= I_SPLIT_GO;
                SIB_FULL: state_q <= I_TRI_START;
                default: state_q <= I_IDLE;
              endcase
            end
          end

          I_SPLIT_GO: begin
            split_first_q <= split_level_q == '0;
            alloc_q[half_level] <= 1'b1;
            state_q <= I_SPLIT_ANSWER;
          end

          I_SPLIT_ANSWER: begin
            if (half_alloc_valid) begin
              if (!half_alloc_ok) begin
                state_q <= I_IDLE;
              end else if (split_first_q) begin
                split_first_q <= 1'b0;
                alloc_q[half_level_q] <= 1'b1;
              end else begin
                state_q <= I_SPLIT_FORM;
              end
            end
          end

          I_SPLIT_FORM: begin
            state_q <= I_SPLIT_DIFF;
          end

          I_SPLIT_DIFF: begin
            state_q <= I_SPLIT_CPL;
          end

          I_SPLIT_CPL: begin
            state_q <= I_SPLIT_LIFT;
          end

          I_SPLIT_LIFT: begin
            state_q <= I_SPLIT_LINK;
          end

          I_SPLIT_LINK: begin
            if (!half_wq_near_full) state_q <= (split_level_q == '0) ? I_IDLE : I_FIT;
          end

          I_TRI_START: begin
            alloc_q[split_level_q] <= 1'b1;
            state_q <= I_TRI_ANSWER;
          end

          I_TRI_ANSWER: begin
            if (level_alloc_valid) begin
              if (!level_alloc_ok) begin
                state_q <= I_IDLE;
              end else if (level_ret_fresh) begin
                state_q <= I_TRI_MERGE;
              end else begin
                replace_q[split_level_q] <= 1'b1;
                state_q <= I_TRI_ALLOC;
              end
            end
          end

          I_TRI_ALLOC: begin
            alloc_q[split_level_q] <= 1'b1;
            state_q <= I_TRI_COPY;
          end

          I_TRI_COPY: begin
            if (level_alloc_valid) state_q <= level_alloc_ok ? I_TRI_MERGE : I_IDLE;
          end

          I_TRI_MERGE: begin
            state_q <= I_TRI_FORM;
          end

          I_TRI_FORM: begin
            state_q <= I_TRI_DIFF;
          end

          I_TRI_DIFF: begin
            state_q <= I_TRI_CPL;
          end

          I_TRI_CPL: begin
            state_q <= I_TRI_LIFT;
          end

          I_TRI_LIFT: begin
            state_q <= I_TRI_LINK;
          end

          // the node on the path stays cached, the other two go to the write queue one per cycle
          I_TRI_LINK: begin
            if (tri_push) state_q <= I_TRI_PUSH;
          end

          I_TRI_PUSH: begin
            if (tri_push) state_q <= I_FIT;
          end

          default: state_q <= I_IDLE;
        endcase
      end
    end
  end

  // node and split registers
  always_ff @(posedge clk) begin
    case (state_q)
      I_LEAF: begin
        over_q <= insert_key(path_units_leaf, path_units_leaf_idx, seq_split_key);
        over_idx_q <= path_units_leaf_idx + 1'b1;
        split_level_q <= leaf_level;
      end

      // the node's bounds, address and parent hold still until the link
      I_SPLIT_GO, I_TRI_START: begin
        half_level_q <= half_level;
        tri_sib_addr_q <= shift_units_sibling_addr;
        split_lo_q <= path_split_lo;
        split_hi_q <= path_split_hi;
        split_addr_q <= path_split_addr;
        if (split_level_q != '0) begin
          parent_q <= path_split_parent;
          parent_idx_q <= path_split_parent_idx;
        end
      end

      I_SPLIT_ANSWER: begin
        if (half_alloc_valid && half_alloc_ok) begin
          if (split_first_q) begin
            left_addr_q <= half_alloc_index;
          end else begin
            right_addr_q <= half_alloc_index;
            if (split_level_q != '0) left_addr_q <= split_addr_q;
          end
        end
      end

      I_SPLIT_FORM: begin
        wide_node_t left;
        wide_node_t right;
        left = split_left(over_q, family);
        right = split_right(over_q, family);
        left.leaf = half_level_q == LEAF_LEVEL;
        left.height = HEIGHT_W'(LEAF_LEVEL - half_level_q);
        right.leaf = left.leaf;
        right.height = left.height;
        left_q <= left;
        right_q <= right;
        sep_q <= over_q.key[split_half(family)];
        go_right_q <= int'(over_idx_q) > split_half(family);
        half_idx_q <= (int'(over_idx_q) > split_half(family)) ? over_idx_q - SLOT_IDX_W'(split_half(family) + 1)
            : over_idx_q;
      end

      I_SPLIT_DIFF: begin
        left_diff_q <= span_diff(split_lo_q, {1'b0, sep_q}, family);
        right_diff_q <= span_diff({1'b0, sep_q}, split_hi_q, family);
      end

      I_SPLIT_CPL: begin
        left_cpl_q <= span_length(left_diff_q);
        right_cpl_q <= span_length(right_diff_q);
        left_cover_q <= cover_mask(left_q, span_length(left_diff_q));
        right_cover_q <= cover_mask(right_q, span_length(right_diff_q));
      end

      I_SPLIT_LIFT: begin
        route_t lifted_left;
        route_t lifted_right;
        left_q <= lift_masked(left_q, left_cover_q, lifted_left);
        right_q <= lift_masked(right_q, right_cover_q, lifted_right);
        lift_left_q <= lifted_left;
        lift_right_q <= lifted_right;
      end

      I_SPLIT_LINK: begin
        if (!half_wq_near_full && (split_level_q != '0)) begin
          over_q <= link_parent;
          over_idx_q <= parent_idx_q + SLOT_IDX_W'(go_right_q);
          split_level_q <= parent;
        end
      end

      I_TRI_ANSWER: begin
        if (level_alloc_valid && level_alloc_ok) begin
          tri_addr_q[2] <= level_alloc_index;
          replace_index_q[split_level_q] <= tri_sib_addr_q;
        end
      end

      I_TRI_COPY: begin
        if (level_alloc_valid && level_alloc_ok) tri_sib_addr_q <= level_alloc_index;
      end

      I_TRI_FORM: begin
        tri_node_q[0] <= tri_first;
        tri_node_q[1] <= tri_second;
        tri_node_q[2] <= tri_third;
        tri_addr_q[0] <= shift_units_right ? split_addr_q : tri_sib_addr_q;
        tri_addr_q[1] <= shift_units_right ? tri_sib_addr_q : split_addr_q;
        tri_sep_first_q <= tri_sep_first;
        tri_sep_second_q <= tri_sep_second;
        tri_lo_q[0] <= shift_units_right ? split_lo_q : shift_units_sibling_lo;
        tri_hi_q[0] <= {1'b0, tri_sep_first};
        tri_lo_q[1] <= {1'b0, tri_sep_first};
        tri_hi_q[1] <= {1'b0, tri_sep_second};
        tri_lo_q[2] <= {1'b0, tri_sep_second};
        tri_hi_q[2] <= shift_units_right ? shift_units_sibling_hi : split_hi_q;
        if (tri_index <= {1'b0, tri_part}) begin
          tri_path_q <= 2'd0;
          tri_path_idx_q <= tri_index[SLOT_IDX_W-1:0];
          tri_out_first_q <= 2'd1;
          tri_out_second_q <= 2'd2;
        end else if (tri_index <= 2 * {1'b0, tri_part} + 1'b1) begin
          tri_path_q <= 2'd1;
          tri_path_idx_q <= tri_index[SLOT_IDX_W-1:0] - tri_part - 1'b1;
          tri_out_first_q <= 2'd0;
          tri_out_second_q <= 2'd2;
        end else begin
          tri_path_q <= 2'd2;
          tri_path_idx_q <= tri_index[SLOT_IDX_W-1:0] - SLOT_IDX_W'(2 * tri_part) - SLOT_IDX_W'(2);
          tri_out_first_q <= 2'd0;
          tri_out_second_q <= 2'd1;
        end
      end

      I_TRI_DIFF: begin
        for (int i = 0; i < 3; i++) tri_diff_q[i] <= span_diff(tri_lo_q[i], tri_hi_q[i], family);
      end

      I_TRI_CPL: begin
        for (int i = 0; i < 3; i++) begin
          tri_cpl_q[i] <= span_length(tri_diff_q[i]);
          tri_cover_q[i] <= cover_mask(tri_node_q[i], span_length(tri_diff_q[i]));
        end
      end

      I_TRI_LIFT: begin
        for (int i = 0; i < 3; i++) begin
          route_t lifted;
          tri_node_q[i] <= lift_masked(tri_node_q[i], tri_cover_q[i], lifted);
          tri_lift_q[i] <= lifted;
        end
      end

      I_TRI_LINK: begin
        if (tri_push) begin
          over_q <= tri_parent;
          over_idx_q <= tri_first_slot + SLOT_IDX_W'(tri_path_q);
        end
      end

      I_TRI_PUSH: begin
        if (tri_push) split_level_q <= parent;
      end

      default: ;
    endcase
  end

  assign split_path_level = split_level_q;

  // results
  assign split_seq_done = ((state_q == I_FIT) && fits)
      || ((state_q == I_SHIFT) && shift_units_done && (shift_units_outcome == SIB_SHIFTED))
      || ((state_q == I_SPLIT_LINK) && !half_wq_near_full && (split_level_q == '0));

  always_comb begin
    split_seq_fail = 1'b0;
    split_seq_fail_reason = FAIL_POOL;
    if ((state_q == I_FIT) && !fits && (split_level_q == '0) && (int'(height) == MAX_HEIGHT)) begin
      split_seq_fail = 1'b1;
      split_seq_fail_reason = FAIL_HEIGHT;
    end
    if (((state_q == I_SPLIT_ANSWER) && half_alloc_valid && !half_alloc_ok)
        || (((state_q == I_TRI_ANSWER) || (state_q == I_TRI_COPY)) && level_alloc_valid
            && !level_alloc_ok))
      split_seq_fail = 1'b1;
  end

  assign split_shift_start = (state_q == I_FIT) && !fits && (split_level_q != '0);
  assign split_shift_level = split_level_q;
  assign split_shift_over = over_q;
  assign split_shift_over_idx = over_idx_q;

  assign split_seq_alloc = alloc_q;
  assign split_seq_replace = replace_q;
  assign split_seq_replace_index = replace_index_q;

  // cache writes and queue pushes
  always_comb begin
    split_path_entry = '{default: '0};
    split_path_parent = '{default: '0};
    split_wq_push = '{default: '0};
    if ((state_q == I_FIT) && fits) begin
      split_path_entry.valid = 1'b1;
      split_path_entry.level = split_level_q;
      split_path_entry.node = over_q;
      split_path_entry.idx_en = 1'b1;
      split_path_entry.idx = over_idx_q;
    end
    if (link_push) begin
      split_path_entry.valid = 1'b1;
      split_path_entry.level = half_level_q;
      split_path_entry.enter = 1'b1;
      split_path_entry.addr_en = 1'b1;
      split_path_entry.span_en = 1'b1;
      split_path_entry.idx_en = 1'b1;
      split_path_entry.idx = half_idx_q;
      if (go_right_q) begin
        split_path_entry.node = right_q;
        split_path_entry.addr = right_addr_q;
        split_path_entry.lo = {1'b0, sep_q};
        split_path_entry.hi = split_hi_q;
        split_path_entry.cpl = right_cpl_q;
      end else begin
        split_path_entry.node = left_q;
        split_path_entry.addr = left_addr_q;
        split_path_entry.lo = split_lo_q;
        split_path_entry.hi = {1'b0, sep_q};
        split_path_entry.cpl = left_cpl_q;
      end
      if (split_level_q == '0) begin
        split_path_parent.valid = 1'b1;
        split_path_parent.level = '0;
        split_path_parent.node.height = height + 1'b1;
        split_path_parent.node.count = WIDE_COUNT_W'(1);
        split_path_parent.node.key[0] = sep_q;
        split_path_parent.node.child[0] = left_addr_q;
        split_path_parent.node.child[1] = right_addr_q;
        split_path_parent.node.result[0] = lift_left_q;
        split_path_parent.node.result[1] = lift_right_q;
        split_path_parent.idx_en = 1'b1;
        split_path_parent.idx = SLOT_IDX_W'(go_right_q);
      end
      split_wq_push.valid = 1'b1;
      split_wq_push.level = half_level_q;
      split_wq_push.addr = go_right_q ? left_addr_q : right_addr_q;
      split_wq_push.node = go_right_q ? left_q : right_q;
    end
    if ((state_q == I_TRI_LINK) && tri_push) begin
      split_path_entry.valid = 1'b1;
      split_path_entry.level = split_level_q;
      split_path_entry.enter = 1'b1;
      split_path_entry.node = tri_path_node;
      split_path_entry.addr_en = 1'b1;
      split_path_entry.addr = tri_path_addr;
      split_path_entry.span_en = 1'b1;
      split_path_entry.lo = tri_path_lo;
      split_path_entry.hi = tri_path_hi;
      split_path_entry.cpl = tri_path_cpl;
      split_path_entry.idx_en = 1'b1;
      split_path_entry.idx = tri_path_idx_q;
    end
    if (tri_push) begin
      split_wq_push.valid = 1'b1;
      split_wq_push.level = split_level_q;
      split_wq_push.addr = tri_out_addr;
      split_wq_push.node = tri_out_node;
    end
  end

endmodule
