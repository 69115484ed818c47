module bf_build_tree
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic op_valid,
  input  route_op_t op,
  output logic op_ready,
  output logic op_done,
  output fail_reason_e op_fail,
  input  logic shadow_epoch,
  input  logic batch_begin,
  output logic engine_idle,
  output probe_t probe,
  input  logic probe_taken,
  input  probe_return_t [LEVELS-1:0] probe_return,
  output node_write_t [LEVELS-1:0] write,
  input  logic [LEVELS-1:0] write_done,
  output logic [LEVELS-1:0] alloc,
  input  logic [LEVELS-1:0] alloc_valid,
  input  logic [LEVELS-1:0] alloc_ok,
  input  logic [LEVELS-1:0][PTR_W-1:0] alloc_index,
  output logic [LEVELS-1:0] replace,
  output logic [LEVELS-1:0][PTR_W-1:0] replace_index,
  output logic root_touched,
  output logic [VRF_W-1:0] root_touched_vrf,
  output logic root_touched_family
);

  localparam int LEVEL_W = 3;
  localparam logic [LEVEL_W-1:0] LEAF_LEVEL = LEVEL_W'(LEVELS - 1);

  typedef enum logic [5:0] {
    ST_IDLE,
    ST_PASS,
    ST_EVICT,
    ST_PROBE,
    ST_PROBE_WAIT,
    ST_WALK_LOAD,
    ST_WALK_SEL,
    ST_WALK_CMP,
    ST_WALK_IDX,
    ST_DRAIN,
    ST_ACTION,
    ST_COW_REPLACE,
    ST_COW_ALLOC,
    ST_COW_ANSWER,
    ST_INS_LEAF,
    ST_INS_FIT,
    ST_SPLIT_GO,
    ST_SPLIT_ANSWER,
    ST_SPLIT_FORM,
    ST_SPLIT_CPL,
    ST_SPLIT_LIFT,
    ST_SPLIT_LINK,
    ST_SIB_START,
    ST_SIB_DRAIN,
    ST_SIB_PROBE,
    ST_SIB_WAIT,
    ST_SIB_CHECK,
    ST_SIB_REPLACE,
    ST_SIB_ALLOC,
    ST_SIB_ANSWER,
    ST_SIB_ROTATE,
    ST_SIB_CPL,
    ST_SIB_LIFT,
    ST_SIB_LINK,
    ST_TRI_START,
    ST_TRI_ANSWER,
    ST_TRI_ALLOC,
    ST_TRI_COPY,
    ST_TRI_FORM,
    ST_TRI_CPL,
    ST_TRI_LIFT,
    ST_TRI_LINK,
    ST_TRI_PUSH,
    ST_UF_CHECK,
    ST_UF_JOIN,
    ST_UF_JOIN_CPL,
    ST_UF_JOIN_LINK,
    ST_UF_FLUSH,
    ST_SLOT_SEL,
    ST_SLOT_CMP,
    ST_SLOT_APPLY,
    ST_COVER_FIX,
    ST_REMOVE,
    ST_PASS_END,
    ST_NEXT_PASS,
    ST_FLUSH,
    ST_DONE,
    ST_FAIL
  } state_e;

  state_e state_q;
  state_e cow_return_q;

  // op and pass
  route_op_t op_q;
  logic [KEY_W-1:0] last_q;
  logic [1:0] pass_q;
  pass_kind_e pass_kind;
  logic [KEY_W-1:0] pass_key;
  logic second_slot_pass;

  // path cache, one node per bank level
  logic [LEVELS-1:0] c_valid_q;
  logic [LEVELS-1:0] c_dirty_q;
  logic [LEVELS-1:0] c_fresh_q;
  logic [LEVELS-1:0][PTR_W-1:0] c_addr_q;
  wide_node_t [LEVELS-1:0] c_node_q;
  logic [LEVELS-1:0][SPAN_W-1:0] c_lo_q;
  logic [LEVELS-1:0][SPAN_W-1:0] c_hi_q;
  span_cpl_t [LEVELS-1:0] c_cpl_q;
  logic [LEVELS-1:0][SLOT_IDX_W-1:0] c_idx_q;
  logic [VRF_W-1:0] tag_vrf_q;
  logic tag_family_q;

  // walk
  logic [LEVEL_W-1:0] deepest_q;
  logic deepest_none_q;
  logic [LEVEL_W-1:0] walk_q;
  logic [WIDE_KEYS-1:0] le_q;
  logic [WIDE_KEYS-1:0] eq_q;
  logic lo_eq_q;
  logic present_q;
  wide_node_t walk_node_q;

  // probe returns
  logic [LEVELS-1:0] ret_valid_q;
  logic [LEVELS-1:0][PTR_W-1:0] ret_addr_q;
  node_t [LEVELS-1:0] ret_word_q;
  logic ret_bad_q;
  logic drain_phase_q;

  // copy on write
  logic [LEVELS-1:0] cow_need_q;

  // split
  wide_node_t over_q;
  logic [SLOT_IDX_W-1:0] over_idx_q;
  logic [LEVEL_W-1:0] split_level_q;
  logic split_first_q;
  logic [PTR_W-1:0] left_addr_q;
  logic [PTR_W-1:0] right_addr_q;
  wide_node_t left_q;
  wide_node_t right_q;
  logic [KEY_W-1:0] sep_q;
  span_cpl_t left_cpl_q;
  span_cpl_t right_cpl_q;
  route_t lift_left_q;
  route_t lift_right_q;
  logic go_right_q;
  logic [SLOT_IDX_W-1:0] half_idx_q;

  // shift into a sibling
  logic sib_right_q;
  logic sib_drained_q;
  logic sib_underflow_q;
  logic uf_touched_q;
  logic removed_q;
  logic replace_abandon_q;
  logic [SLOT_IDX_W-1:0] sib_amount_q;
  logic [SLOT_IDX_W-1:0] sib_idx_q;
  logic [PTR_W-1:0] sib_expect_q;
  logic [PTR_W-1:0] sib_addr_q;
  logic [KEY_W-1:0] sib_key_q;
  logic [SPAN_W-1:0] sib_lo_q;
  logic [SPAN_W-1:0] sib_hi_q;
  wide_node_t sib_q;
  wide_node_t donor_q;
  wide_node_t receiver_q;
  logic [KEY_W-1:0] moved_key_q;
  logic [SPAN_W-1:0] donor_lo_q;
  logic [SPAN_W-1:0] donor_hi_q;
  logic [SPAN_W-1:0] receiver_lo_q;
  logic [SPAN_W-1:0] receiver_hi_q;
  span_cpl_t donor_cpl_q;
  span_cpl_t receiver_cpl_q;
  route_t lift_donor_q;
  route_t lift_receiver_q;

  // two full siblings into three
  wide_node_t [2:0] tri_node_q;
  logic [2:0][PTR_W-1:0] tri_addr_q;
  logic [2:0][SPAN_W-1:0] tri_lo_q;
  logic [2:0][SPAN_W-1:0] tri_hi_q;
  span_cpl_t [2:0] tri_cpl_q;
  route_t [2:0] tri_lift_q;
  logic [KEY_W-1:0] tri_sep_first_q;
  logic [KEY_W-1:0] tri_sep_second_q;
  logic [1:0] tri_path_q;
  logic [SLOT_IDX_W-1:0] tri_path_idx_q;
  logic [1:0] tri_out_first_q;
  logic [1:0] tri_out_second_q;

  // slot pass
  logic [WIDE_KEYS-1:0] ge_low_q;
  logic [WIDE_KEYS-1:0] le_high_q;
  logic span_ge_low_q;
  logic span_le_high_q;
  logic [LEVELS-1:0] allow_cover_q;
  logic need_up_q;

  fail_reason_e fail_q;
  probe_t probe_q;
  logic [LEVELS-1:0] alloc_q;
  logic [LEVELS-1:0] replace_q;
  logic [LEVELS-1:0][PTR_W-1:0] replace_index_q;
  logic op_done_q;
  fail_reason_e op_fail_q;
  logic root_touched_q;

  // write queues
  logic [LEVELS-1:0] wq_push;
  logic [LEVELS-1:0][PTR_W-1:0] wq_push_addr;
  node_t [LEVELS-1:0] wq_push_word;
  logic [LEVELS-1:0] wq_full;
  logic [LEVELS-1:0] wq_empty;
  logic [LEVELS-1:0] wq_hit;
  node_t [LEVELS-1:0] wq_word;

  // batch-new node maps
  logic [LEVELS-1:0] ret_fresh;
  logic [LEVELS-1:0] write_fresh;
  logic [LEVELS-1:0] replace_fresh;

  logic family;
  logic [HEIGHT_W-1:0] height;
  logic [LEVEL_W-1:0] leaf_level;
  logic [LEVEL_W-1:0] top_pool_level;
  logic [PTR_W-1:0] root_addr;
  logic [KEY_W-1:0] slot_low;
  logic [KEY_W-1:0] slot_high;

  assign family = op_q.family;
  assign height = c_node_q[0].height;
  assign leaf_level = (height == '0) ? '0 : LEAF_LEVEL;
  assign top_pool_level = LEVEL_W'(LEVELS) - LEVEL_W'(height);
  assign root_addr = PTR_W'({shadow_epoch, tag_vrf_q[VRF_IDX_W-1:0], tag_family_q});
  assign slot_low = op_q.low;
  assign slot_high = op_q.high;

  function automatic logic level_real(input logic [LEVEL_W-1:0] j, input logic [HEIGHT_W-1:0] h);
    return (j == '0) || ((h != '0) && (int'(j) >= LEVELS - int'(h)));
  endfunction

  function automatic logic [LEVEL_W-1:0] parent_level(input logic [LEVEL_W-1:0] j,
                                                      input logic [HEIGHT_W-1:0] h);
    return (int'(j) == LEVELS - int'(h)) ? '0 : j - 1'b1;
  endfunction

  // pass schedule
  always_comb begin
    pass_kind = PASS_SLOT;
    pass_key = op_q.low;
    second_slot_pass = 1'b0;
    if (!op_q.remove) begin
      case (pass_q)
        2'd0: begin
          pass_kind = PASS_INSERT;
          pass_key = op_q.low;
        end
        2'd1: begin
          pass_kind = PASS_INSERT;
          pass_key = op_q.high;
        end
        2'd2: begin
          pass_kind = PASS_SLOT;
          pass_key = op_q.low;
        end
        default: begin
          pass_kind = PASS_SLOT;
          pass_key = last_q;
          second_slot_pass = 1'b1;
        end
      endcase
    end else begin
      case (pass_q)
        2'd0: begin
          pass_kind = PASS_SLOT;
          pass_key = op_q.low;
        end
        2'd1: begin
          pass_kind = PASS_SLOT;
          pass_key = last_q;
          second_slot_pass = 1'b1;
        end
        2'd2: begin
          pass_kind = PASS_REMOVE;
          pass_key = op_q.low;
        end
        default: begin
          pass_kind = PASS_REMOVE;
          pass_key = op_q.high;
        end
      endcase
    end
  end

  // deepest cached node whose span holds the pass key
  logic locate_none;
  logic [LEVEL_W-1:0] locate_level;
  always_comb begin
    locate_none = !c_valid_q[0] || (tag_vrf_q != op_q.vrf) || (tag_family_q != op_q.family);
    locate_level = '0;
    for (int j = 1; j < LEVELS; j++) begin
      if (level_real(LEVEL_W'(j), height) && c_valid_q[j] && (c_lo_q[j] <= {1'b0, pass_key})
          && (c_hi_q[j] > {1'b0, pass_key}))
        locate_level = LEVEL_W'(j);
    end
  end

  // cache levels to evict or flush
  logic [LEVELS-1:0] evict_mask;
  logic [LEVELS-1:0] push_mask;
  logic push_ready;
  always_comb begin
    evict_mask = '0;
    for (int j = 0; j < LEVELS; j++) begin
      if (deepest_none_q || (j > int'(deepest_q))) evict_mask[j] = 1'b1;
    end
    push_mask = '0;
    case (state_q)
      ST_EVICT: push_mask = evict_mask & c_valid_q & c_dirty_q;
      ST_FLUSH: push_mask = c_valid_q & c_dirty_q;
      ST_DRAIN, ST_SIB_DRAIN: push_mask = drain_phase_q ? '0 : (c_valid_q & c_dirty_q);
      ST_UF_FLUSH: push_mask = uf_touched_q ? (c_valid_q & c_dirty_q) : '0;
      default: push_mask = '0;
    endcase
    push_ready = (push_mask & wq_full) == '0;
  end

  // queue pushes: cached nodes, or the half of a split that leaves the path
  logic [LEVEL_W-1:0] half_level;
  logic link_push;
  logic sib_push;
  logic sib_moved;
  assign half_level = (split_level_q == '0) ? top_pool_level - 1'b1 : split_level_q;
  assign link_push = (state_q == ST_SPLIT_LINK) && !wq_full[half_level];
  assign sib_push = (state_q == ST_SIB_LINK) && !wq_full[split_level_q];

  logic tri_push;
  logic [1:0] tri_out;
  assign tri_push = ((state_q == ST_TRI_LINK) || (state_q == ST_TRI_PUSH)) && !wq_full[split_level_q];
  assign tri_out = (state_q == ST_TRI_LINK) ? tri_out_first_q : tri_out_second_q;
  assign sib_moved = sib_right_q ? (over_idx_q > over_q.count - sib_amount_q) : (over_idx_q < sib_amount_q);

  always_comb begin
    for (int j = 0; j < LEVELS; j++) begin
      wq_push[j] = push_ready && push_mask[j];
      wq_push_addr[j] = (j == 0) ? root_addr : c_addr_q[j];
      wq_push_word[j] = pack_node(c_node_q[j], tag_family_q);
      if (link_push && (int'(half_level) == j)) begin
        wq_push[j] = 1'b1;
        wq_push_addr[j] = go_right_q ? left_addr_q : right_addr_q;
        wq_push_word[j] = pack_node(go_right_q ? left_q : right_q, family);
      end
      if (tri_push && (int'(split_level_q) == j)) begin
        wq_push[j] = 1'b1;
        wq_push_addr[j] = tri_addr_q[tri_out];
        wq_push_word[j] = pack_node(tri_node_q[tri_out], family);
      end
      if (sib_push && (int'(split_level_q) == j)) begin
        wq_push[j] = 1'b1;
        if (sib_underflow_q) begin
          wq_push_addr[j] = sib_addr_q;
          wq_push_word[j] = pack_node(donor_q, family);
        end else begin
          wq_push_addr[j] = sib_moved ? c_addr_q[j] : sib_addr_q;
          wq_push_word[j] = pack_node(sib_moved ? donor_q : receiver_q, family);
        end
      end
    end
  end

  for (genvar j = 0; j < LEVELS; j++) begin : g_queue
    bf_build_tree_wq_level #(
      .DEPTH(4)
    ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .push(wq_push[j]),
      .push_addr(wq_push_addr[j]),
      .push_word(wq_push_word[j]),
      .full(wq_full[j]),
      .empty(wq_empty[j]),
      .write(write[j]),
      .write_done(write_done[j]),
      .find_addr(probe_return[j].addr),
      .find_hit(wq_hit[j]),
      .find_word(wq_word[j])
    );
  end

  // nodes allocated in this batch are written in place
  assign ret_fresh[0] = 1'b0;
  assign write_fresh[0] = 1'b0;
  assign replace_fresh[0] = 1'b0;
  for (genvar j = 1; j < LEVELS; j++) begin : g_map
    localparam int NODES = level_nodes(j);
    localparam int INDEX_W = level_addr_w(j);
    logic [NODES-1:0] fresh_map_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fresh_map_q <= '0;
      end else if (batch_begin) begin
        fresh_map_q <= '0;
      end else if (alloc_valid[j] && alloc_ok[j]) begin
        fresh_map_q[alloc_index[j][INDEX_W-1:0]] <= 1'b1;
      end
    end
    assign ret_fresh[j] = fresh_map_q[ret_addr_q[j][INDEX_W-1:0]];
    assign write_fresh[j] = fresh_map_q[write[j].addr[INDEX_W-1:0]];
    assign replace_fresh[j] = fresh_map_q[replace_index_q[j][INDEX_W-1:0]];
  end

  // probe completion
  logic probe_complete;
  logic probe_bad;
  always_comb begin
    probe_complete = probe_return[LEVELS-1].valid
        || (probe_return[0].valid && (probe_return[0].word.header.height == '0));
    probe_bad = 1'b0;
    for (int j = 0; j < LEVELS; j++) probe_bad |= probe_return[j].valid && probe_return[j].uncorrectable;
  end

  // walk helpers
  logic [LEVEL_W-1:0] walk_parent;
  logic [PTR_W-1:0] walk_expect;
  logic walk_next_none;
  logic [LEVEL_W-1:0] walk_next;
  logic [SLOT_IDX_W-1:0] walk_idx;
  logic [HEIGHT_W-1:0] walk_height;
  always_comb begin
    walk_parent = parent_level(walk_q, height);
    walk_expect = c_node_q[walk_parent].child[c_idx_q[walk_parent]];
    walk_idx = ones_count(le_q);
    walk_height = height;
    walk_next_none = (walk_q == LEAF_LEVEL) || ((walk_q == '0) && (walk_height == '0));
    walk_next = (walk_q == '0) ? LEVEL_W'(LEVELS) - LEVEL_W'(walk_height) : walk_q + 1'b1;
  end

  // copy-on-write levels
  logic [LEVELS-1:0] cow_need;
  logic [LEVEL_W-1:0] cow_deepest;
  logic cow_force;
  always_comb begin
    cow_force = (state_q == ST_ACTION);
    cow_deepest = '0;
    for (int j = 1; j < LEVELS; j++) begin
      if (level_real(LEVEL_W'(j), height) && c_valid_q[j] && c_dirty_q[j] && !c_fresh_q[j])
        cow_deepest = LEVEL_W'(j);
    end
    if (cow_force) cow_deepest = leaf_level;
    cow_need = '0;
    for (int j = 1; j < LEVELS; j++) begin
      if (level_real(LEVEL_W'(j), height) && c_valid_q[j] && !c_fresh_q[j] && (j <= int'(cow_deepest)))
        cow_need[j] = 1'b1;
    end
  end

  logic cow_answered;
  logic cow_refused;
  always_comb begin
    cow_answered = ((alloc_valid & cow_need_q) == cow_need_q);
    cow_refused = |(cow_need_q & alloc_valid & ~alloc_ok);
  end

  // slot rule on one path node
  wide_node_t slot_node;
  logic slot_changed;
  logic slot_allow_cover;
  logic slot_need_up;
  always_comb begin
    logic [WIDE_SLOTS-1:0] covered;
    logic allow;
    wide_node_t n;
    span_cpl_t c;
    n = c_node_q[walk_q];
    c = c_cpl_q[walk_q];
    slot_node = n;
    slot_changed = 1'b0;
    slot_need_up = 1'b0;
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      logic lo_ok;
      logic hi_ok;
      lo_ok = (i == 0) ? span_ge_low_q : ge_low_q[i-1];
      hi_ok = (i == int'(n.count)) ? span_le_high_q : ((i < WIDE_KEYS) ? le_high_q[i] : 1'b0);
      covered[i] = (i <= int'(n.count)) && lo_ok && hi_ok;
    end
    allow = !covers_span(op_q.result.length, c);
    slot_allow_cover = !covers_span(op_q.cover_result.length, c);
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      if (!op_q.remove) begin
        if (covered[i] && allow && (!n.result[i].valid || (n.result[i].length <= op_q.result.length))
            && (n.result[i] != op_q.result)) begin
          slot_node.result[i] = op_q.result;
          slot_changed = 1'b1;
        end
      end else begin
        if (covered[i] && n.result[i].valid && (n.result[i].length == op_q.result.length)) begin
          slot_changed = 1'b1;
          if (op_q.cover_result.valid && slot_allow_cover) begin
            slot_node.result[i] = op_q.cover_result;
          end else begin
            slot_node.result[i] = '0;
            if (op_q.cover_result.valid) slot_need_up = 1'b1;
          end
        end
      end
    end
  end

  // nearest ancestor that may hold the cover
  logic [LEVEL_W-1:0] cover_level;
  route_t cover_old;
  always_comb begin
    cover_level = '0;
    for (int j = 1; j < LEVELS; j++) begin
      if (level_real(LEVEL_W'(j), height) && allow_cover_q[j]) cover_level = LEVEL_W'(j);
    end
    cover_old = c_node_q[cover_level].result[c_idx_q[cover_level]];
  end

  // endpoint removal in the leaf
  logic remove_ok;
  logic [SLOT_IDX_W-1:0] remove_key_idx;
  always_comb begin
    route_t left_result;
    route_t right_result;
    remove_key_idx = walk_idx - 1'b1;
    left_result = c_node_q[leaf_level].result[remove_key_idx];
    right_result = c_node_q[leaf_level].result[walk_idx];
    remove_ok = (|eq_q) && (walk_idx != '0) && (left_result == right_result)
        && (!left_result.valid || !block_start(pass_key, left_result.length, family));
  end

  // split parent word
  wide_node_t link_parent;
  logic [LEVEL_W-1:0] link_parent_level;
  always_comb begin
    logic [SLOT_IDX_W-1:0] idx;
    route_t old;
    link_parent_level = parent_level(split_level_q, height);
    idx = c_idx_q[link_parent_level];
    old = c_node_q[link_parent_level].result[idx];
    link_parent = insert_key(c_node_q[link_parent_level], idx, sep_q);
    link_parent.child[idx] = left_addr_q;
    link_parent.child[idx+1] = right_addr_q;
    link_parent.result[idx] = longer(old, lift_left_q);
    link_parent.result[idx+1] = longer(old, lift_right_q);
  end

  // rotation through the parent separator
  wide_node_t shift_donor;
  wide_node_t shift_receiver;
  logic [KEY_W-1:0] shift_moved_key;
  route_t path_span_result;
  route_t sib_span_result;
  assign path_span_result = c_node_q[link_parent_level].result[c_idx_q[link_parent_level]];
  assign sib_span_result = c_node_q[link_parent_level].result[sib_idx_q];

  // an underfull node takes entries from its sibling, so the sibling is the donor
  bf_build_tree_rotate u_shift (
    .over(sib_underflow_q ? sib_q : over_q),
    .sibling(sib_underflow_q ? c_node_q[split_level_q] : sib_q),
    .to_right(sib_underflow_q ? !sib_right_q : sib_right_q),
    .amount(sib_amount_q),
    .separator(sep_q),
    .donor_span_result(sib_underflow_q ? sib_span_result : path_span_result),
    .sibling_span_result(sib_underflow_q ? path_span_result : sib_span_result),
    .donor(shift_donor),
    .receiver(shift_receiver),
    .moved_key(shift_moved_key)
  );

  // three nodes from a full node, its full sibling and their separator
  wide_node_t tri_first;
  wide_node_t tri_second;
  wide_node_t tri_third;
  logic [KEY_W-1:0] tri_sep_first;
  logic [KEY_W-1:0] tri_sep_second;
  bf_build_tree_tri u_tri (
    .left(sib_right_q ? over_q : sib_q),
    .right(sib_right_q ? sib_q : over_q),
    .separator(sep_q),
    .left_span_result(sib_right_q ? path_span_result : sib_span_result),
    .right_span_result(sib_right_q ? sib_span_result : path_span_result),
    .first(tri_first),
    .second(tri_second),
    .third(tri_third),
    .first_separator(tri_sep_first),
    .second_separator(tri_sep_second)
  );

  // position of the pass key among the three
  logic [SLOT_IDX_W:0] tri_index;
  logic [SLOT_IDX_W-1:0] tri_part;
  assign tri_index = sib_right_q ? {1'b0, over_idx_q} : {1'b0, sib_q.count} + 1'b1 + {1'b0, over_idx_q};
  assign tri_part = tri_first.count;

  // join of an underfull node with its sibling
  wide_node_t join_merged;
  route_t join_span_result;
  bf_build_tree_merge u_join (
    .left(sib_right_q ? c_node_q[split_level_q] : sib_q),
    .right(sib_right_q ? sib_q : c_node_q[split_level_q]),
    .separator(sep_q),
    .left_span_result(sib_right_q ? path_span_result : sib_span_result),
    .right_span_result(sib_right_q ? sib_span_result : path_span_result),
    .merged_cpl(donor_cpl_q),
    .merged(join_merged),
    .merged_span_result(join_span_result)
  );

  logic [SLOT_IDX_W-1:0] join_slot;
  assign join_slot = sib_right_q ? c_idx_q[link_parent_level] : sib_idx_q;

  // a separator that comes down into a leaf goes when both its sides hold the same prefix
  logic [SLOT_IDX_W-1:0] join_key_idx;
  logic join_trim;
  wide_node_t join_node;
  always_comb begin
    route_t join_left_result;
    route_t join_right_result;
    join_key_idx = sib_right_q ? c_node_q[split_level_q].count : sib_q.count;
    join_left_result = join_merged.result[join_key_idx];
    join_right_result = join_merged.result[join_key_idx+1'b1];
    join_trim = (split_level_q == leaf_level) && (join_left_result == join_right_result)
        && (!join_left_result.valid || !block_start(sep_q, join_left_result.length, family));
    join_node = join_trim ? remove_key(join_merged, join_key_idx) : join_merged;
  end

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      cow_return_q <= ST_IDLE;
      pass_q <= '0;
      c_valid_q <= '0;
      c_dirty_q <= '0;
      c_fresh_q <= '0;
      deepest_q <= '0;
      deepest_none_q <= 1'b1;
      walk_q <= '0;
      present_q <= 1'b0;
      ret_valid_q <= '0;
      ret_bad_q <= 1'b0;
      drain_phase_q <= 1'b0;
      cow_need_q <= '0;
      split_first_q <= 1'b0;
      sib_underflow_q <= 1'b0;
      uf_touched_q <= 1'b0;
      removed_q <= 1'b0;
      replace_abandon_q <= 1'b0;
      need_up_q <= 1'b0;
      allow_cover_q <= '0;
      fail_q <= FAIL_NONE;
      probe_q <= '0;
      alloc_q <= '0;
      replace_q <= '0;
      op_done_q <= 1'b0;
      op_fail_q <= FAIL_NONE;
      root_touched_q <= 1'b0;
      tag_vrf_q <= '0;
      tag_family_q <= 1'b0;
    end else begin
      alloc_q <= '0;
      replace_q <= '0;
      replace_abandon_q <= 1'b0;
      op_done_q <= 1'b0;
      root_touched_q <= 1'b0;

      if (push_ready && push_mask[0]) root_touched_q <= 1'b1;

      case (state_q)
        ST_IDLE: begin
          if (batch_begin) begin
            c_valid_q <= '0;
            c_dirty_q <= '0;
          end else if (op_valid) begin
            pass_q <= '0;
            state_q <= ST_PASS;
          end
        end

        ST_PASS: begin
          present_q <= 1'b0;
          ret_valid_q <= '0;
          ret_bad_q <= 1'b0;
          deepest_none_q <= locate_none;
          deepest_q <= locate_level;
          if (((pass_kind != PASS_SLOT) && (pass_key == '0))
              || (second_slot_pass && !locate_none && (locate_level == leaf_level))) begin
            state_q <= ST_NEXT_PASS;
          end else if (!locate_none && (locate_level == leaf_level)) begin
            walk_q <= locate_level;
            state_q <= ST_WALK_SEL;
          end else begin
            state_q <= ST_EVICT;
          end
        end

        ST_EVICT: begin
          if (push_ready) begin
            c_valid_q <= c_valid_q & ~evict_mask;
            c_dirty_q <= c_dirty_q & ~evict_mask;
            probe_q.valid <= 1'b1;
            probe_q.epoch <= shadow_epoch;
            probe_q.vrf <= op_q.vrf;
            probe_q.family <= op_q.family;
            probe_q.key <= pass_key;
            ret_valid_q <= '0;
            state_q <= ST_PROBE;
          end
        end

        ST_PROBE: begin
          if (probe_taken) begin
            probe_q.valid <= 1'b0;
            state_q <= ST_PROBE_WAIT;
          end
        end

        ST_PROBE_WAIT: begin
          if (probe_bad) ret_bad_q <= 1'b1;
          for (int j = 0; j < LEVELS; j++) begin
            if (probe_return[j].valid) ret_valid_q[j] <= 1'b1;
          end
          if (probe_complete) begin
            if (ret_bad_q || probe_bad) begin
              fail_q <= FAIL_UNCORRECTABLE;
              state_q <= ST_FAIL;
            end else if (deepest_none_q) begin
              walk_q <= '0;
              state_q <= ST_WALK_LOAD;
            end else begin
              walk_q <= deepest_q;
              state_q <= ST_WALK_SEL;
            end
          end
        end

        ST_WALK_LOAD: begin
          if (!ret_valid_q[walk_q] || ((walk_q != '0) && (ret_addr_q[walk_q] != walk_expect))) begin
            drain_phase_q <= 1'b0;
            c_valid_q <= c_valid_q & ~evict_mask;
            state_q <= ST_DRAIN;
          end else begin
            c_valid_q[walk_q] <= 1'b1;
            c_dirty_q[walk_q] <= 1'b0;
            c_fresh_q[walk_q] <= ret_fresh[walk_q];
            c_addr_q[walk_q] <= ret_addr_q[walk_q];
            c_node_q[walk_q] <= unpack_node(ret_word_q[walk_q], family);
            walk_node_q <= unpack_node(ret_word_q[walk_q], family);
            if (walk_q == '0) begin
              c_node_q[0].leaf <= (ret_word_q[0].header.height == '0);
              walk_node_q.leaf <= (ret_word_q[0].header.height == '0);
              tag_vrf_q <= op_q.vrf;
              tag_family_q <= op_q.family;
              c_lo_q[0] <= '0;
              c_hi_q[0] <= {1'b1, {KEY_W{1'b0}}};
            end else begin
              c_lo_q[walk_q] <= (c_idx_q[walk_parent] == '0) ? c_lo_q[walk_parent]
                  : {1'b0, c_node_q[walk_parent].key[c_idx_q[walk_parent]-1'b1]};
              c_hi_q[walk_q] <= (c_idx_q[walk_parent] == c_node_q[walk_parent].count) ? c_hi_q[walk_parent]
                  : {1'b0, c_node_q[walk_parent].key[c_idx_q[walk_parent]]};
            end
            state_q <= ST_WALK_CMP;
          end
        end

        // the level's word is registered before its compares
        ST_WALK_SEL: begin
          walk_node_q <= c_node_q[walk_q];
          state_q <= ST_WALK_CMP;
        end

        ST_WALK_CMP: begin
          le_q <= keys_le(walk_node_q, pass_key);
          eq_q <= keys_eq(walk_node_q, pass_key);
          lo_eq_q <= (c_lo_q[walk_q] == {1'b0, pass_key});
          c_cpl_q[walk_q] <= span_cpl(c_lo_q[walk_q], c_hi_q[walk_q], family);
          state_q <= ST_WALK_IDX;
        end

        ST_WALK_IDX: begin
          c_idx_q[walk_q] <= walk_idx;
          if ((|eq_q) || lo_eq_q) present_q <= 1'b1;
          if (walk_next_none) begin
            state_q <= ST_ACTION;
          end else begin
            walk_q <= walk_next;
            state_q <= ST_WALK_LOAD;
          end
        end

        // a probe walked a path that pending writes have changed: land every write, then probe again
        ST_DRAIN: begin
          if (!drain_phase_q) begin
            if (push_ready) begin
              c_dirty_q <= '0;
              drain_phase_q <= 1'b1;
            end
          end else if (&wq_empty) begin
            probe_q.valid <= 1'b1;
            ret_valid_q <= '0;
            state_q <= ST_PROBE;
          end
        end

        ST_ACTION: begin
          case (pass_kind)
            PASS_INSERT: begin
              if (present_q) begin
                state_q <= ST_NEXT_PASS;
              end else begin
                cow_return_q <= ST_INS_LEAF;
                state_q <= ST_COW_REPLACE;
                cow_need_q <= cow_need;
              end
            end
            PASS_SLOT: begin
              walk_q <= '0;
              need_up_q <= 1'b0;
              allow_cover_q <= '0;
              state_q <= ST_SLOT_SEL;
            end
            default: state_q <= ST_REMOVE;
          endcase
        end

        ST_COW_REPLACE: begin
          if (cow_need_q == '0) begin
            state_q <= cow_return_q;
          end else begin
            replace_q <= cow_need_q;
            for (int j = 0; j < LEVELS; j++) replace_index_q[j] <= c_addr_q[j];
            state_q <= ST_COW_ALLOC;
          end
        end

        ST_COW_ALLOC: begin
          alloc_q <= cow_need_q;
          state_q <= ST_COW_ANSWER;
        end

        ST_COW_ANSWER: begin
          if (cow_answered) begin
            if (cow_refused) begin
              fail_q <= FAIL_POOL;
              state_q <= ST_FAIL;
            end else begin
              for (int j = 1; j < LEVELS; j++) begin
                if (cow_need_q[j]) begin
                  c_addr_q[j] <= alloc_index[j];
                  c_fresh_q[j] <= 1'b1;
                  c_dirty_q[j] <= 1'b1;
                  c_dirty_q[parent_level(LEVEL_W'(j), height)] <= 1'b1;
                  c_node_q[parent_level(LEVEL_W'(j), height)].child[c_idx_q[parent_level(LEVEL_W'(j), height)]]
                      <= alloc_index[j];
                end
              end
              state_q <= cow_return_q;
            end
          end
        end

        ST_INS_LEAF: begin
          over_q <= insert_key(c_node_q[leaf_level], c_idx_q[leaf_level], pass_key);
          over_idx_q <= c_idx_q[leaf_level] + 1'b1;
          split_level_q <= leaf_level;
          state_q <= ST_INS_FIT;
        end

        ST_INS_FIT: begin
          if (int'(over_q.count) <= max_keys(family)) begin
            c_node_q[split_level_q] <= over_q;
            c_idx_q[split_level_q] <= over_idx_q;
            c_dirty_q[split_level_q] <= 1'b1;
            state_q <= ST_NEXT_PASS;
          end else if ((split_level_q == '0) && (int'(height) == MAX_HEIGHT)) begin
            fail_q <= FAIL_HEIGHT;
            state_q <= ST_FAIL;
          end else if (split_level_q == '0) begin
            state_q <= ST_SPLIT_GO;
          end else begin
            sib_underflow_q <= 1'b0;
            state_q <= ST_SIB_START;
          end
        end

        ST_TRI_START: begin
          alloc_q[split_level_q] <= 1'b1;
          state_q <= ST_TRI_ANSWER;
        end

        ST_TRI_ANSWER: begin
          if (alloc_valid[split_level_q]) begin
            if (!alloc_ok[split_level_q]) begin
              fail_q <= FAIL_POOL;
              state_q <= ST_FAIL;
            end else begin
              tri_addr_q[2] <= alloc_index[split_level_q];
              if (ret_fresh[split_level_q]) begin
                state_q <= ST_TRI_FORM;
              end else begin
                replace_q[split_level_q] <= 1'b1;
                replace_index_q[split_level_q] <= sib_addr_q;
                state_q <= ST_TRI_ALLOC;
              end
            end
          end
        end

        ST_TRI_ALLOC: begin
          alloc_q[split_level_q] <= 1'b1;
          state_q <= ST_TRI_COPY;
        end

        ST_TRI_COPY: begin
          if (alloc_valid[split_level_q]) begin
            if (!alloc_ok[split_level_q]) begin
              fail_q <= FAIL_POOL;
              state_q <= ST_FAIL;
            end else begin
              sib_addr_q <= alloc_index[split_level_q];
              state_q <= ST_TRI_FORM;
            end
          end
        end

        ST_TRI_FORM: begin
          tri_node_q[0] <= tri_first;
          tri_node_q[1] <= tri_second;
          tri_node_q[2] <= tri_third;
          tri_addr_q[0] <= sib_right_q ? c_addr_q[split_level_q] : sib_addr_q;
          tri_addr_q[1] <= sib_right_q ? sib_addr_q : c_addr_q[split_level_q];
          tri_sep_first_q <= tri_sep_first;
          tri_sep_second_q <= tri_sep_second;
          tri_lo_q[0] <= sib_right_q ? c_lo_q[split_level_q] : sib_lo_q;
          tri_hi_q[0] <= {1'b0, tri_sep_first};
          tri_lo_q[1] <= {1'b0, tri_sep_first};
          tri_hi_q[1] <= {1'b0, tri_sep_second};
          tri_lo_q[2] <= {1'b0, tri_sep_second};
          tri_hi_q[2] <= sib_right_q ? sib_hi_q : c_hi_q[split_level_q];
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
          state_q <= ST_TRI_CPL;
        end

        ST_TRI_CPL: begin
          for (int i = 0; i < 3; i++) tri_cpl_q[i] <= span_cpl(tri_lo_q[i], tri_hi_q[i], family);
          state_q <= ST_TRI_LIFT;
        end

        ST_TRI_LIFT: begin
          for (int i = 0; i < 3; i++) begin
            route_t lifted;
            tri_node_q[i] <= lift_clear(tri_node_q[i], tri_cpl_q[i], lifted);
            tri_lift_q[i] <= lifted;
          end
          state_q <= ST_TRI_LINK;
        end

        // the node on the path stays cached, the other two go to the write queue one per cycle
        ST_TRI_LINK: begin
          if (tri_push) begin
            wide_node_t parent;
            logic [SLOT_IDX_W-1:0] first_slot;
            first_slot = join_slot;
            parent = insert_key(c_node_q[link_parent_level], first_slot + 1'b1, tri_sep_second_q);
            parent.key[first_slot] = tri_sep_first_q;
            for (int i = 0; i < 3; i++) begin
              parent.child[first_slot+SLOT_IDX_W'(i)] = tri_addr_q[i];
              parent.result[first_slot+SLOT_IDX_W'(i)] = tri_lift_q[i];
            end
            over_q <= parent;
            over_idx_q <= first_slot + SLOT_IDX_W'(tri_path_q);
            c_valid_q[split_level_q] <= 1'b1;
            c_dirty_q[split_level_q] <= 1'b1;
            c_fresh_q[split_level_q] <= 1'b1;
            c_node_q[split_level_q] <= tri_node_q[tri_path_q];
            c_addr_q[split_level_q] <= tri_addr_q[tri_path_q];
            c_lo_q[split_level_q] <= tri_lo_q[tri_path_q];
            c_hi_q[split_level_q] <= tri_hi_q[tri_path_q];
            c_cpl_q[split_level_q] <= tri_cpl_q[tri_path_q];
            c_idx_q[split_level_q] <= tri_path_idx_q;
            state_q <= ST_TRI_PUSH;
          end
        end

        ST_TRI_PUSH: begin
          if (tri_push) begin
            split_level_q <= link_parent_level;
            state_q <= ST_INS_FIT;
          end
        end

        // an underfull node joins its sibling or takes entries from it
        ST_UF_CHECK: begin
          if ((split_level_q == '0) || (int'(c_node_q[split_level_q].count) >= max_keys(family) / 2)) begin
            state_q <= ST_UF_FLUSH;
          end else begin
            sib_underflow_q <= 1'b1;
            state_q <= ST_SIB_START;
          end
        end

        ST_UF_JOIN: begin
          if (sib_right_q) begin
            donor_lo_q <= c_lo_q[split_level_q];
            donor_hi_q <= sib_hi_q;
          end else begin
            donor_lo_q <= sib_lo_q;
            donor_hi_q <= c_hi_q[split_level_q];
          end
          state_q <= ST_UF_JOIN_CPL;
        end

        ST_UF_JOIN_CPL: begin
          donor_cpl_q <= span_cpl(donor_lo_q, donor_hi_q, family);
          state_q <= ST_UF_JOIN_LINK;
        end

        // the sibling leaves the tree and is reported for freeing
        ST_UF_JOIN_LINK: begin
          wide_node_t parent;
          parent = remove_key(c_node_q[link_parent_level], join_slot);
          parent.child[join_slot] = c_addr_q[split_level_q];
          parent.result[join_slot] = join_span_result;
          c_node_q[link_parent_level] <= parent;
          c_idx_q[link_parent_level] <= join_slot;
          c_dirty_q[link_parent_level] <= 1'b1;
          c_node_q[split_level_q] <= join_node;
          c_lo_q[split_level_q] <= donor_lo_q;
          c_hi_q[split_level_q] <= donor_hi_q;
          c_cpl_q[split_level_q] <= donor_cpl_q;
          c_dirty_q[split_level_q] <= 1'b1;
          replace_q[split_level_q] <= 1'b1;
          replace_index_q[split_level_q] <= sib_addr_q;
          replace_abandon_q <= 1'b1;
          uf_touched_q <= 1'b1;
          split_level_q <= link_parent_level;
          state_q <= ST_UF_CHECK;
        end

        // spans below a rebalanced node may have moved, so the path is read again
        ST_UF_FLUSH: begin
          if (push_ready) begin
            if (uf_touched_q) begin
              c_dirty_q <= '0;
              c_valid_q <= {{(LEVELS - 1) {1'b0}}, c_valid_q[0]};
            end
            state_q <= ST_NEXT_PASS;
          end
        end

        ST_SPLIT_GO: begin
          split_first_q <= (split_level_q == '0);
          alloc_q[half_level] <= 1'b1;
          state_q <= ST_SPLIT_ANSWER;
        end

        // a full node first gives entries to a sibling with room
        ST_SIB_START: begin
          wide_node_t parent;
          logic [SLOT_IDX_W-1:0] c;
          parent = c_node_q[link_parent_level];
          c = c_idx_q[link_parent_level];
          drain_phase_q <= 1'b0;
          sib_drained_q <= 1'b0;
          ret_valid_q <= '0;
          ret_bad_q <= 1'b0;
          probe_q.epoch <= shadow_epoch;
          probe_q.vrf <= op_q.vrf;
          probe_q.family <= op_q.family;
          if (c < parent.count) begin
            sib_right_q <= 1'b1;
            sib_idx_q <= c + 1'b1;
            sib_expect_q <= parent.child[c+1'b1];
            sib_key_q <= parent.key[c];
            probe_q.key <= parent.key[c];
            probe_q.valid <= 1'b1;
            sep_q <= parent.key[c];
            sib_lo_q <= {1'b0, parent.key[c]};
            sib_hi_q <= (c + 1'b1 < parent.count) ? {1'b0, parent.key[c+1'b1]} : c_hi_q[link_parent_level];
            state_q <= ST_SIB_PROBE;
          end else if (c != '0) begin
            sib_right_q <= 1'b0;
            sib_idx_q <= c - 1'b1;
            sib_expect_q <= parent.child[c-1'b1];
            sib_key_q <= parent.key[c-1'b1] - 1'b1;
            probe_q.key <= parent.key[c-1'b1] - 1'b1;
            probe_q.valid <= 1'b1;
            sep_q <= parent.key[c-1'b1];
            sib_lo_q <= (c > 5'd1) ? {1'b0, parent.key[c-5'd2]} : c_lo_q[link_parent_level];
            sib_hi_q <= {1'b0, parent.key[c-1'b1]};
            state_q <= ST_SIB_PROBE;
          end else begin
            state_q <= sib_underflow_q ? ST_UF_FLUSH : ST_SPLIT_GO;
          end
        end

        // a sibling probe that met a stale path is repeated once every write has landed
        ST_SIB_DRAIN: begin
          if (!drain_phase_q) begin
            if (push_ready) begin
              c_dirty_q <= '0;
              drain_phase_q <= 1'b1;
            end
          end else if (&wq_empty) begin
            probe_q.valid <= 1'b1;
            probe_q.epoch <= shadow_epoch;
            probe_q.vrf <= op_q.vrf;
            probe_q.family <= op_q.family;
            probe_q.key <= sib_key_q;
            ret_valid_q <= '0;
            ret_bad_q <= 1'b0;
            sib_drained_q <= 1'b1;
            state_q <= ST_SIB_PROBE;
          end
        end

        ST_SIB_PROBE: begin
          if (probe_taken) begin
            probe_q.valid <= 1'b0;
            state_q <= ST_SIB_WAIT;
          end
        end

        ST_SIB_WAIT: begin
          if (probe_bad) ret_bad_q <= 1'b1;
          for (int j = 0; j < LEVELS; j++) begin
            if (probe_return[j].valid) ret_valid_q[j] <= 1'b1;
          end
          if (probe_complete) begin
            if (ret_bad_q || probe_bad) begin
              fail_q <= FAIL_UNCORRECTABLE;
              state_q <= ST_FAIL;
            end else begin
              state_q <= ST_SIB_CHECK;
            end
          end
        end

        ST_SIB_CHECK: begin
          wide_node_t sibling;
          sibling = unpack_node(ret_word_q[split_level_q], family);
          sib_q <= sibling;
          sib_addr_q <= ret_addr_q[split_level_q];
          // half the difference moves, at least one entry
          sib_amount_q <= (over_q.count - sibling.count) >> 1;
          if (!ret_valid_q[split_level_q] || (ret_addr_q[split_level_q] != sib_expect_q)) begin
            drain_phase_q <= 1'b0;
            state_q <= !sib_drained_q ? ST_SIB_DRAIN : (sib_underflow_q ? ST_UF_FLUSH : ST_SPLIT_GO);
          end else if (sib_underflow_q) begin
            sib_amount_q <= (sibling.count - c_node_q[split_level_q].count) >> 1;
            if (int'(sibling.count) + int'(c_node_q[split_level_q].count) + 1 <= max_keys(family)) begin
              state_q <= ST_UF_JOIN;
            end else if (ret_fresh[split_level_q]) begin
              state_q <= ST_SIB_ROTATE;
            end else begin
              state_q <= ST_SIB_REPLACE;
            end
          end else if (int'(sibling.count) >= max_keys(family)) begin
            state_q <= ST_TRI_START;
          end else if (ret_fresh[split_level_q]) begin
            state_q <= ST_SIB_ROTATE;
          end else begin
            state_q <= ST_SIB_REPLACE;
          end
        end

        ST_SIB_REPLACE: begin
          replace_q[split_level_q] <= 1'b1;
          replace_index_q[split_level_q] <= sib_addr_q;
          state_q <= ST_SIB_ALLOC;
        end

        ST_SIB_ALLOC: begin
          alloc_q[split_level_q] <= 1'b1;
          state_q <= ST_SIB_ANSWER;
        end

        ST_SIB_ANSWER: begin
          if (alloc_valid[split_level_q]) begin
            if (!alloc_ok[split_level_q]) begin
              fail_q <= FAIL_POOL;
              state_q <= ST_FAIL;
            end else begin
              sib_addr_q <= alloc_index[split_level_q];
              state_q <= ST_SIB_ROTATE;
            end
          end
        end

        ST_SIB_ROTATE: begin
          donor_q <= shift_donor;
          receiver_q <= shift_receiver;
          moved_key_q <= shift_moved_key;
          if (sib_underflow_q && sib_right_q) begin
            donor_lo_q <= {1'b0, shift_moved_key};
            donor_hi_q <= sib_hi_q;
            receiver_lo_q <= c_lo_q[split_level_q];
            receiver_hi_q <= {1'b0, shift_moved_key};
          end else if (sib_underflow_q) begin
            donor_lo_q <= sib_lo_q;
            donor_hi_q <= {1'b0, shift_moved_key};
            receiver_lo_q <= {1'b0, shift_moved_key};
            receiver_hi_q <= c_hi_q[split_level_q];
          end else if (sib_right_q) begin
            donor_lo_q <= c_lo_q[split_level_q];
            donor_hi_q <= {1'b0, shift_moved_key};
            receiver_lo_q <= {1'b0, shift_moved_key};
            receiver_hi_q <= sib_hi_q;
          end else begin
            donor_lo_q <= {1'b0, shift_moved_key};
            donor_hi_q <= c_hi_q[split_level_q];
            receiver_lo_q <= sib_lo_q;
            receiver_hi_q <= {1'b0, shift_moved_key};
          end
          state_q <= ST_SIB_CPL;
        end

        ST_SIB_CPL: begin
          donor_cpl_q <= span_cpl(donor_lo_q, donor_hi_q, family);
          receiver_cpl_q <= span_cpl(receiver_lo_q, receiver_hi_q, family);
          state_q <= ST_SIB_LIFT;
        end

        ST_SIB_LIFT: begin
          route_t lifted_donor;
          route_t lifted_receiver;
          donor_q <= lift_clear(donor_q, donor_cpl_q, lifted_donor);
          receiver_q <= lift_clear(receiver_q, receiver_cpl_q, lifted_receiver);
          lift_donor_q <= lifted_donor;
          lift_receiver_q <= lifted_receiver;
          state_q <= ST_SIB_LINK;
        end

        ST_SIB_LINK: begin
          if (!wq_full[split_level_q]) begin
            logic [SLOT_IDX_W-1:0] c;
            c = c_idx_q[link_parent_level];
            c_node_q[link_parent_level].key[sib_right_q ? c : c - 1'b1] <= moved_key_q;
            c_node_q[link_parent_level].child[sib_idx_q] <= sib_addr_q;
            c_dirty_q[link_parent_level] <= 1'b1;
            c_valid_q[split_level_q] <= 1'b1;
            c_dirty_q[split_level_q] <= 1'b1;
            c_fresh_q[split_level_q] <= 1'b1;
            if (sib_underflow_q) begin
              c_node_q[link_parent_level].result[sib_idx_q] <= longer(sib_span_result, lift_donor_q);
              c_node_q[link_parent_level].result[c] <= lift_receiver_q;
              c_node_q[split_level_q] <= receiver_q;
              c_lo_q[split_level_q] <= receiver_lo_q;
              c_hi_q[split_level_q] <= receiver_hi_q;
              c_cpl_q[split_level_q] <= receiver_cpl_q;
              uf_touched_q <= 1'b1;
            end else begin
              c_node_q[link_parent_level].result[c] <= longer(path_span_result, lift_donor_q);
              c_node_q[link_parent_level].result[sib_idx_q] <= lift_receiver_q;
            end
            if (sib_underflow_q) begin
              state_q <= ST_UF_FLUSH;
            end else if (sib_moved) begin
              c_node_q[split_level_q] <= receiver_q;
              c_addr_q[split_level_q] <= sib_addr_q;
              c_lo_q[split_level_q] <= receiver_lo_q;
              c_hi_q[split_level_q] <= receiver_hi_q;
              c_cpl_q[split_level_q] <= receiver_cpl_q;
              c_idx_q[split_level_q] <= sib_right_q ? over_idx_q - (over_q.count - sib_amount_q + 1'b1)
                  : sib_q.count + 1'b1 + over_idx_q;
              c_idx_q[link_parent_level] <= sib_idx_q;
              state_q <= ST_NEXT_PASS;
            end else begin
              c_node_q[split_level_q] <= donor_q;
              c_lo_q[split_level_q] <= donor_lo_q;
              c_hi_q[split_level_q] <= donor_hi_q;
              c_cpl_q[split_level_q] <= donor_cpl_q;
              c_idx_q[split_level_q] <= sib_right_q ? over_idx_q : over_idx_q - sib_amount_q;
              state_q <= ST_NEXT_PASS;
            end
          end
        end

        ST_SPLIT_ANSWER: begin
          if (alloc_valid[half_level]) begin
            if (!alloc_ok[half_level]) begin
              fail_q <= FAIL_POOL;
              state_q <= ST_FAIL;
            end else if (split_first_q) begin
              left_addr_q <= alloc_index[half_level];
              split_first_q <= 1'b0;
              alloc_q[half_level] <= 1'b1;
            end else begin
              right_addr_q <= alloc_index[half_level];
              if (split_level_q != '0) left_addr_q <= c_addr_q[split_level_q];
              state_q <= ST_SPLIT_FORM;
            end
          end
        end

        ST_SPLIT_FORM: begin
          wide_node_t left;
          wide_node_t right;
          left = split_left(over_q, family);
          right = split_right(over_q, family);
          left.leaf = (half_level == LEAF_LEVEL);
          left.height = HEIGHT_W'(LEAF_LEVEL - half_level);
          right.leaf = left.leaf;
          right.height = left.height;
          left_q <= left;
          right_q <= right;
          sep_q <= over_q.key[split_half(family)];
          go_right_q <= int'(over_idx_q) > split_half(family);
          half_idx_q <= (int'(over_idx_q) > split_half(family))
              ? over_idx_q - SLOT_IDX_W'(split_half(family) + 1) : over_idx_q;
          state_q <= ST_SPLIT_CPL;
        end

        ST_SPLIT_CPL: begin
          left_cpl_q <= span_cpl(c_lo_q[split_level_q], {1'b0, sep_q}, family);
          right_cpl_q <= span_cpl({1'b0, sep_q}, c_hi_q[split_level_q], family);
          state_q <= ST_SPLIT_LIFT;
        end

        ST_SPLIT_LIFT: begin
          route_t lifted_left;
          route_t lifted_right;
          left_q <= lift_clear(left_q, left_cpl_q, lifted_left);
          right_q <= lift_clear(right_q, right_cpl_q, lifted_right);
          lift_left_q <= lifted_left;
          lift_right_q <= lifted_right;
          state_q <= ST_SPLIT_LINK;
        end

        ST_SPLIT_LINK: begin
          if (!wq_full[half_level]) begin
            c_valid_q[half_level] <= 1'b1;
            c_dirty_q[half_level] <= 1'b1;
            c_fresh_q[half_level] <= 1'b1;
            c_idx_q[half_level] <= half_idx_q;
            if (go_right_q) begin
              c_node_q[half_level] <= right_q;
              c_addr_q[half_level] <= right_addr_q;
              c_lo_q[half_level] <= {1'b0, sep_q};
              c_hi_q[half_level] <= c_hi_q[split_level_q];
              c_cpl_q[half_level] <= right_cpl_q;
            end else begin
              c_node_q[half_level] <= left_q;
              c_addr_q[half_level] <= left_addr_q;
              c_lo_q[half_level] <= c_lo_q[split_level_q];
              c_hi_q[half_level] <= {1'b0, sep_q};
              c_cpl_q[half_level] <= left_cpl_q;
            end
            if (split_level_q == '0) begin
              wide_node_t root;
              root = '0;
              root.leaf = 1'b0;
              root.height = height + 1'b1;
              root.count = 5'd1;
              root.key[0] = sep_q;
              root.child[0] = left_addr_q;
              root.child[1] = right_addr_q;
              root.result[0] = lift_left_q;
              root.result[1] = lift_right_q;
              c_node_q[0] <= root;
              c_idx_q[0] <= SLOT_IDX_W'(go_right_q);
              c_dirty_q[0] <= 1'b1;
              state_q <= ST_NEXT_PASS;
            end else begin
              over_q <= link_parent;
              over_idx_q <= c_idx_q[link_parent_level] + SLOT_IDX_W'(go_right_q);
              split_level_q <= link_parent_level;
              state_q <= ST_INS_FIT;
            end
          end
        end

        ST_SLOT_SEL: begin
          walk_node_q <= c_node_q[walk_q];
          state_q <= ST_SLOT_CMP;
        end

        ST_SLOT_CMP: begin
          for (int i = 0; i < WIDE_KEYS; i++) begin
            ge_low_q[i] <= walk_node_q.key[i] >= slot_low;
            le_high_q[i] <= walk_node_q.key[i] <= slot_high;
          end
          span_ge_low_q <= c_lo_q[walk_q] >= {1'b0, slot_low};
          span_le_high_q <= c_hi_q[walk_q] <= {1'b0, slot_high};
          state_q <= ST_SLOT_APPLY;
        end

        ST_SLOT_APPLY: begin
          if (slot_changed) begin
            c_node_q[walk_q] <= slot_node;
            c_dirty_q[walk_q] <= 1'b1;
          end
          allow_cover_q[walk_q] <= slot_allow_cover;
          if (slot_need_up) need_up_q <= 1'b1;
          if (walk_next_none) begin
            state_q <= op_q.remove ? ST_COVER_FIX : ST_PASS_END;
          end else begin
            walk_q <= walk_next;
            walk_node_q <= c_node_q[walk_next];
            state_q <= ST_SLOT_CMP;
          end
        end

        ST_COVER_FIX: begin
          if (need_up_q && (!cover_old.valid || (cover_old.length <= op_q.cover_result.length))) begin
            c_node_q[cover_level].result[c_idx_q[cover_level]] <= op_q.cover_result;
            c_dirty_q[cover_level] <= 1'b1;
          end
          state_q <= ST_PASS_END;
        end

        ST_REMOVE: begin
          removed_q <= remove_ok;
          if (remove_ok) begin
            c_node_q[leaf_level] <= remove_key(c_node_q[leaf_level], remove_key_idx);
            c_idx_q[leaf_level] <= remove_key_idx;
            c_dirty_q[leaf_level] <= 1'b1;
          end
          state_q <= ST_PASS_END;
        end

        ST_PASS_END: begin
          cow_return_q <= ((pass_kind == PASS_REMOVE) && removed_q) ? ST_UF_CHECK : ST_NEXT_PASS;
          split_level_q <= leaf_level;
          uf_touched_q <= 1'b0;
          cow_need_q <= cow_need;
          state_q <= ST_COW_REPLACE;
        end

        ST_NEXT_PASS: begin
          if (pass_q == 2'd3) begin
            state_q <= ST_FLUSH;
          end else begin
            pass_q <= pass_q + 1'b1;
            state_q <= ST_PASS;
          end
        end

        ST_FLUSH: begin
          if (push_ready) begin
            c_dirty_q <= '0;
            state_q <= ST_DONE;
          end
        end

        ST_DONE: begin
          op_done_q <= 1'b1;
          op_fail_q <= FAIL_NONE;
          state_q <= ST_IDLE;
        end

        ST_FAIL: begin
          op_done_q <= 1'b1;
          op_fail_q <= fail_q;
          probe_q.valid <= 1'b0;
          c_valid_q <= '0;
          c_dirty_q <= '0;
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase

      if (batch_begin) begin
        c_valid_q <= '0;
        c_dirty_q <= '0;
      end
    end
  end

  // op capture
  always_ff @(posedge clk) begin
    if ((state_q == ST_IDLE) && op_valid && !batch_begin) begin
      op_q <= op;
    end
    if (state_q == ST_PASS && pass_q == 2'd0) last_q <= op_q.high - 1'b1;
  end

  // probe returns, newest pending write first
  always_ff @(posedge clk) begin
    for (int j = 0; j < LEVELS; j++) begin
      if (((state_q == ST_PROBE_WAIT) || (state_q == ST_SIB_WAIT)) && probe_return[j].valid) begin
        ret_addr_q[j] <= probe_return[j].addr;
        ret_word_q[j] <= wq_hit[j] ? wq_word[j] : probe_return[j].word;
      end
    end
  end

  assign op_ready = (state_q == ST_IDLE) && !batch_begin;
  assign op_done = op_done_q;
  assign op_fail = op_fail_q;
  assign engine_idle = (state_q == ST_IDLE) && (&wq_empty);
  assign probe = probe_q;
  assign alloc = alloc_q;
  assign replace = replace_q;
  assign replace_index = replace_index_q;
  assign root_touched = root_touched_q;
  assign root_touched_vrf = op_q.vrf;
  assign root_touched_family = op_q.family;

endmodule
