module bf_build_tree_path
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic batch_begin,
  input  logic shadow_epoch,
  input  logic [VRF_W-1:0] seq_path_vrf,
  input  logic seq_path_family,
  input  logic [KEY_W-1:0] seq_path_key,
  input  logic seq_path_abort,

  // walk of the pass key
  input  logic seq_path_walk_start,
  input  logic seq_path_skip_cached_leaf,
  output logic path_seq_walk_skip,
  output logic path_seq_walk_done,
  output logic path_seq_present,
  output logic [WIDE_KEYS-1:0] path_slot_le,
  output logic [WIDE_KEYS-1:0] path_slot_eq,

  // copy on write
  input  logic seq_path_cow_start,
  input  logic seq_path_cow_force,
  output logic path_seq_cow_done,
  output logic path_seq_fail,
  output fail_reason_e path_seq_fail_reason,

  // cached nodes to the write queues
  input  logic seq_path_flush,
  output logic path_seq_flush_ready,
  input  logic join_path_flush,
  input  logic join_path_touched,
  output logic path_join_flush_ready,
  output logic [LEVELS-1:0] path_wq_push,
  output logic [PTR_W-1:0] path_wq_root_addr,
  output logic path_wq_family,
  input  logic [LEVELS-1:0] wq_path_full,
  input  logic [LEVELS-1:0] wq_path_empty,
  output logic path_seq_root_touched,

  // probes
  input  logic shift_path_probe,
  input  logic shift_path_drain,
  input  logic [KEY_W-1:0] shift_path_probe_key,
  output logic path_shift_probe_done,
  output probe_t probe,
  input  logic probe_taken,
  input  probe_return_t [LEVELS-1:0] probe_return,
  input  logic [LEVELS-1:0][WQ_DEPTH-1:0] wq_path_match,
  output logic [LEVELS-1:0][WQ_DEPTH-1:0] path_wq_select,
  input  node_t wq_path_word [LEVELS],
  output logic [LEVELS-1:0] path_units_ret_valid,
  output logic [LEVELS-1:0][PTR_W-1:0] path_units_ret_addr,
  output logic [LEVELS-1:1][PTR_W-1:0] path_units_ret_edge_expect,
  output route_t [LEVELS-1:1] path_units_ret_edge_result,
  output logic [LEVELS-1:0] path_seq_ret_take,
  input  logic [LEVELS-1:0] seq_path_ret_fresh,

  // the shifted level, its parent and its sibling's return, a cycle behind the cache
  input  logic shift_path_level_load,
  input  logic [LEVEL_W-1:0] shift_path_level,
  output wide_node_t path_shift_node,
  output logic [PTR_W-1:0] path_shift_addr,
  output logic [SPAN_W-1:0] path_shift_lo,
  output logic [SPAN_W-1:0] path_shift_hi,
  output logic [LEVEL_W-1:0] path_shift_parent_level,
  output wide_node_t path_shift_parent,
  output logic [SLOT_IDX_W-1:0] path_shift_parent_idx,
  output logic [SPAN_W-1:0] path_shift_parent_lo,
  output logic [SPAN_W-1:0] path_shift_parent_hi,
  output logic path_shift_ret_valid,
  output logic [PTR_W-1:0] path_shift_ret_addr,
  output node_t path_shift_ret_word,

  // for the join the root's count and first result, the count at its level and the node below the
  // root
  output logic [WIDE_COUNT_W-1:0] path_join_root_count,
  output route_t path_join_root_result,
  input  logic [LEVEL_W-1:0] join_path_level,
  output logic [WIDE_COUNT_W-1:0] path_join_count,
  output wide_node_t path_join_child,
  output logic [PTR_W-1:0] path_join_child_addr,
  output logic [SLOT_IDX_W-1:0] path_join_child_idx,

  // the height and the leaf, and for the split its level and that level's parent
  output logic [HEIGHT_W-1:0] path_units_height,
  output logic [LEVEL_W-1:0] path_units_leaf_level,
  output wide_node_t path_units_leaf,
  output logic [SLOT_IDX_W-1:0] path_units_leaf_idx,
  output logic [SPAN_W-1:0] path_units_leaf_lo,
  output logic [SPAN_W-1:0] path_units_leaf_hi,
  input  logic [LEVEL_W-1:0] split_path_level,
  output logic [PTR_W-1:0] path_split_addr,
  output logic [SPAN_W-1:0] path_split_lo,
  output logic [SPAN_W-1:0] path_split_hi,
  output wide_node_t path_split_parent,
  output logic [SLOT_IDX_W-1:0] path_split_parent_idx,

  // pool requests of the copy on write
  output logic [LEVELS-1:0] path_seq_alloc,
  output logic [LEVELS-1:0] path_seq_replace,
  output logic [LEVELS-1:0][PTR_W-1:0] path_seq_replace_index,
  input  logic [LEVELS-1:0] alloc_valid,
  input  logic [LEVELS-1:0] alloc_ok,
  input  logic [LEVELS-1:0][PTR_W-1:0] alloc_index,

  // cache writes of the other units
  input  path_write_t units_path_entry,
  input  path_parent_t units_path_parent,
  input  path_route_t slot_path_route,
  output wide_node_t path_units_node [LEVELS],
  output logic [LEVELS-1:0][PTR_W-1:0] path_units_addr,
  output logic [LEVELS-1:0][SLOT_IDX_W-1:0] path_units_idx,

  // for the separator removal, every level's result under its index, and the rewritten level and
  // the separator's level a cycle behind the cache
  output route_t [LEVELS-1:0] path_units_route,
  input  logic [LEVEL_W-1:0] sep_path_level,
  input  logic [LEVEL_W-1:0] sep_path_sep_level,
  output wide_node_t path_sep_node,
  output wide_node_t path_sep_level_node,
  output logic [SPAN_W-1:0] path_sep_level_hi,

  // the slot pass's fetch stage, and the cover level a cycle behind the cache
  input  logic slot_path_issue,
  input  logic [LEVEL_W-1:0] slot_path_level,
  output wide_node_t path_slot_node,
  output logic [SPAN_W-1:0] path_slot_lo,
  output logic [SPAN_W-1:0] path_slot_hi,
  output span_cpl_t path_slot_cpl,
  input  logic [LEVEL_W-1:0] slot_path_cover_level,
  output logic [SLOT_IDX_W-1:0] path_slot_cover_idx,
  output logic path_slot_cover_valid,
  output logic [PLEN_W-1:0] path_slot_cover_length
);

  typedef enum logic [2:0] {
    W_IDLE,
    W_EVICT,
    W_SEL,
    W_LOAD,
    W_CMP,
    W_IDX,
    W_STALE,
    W_LOCATE
  } walk_state_e;

  typedef enum logic [2:0] {
    P_IDLE,
    P_PUSH,
    P_EMPTY,
    P_ISSUED,
    P_WAIT,
    P_LAST
  } probe_state_e;

  typedef enum logic [1:0] {
    C_IDLE,
    C_REPLACE,
    C_ALLOC,
    C_ANSWER
  } cow_state_e;

  walk_state_e walk_state_q;
  probe_state_e probe_state_q;
  cow_state_e cow_state_q;

  // path cache
  logic [LEVELS-1:0] c_valid_q;
  logic [LEVELS-1:0] c_dirty_q;
  logic [LEVELS-1:0] c_fresh_q;
  logic [LEVELS-1:0][PTR_W-1:0] c_addr_q;
  wide_node_t c_node_q [LEVELS];
  logic [LEVELS-1:0][SPAN_W-1:0] c_lo_q;
  logic [LEVELS-1:0][SPAN_W-1:0] c_hi_q;
  span_cpl_t [LEVELS-1:0] c_cpl_q;
  logic [LEVELS-1:0][SLOT_IDX_W-1:0] c_idx_q;
  logic [VRF_W-1:0] tag_vrf_q;
  logic tag_family_q;

  // walk, one level at a time
  logic [KEY_W-1:0] walk_key_q;
  logic skip_leaf_q;
  logic [LEVEL_W-1:0] deepest_q;
  logic deepest_none_q;
  logic [LEVEL_W-1:0] walk_q;
  wide_node_t walk_node_q;
  logic [SPAN_W-1:0] walk_lo_q;
  logic [SPAN_W-1:0] walk_hi_q;
  logic [WIDE_KEYS-1:0] le_q;
  logic [WIDE_KEYS-1:0] eq_q;
  logic lo_eq_q;
  span_diff_t diff_q;
  logic present_q;
  logic skip_q;
  logic [PTR_W-1:0] expect_q;
  logic [SPAN_W-1:0] child_lo_q;
  logic [SPAN_W-1:0] child_hi_q;

  // probe and its returns, each checked against the write queue in the cycle it arrives
  logic probe_valid_q;
  logic probe_epoch_q;
  logic [VRF_W-1:0] probe_vrf_q;
  logic probe_family_q;
  logic [KEY_W-1:0] probe_key_q;
  logic [KEY_W-1:0] drain_key_q;
  logic [LEVELS-1:0] raw_valid_q;
  logic [LEVELS-1:0][PTR_W-1:0] raw_addr_q;
  node_t raw_word_q [LEVELS];
  logic [LEVELS-1:0][WQ_DEPTH-1:0] match_q;
  logic [LEVELS-1:0] ret_valid_q;
  logic [LEVELS-1:0][PTR_W-1:0] ret_addr_q;
  node_t ret_word_q [LEVELS];
  logic [LEVELS-1:1][PTR_W-1:0] ret_edge_expect_q;
  route_t [LEVELS-1:1] ret_edge_result_q;
  logic ret_bad_q;

  // copy on write
  logic [LEVELS-1:0] cow_need_q;
  logic [LEVELS-1:0] alloc_q;
  logic [LEVELS-1:0] replace_q;
  logic [LEVELS-1:0][PTR_W-1:0] replace_index_q;

  logic family;
  logic [HEIGHT_W-1:0] height;
  logic [LEVEL_W-1:0] leaf_level;

  assign family = seq_path_family;
  assign height = c_node_q[0].height;
  assign leaf_level = leaf_level_of(height);

  // The spans are compared with the pass key in the start cycle, before the key is loaded, in parts
  // that W_LOCATE joins, so that neither cycle holds a whole compare across the die. A span written
  // in the start cycle is compared as it is written.
  localparam int SPAN_PARTS = 4;
  localparam int PART_W = (SPAN_W + SPAN_PARTS - 1) / SPAN_PARTS;

  typedef struct packed {
    logic [SPAN_PARTS-1:0] above;
    logic [SPAN_PARTS-1:0] equal;
  } span_parts_t;

  function automatic span_parts_t compare_parts(input logic [SPAN_W-1:0] bound, input logic [KEY_W-1:0] key);
    logic [SPAN_PARTS*PART_W-1:0] wide_bound;
    logic [SPAN_PARTS*PART_W-1:0] wide_key;
    span_parts_t parts;
    wide_bound = (SPAN_PARTS * PART_W)'(bound);
    wide_key = (SPAN_PARTS * PART_W)'(key);
    for (int p = 0; p < SPAN_PARTS; p++) begin
      parts.above[p] = wide_bound[p*PART_W+:PART_W] > wide_key[p*PART_W+:PART_W];
      parts.equal[p] = wide_bound[p*PART_W+:PART_W] == wide_key[p*PART_W+:PART_W];
    end
    return parts;
  endfunction

  // bound above the key, from its highest unequal part
  function automatic logic bound_above(input span_parts_t parts);
    logic above;
    above = 1'b0;
    for (int p = 0; p < SPAN_PARTS; p++) above = parts.above[p] || (parts.equal[p] && above);
    return above;
  endfunction

  span_parts_t entry_lo_parts;
  span_parts_t entry_hi_parts;
  span_parts_t [LEVELS-1:1] lo_parts;
  span_parts_t [LEVELS-1:1] hi_parts;
  span_parts_t [LEVELS-1:1] lo_parts_q;
  span_parts_t [LEVELS-1:1] hi_parts_q;
  always_comb begin
    entry_lo_parts = compare_parts(units_path_entry.lo, seq_path_key);
    entry_hi_parts = compare_parts(units_path_entry.hi, seq_path_key);
    for (int j = 1; j < LEVELS; j++) begin
      lo_parts[j] = compare_parts(c_lo_q[j], seq_path_key);
      hi_parts[j] = compare_parts(c_hi_q[j], seq_path_key);
      if (units_path_entry.valid && units_path_entry.span_en && (units_path_entry.level == LEVEL_W'(j))) begin
        lo_parts[j] = entry_lo_parts;
        hi_parts[j] = entry_hi_parts;
      end
    end
  end

  logic [LEVELS-1:1] in_span;
  always_comb begin
    for (int j = 1; j < LEVELS; j++) in_span[j] = !bound_above(lo_parts_q[j]) && bound_above(hi_parts_q[j]);
  end

  // deepest cached node whose span holds the pass key
  logic locate_none;
  logic [LEVEL_W-1:0] locate_level;
  always_comb begin
    locate_none = !c_valid_q[0] || (tag_vrf_q != seq_path_vrf) || (tag_family_q != seq_path_family);
    locate_level = '0;
    for (int j = 1; j < LEVELS; j++) begin
      if (level_real(LEVEL_W'(j), height) && c_valid_q[j] && in_span[j]) locate_level = LEVEL_W'(j);
    end
  end

  logic leaf_cached;
  assign leaf_cached = !locate_none && (locate_level == leaf_level);

  // levels that leave the cache before a probe
  logic [LEVELS-1:0] evict_mask;
  always_comb begin
    evict_mask = '0;
    for (int j = 0; j < LEVELS; j++) begin
      if (deepest_none_q || (j > int'(deepest_q))) evict_mask[j] = 1'b1;
    end
  end

  // cached nodes pushed to the write queues, all or none in one cycle
  logic [LEVELS-1:0] push_mask;
  logic push_ready;
  always_comb begin
    push_mask = '0;
    if (walk_state_q == W_EVICT) push_mask = evict_mask & c_valid_q & c_dirty_q;
    if (probe_state_q == P_PUSH) push_mask = c_valid_q & c_dirty_q;
    if (seq_path_flush) push_mask = c_valid_q & c_dirty_q;
    if (join_path_flush && join_path_touched) push_mask = c_valid_q & c_dirty_q;
    push_ready = (push_mask & wq_path_full) == '0;
  end

  assign path_wq_push = push_ready ? push_mask : '0;
  assign path_wq_root_addr = PTR_W'({shadow_epoch, tag_vrf_q[VRF_IDX_W-1:0], tag_family_q});
  assign path_wq_family = tag_family_q;
  assign path_seq_root_touched = push_ready && push_mask[0];
  assign path_seq_flush_ready = push_ready;
  assign path_join_flush_ready = push_ready;

  // probe completion
  logic probe_complete;
  logic probe_bad;
  always_comb begin
    probe_complete = probe_return[LEVELS-1].valid
        || (probe_return[0].valid && (probe_return[0].word.header.height == '0));
    probe_bad = 1'b0;
    for (int j = 0; j < LEVELS; j++) probe_bad |= probe_return[j].valid && probe_return[j].uncorrectable;
  end

  logic probe_busy;
  logic probe_failed;
  assign probe_busy = probe_state_q != P_IDLE;
  assign probe_failed = (probe_state_q == P_LAST) && ret_bad_q;
  assign path_shift_probe_done = (probe_state_q == P_LAST) && !ret_bad_q;

  // The walk runs behind the probe. Each level waits for its own return, so the upper levels are
  // walked while the lower ones are still being read.
  logic walk_probe;
  logic walk_drain;
  logic walk_ready;
  logic walk_stale;
  logic walk_load;

  // entries of the walked level
  // Only a root word with a corrupt height of 7 sends the walk past the leaf level, in a pass
  // that its probe then fails. Such a level reads the leaf level's entries.
  logic walk_ret_valid;
  logic [PTR_W-1:0] walk_ret_addr;
  node_t walk_ret_word;
  logic walk_ret_fresh;
  wide_node_t walk_cache_node;
  logic [SPAN_W-1:0] walk_cache_lo;
  logic [SPAN_W-1:0] walk_cache_hi;
  always_comb begin
    walk_ret_valid = ret_valid_q[level_index(walk_q)];
    walk_ret_addr = ret_addr_q[level_index(walk_q)];
    walk_ret_word = ret_word_q[level_index(walk_q)];
    walk_ret_fresh = seq_path_ret_fresh[level_index(walk_q)];
    walk_cache_node = c_node_q[level_index(walk_q)];
    walk_cache_lo = c_lo_q[level_index(walk_q)];
    walk_cache_hi = c_hi_q[level_index(walk_q)];
  end

  always_comb begin
    walk_ready = walk_ret_valid;
    walk_stale = walk_ready ? ((walk_q != '0) && (walk_ret_addr != expect_q)) : !probe_busy;
  end

  assign walk_probe = (walk_state_q == W_EVICT) && push_ready;
  assign walk_drain = (walk_state_q == W_STALE) && !probe_busy;
  assign walk_load = (walk_state_q == W_LOAD) && walk_ready;
  assign path_seq_walk_done = (walk_state_q == W_IDX) && walk_last(walk_q, height);
  assign path_seq_present = present_q;
  assign path_seq_walk_skip = skip_q;
  assign path_slot_le = le_q;
  assign path_slot_eq = eq_q;

  // the slot taken below this level, from the count of keys at or below the pass key
  logic [WIDE_SLOTS-1:0] child_sel;
  always_comb begin
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      child_sel[i] = ((i == 0) || le_q[i-1]) && ((i == WIDE_KEYS) || !le_q[i]);
    end
  end

  // copy-on-write levels
  logic [LEVELS-1:0] cow_need;
  always_comb begin
    logic [LEVEL_W-1:0] deepest;
    deepest = '0;
    for (int j = 1; j < LEVELS; j++) begin
      if (level_real(LEVEL_W'(j), height) && c_valid_q[j] && c_dirty_q[j] && !c_fresh_q[j]) deepest = LEVEL_W'(j);
    end
    if (seq_path_cow_force) deepest = leaf_level;
    cow_need = '0;
    for (int j = 1; j < LEVELS; j++) begin
      if (level_real(LEVEL_W'(j), height) && c_valid_q[j] && !c_fresh_q[j] && (j <= int'(deepest)))
        cow_need[j] = 1'b1;
    end
  end

  logic cow_answered;
  logic cow_refused;
  assign cow_answered = (alloc_valid & cow_need_q) == cow_need_q;
  assign cow_refused = |(cow_need_q & alloc_valid & ~alloc_ok);
  assign path_seq_cow_done = ((cow_state_q == C_REPLACE) && (cow_need_q == '0))
      || ((cow_state_q == C_ANSWER) && cow_answered && !cow_refused);

  assign path_seq_fail = probe_failed || ((cow_state_q == C_ANSWER) && cow_answered && cow_refused);
  assign path_seq_fail_reason = probe_failed ? FAIL_UNCORRECTABLE : FAIL_POOL;

  // walk sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= W_IDLE;
      deepest_q <= '0;
      deepest_none_q <= 1'b1;
      walk_q <= '0;
      present_q <= 1'b0;
      skip_q <= 1'b0;
    end else if (seq_path_abort) begin
      walk_state_q <= W_IDLE;
      skip_q <= 1'b0;
    end else begin
      skip_q <= 1'b0;
      case (walk_state_q)
        W_IDLE: begin
          if (seq_path_walk_start) walk_state_q <= W_LOCATE;
        end

        // a second slot pass whose key lies in the cached leaf has nothing left to do
        W_LOCATE: begin
          if (skip_leaf_q && leaf_cached) begin
            skip_q <= 1'b1;
            walk_state_q <= W_IDLE;
          end else begin
            present_q <= 1'b0;
            deepest_none_q <= locate_none;
            deepest_q <= locate_level;
            if (leaf_cached) begin
              walk_q <= locate_level;
              walk_state_q <= W_SEL;
            end else begin
              walk_state_q <= W_EVICT;
            end
          end
        end

        W_EVICT: begin
          if (push_ready) begin
            walk_q <= deepest_none_q ? '0 : deepest_q;
            walk_state_q <= deepest_none_q ? W_LOAD : W_SEL;
          end
        end

        W_SEL: begin
          walk_state_q <= W_CMP;
        end

        // a probe that met a path changed by pending writes is repeated once every write has landed
        W_LOAD: begin
          if (walk_ready || !probe_busy) walk_state_q <= walk_stale ? W_STALE : W_CMP;
        end

        W_STALE: begin
          if (!probe_busy) begin
            walk_q <= deepest_none_q ? '0 : deepest_q;
            walk_state_q <= deepest_none_q ? W_LOAD : W_SEL;
          end
        end

        W_CMP: begin
          walk_state_q <= W_IDX;
        end

        W_IDX: begin
          if ((|eq_q) || lo_eq_q) present_q <= 1'b1;
          if (walk_last(walk_q, height)) begin
            walk_state_q <= W_IDLE;
          end else begin
            walk_q <= walk_child(walk_q, height);
            walk_state_q <= W_LOAD;
          end
        end

        default: walk_state_q <= W_IDLE;
      endcase
    end
  end

  // the pass key and the level's word and bounds are registered before their compares
  always_ff @(posedge clk) begin
    if ((walk_state_q == W_IDLE) && seq_path_walk_start) begin
      walk_key_q <= seq_path_key;
      lo_parts_q <= lo_parts;
      hi_parts_q <= hi_parts;
      skip_leaf_q <= seq_path_skip_cached_leaf;
    end
    if (walk_state_q == W_SEL) begin
      walk_node_q <= walk_cache_node;
      walk_lo_q <= walk_cache_lo;
      walk_hi_q <= walk_cache_hi;
    end
    if (walk_load) begin
      walk_node_q <= unpack_node(walk_ret_word, family);
      if (walk_q == '0) begin
        walk_node_q.leaf <= ret_word_q[0].header.height == '0;
        walk_lo_q <= '0;
        walk_hi_q <= {1'b1, {KEY_W{1'b0}}};
      end else begin
        walk_lo_q <= child_lo_q;
        walk_hi_q <= child_hi_q;
      end
    end
    if (walk_state_q == W_CMP) begin
      le_q <= keys_le(walk_node_q, walk_key_q);
      eq_q <= keys_eq(walk_node_q, walk_key_q);
      lo_eq_q <= walk_lo_q == {1'b0, walk_key_q};
      diff_q <= span_diff(walk_lo_q, walk_hi_q, family);
    end
    if (walk_state_q == W_IDX) begin
      expect_q <= '0;
      child_lo_q <= walk_lo_q;
      child_hi_q <= walk_hi_q;
      for (int i = 0; i < WIDE_SLOTS; i++) begin
        if (child_sel[i]) begin
          expect_q <= walk_node_q.child[i];
          if (i > 0) child_lo_q <= {1'b0, walk_node_q.key[i-1]};
          if ((i < WIDE_KEYS) && (i < int'(walk_node_q.count))) child_hi_q <= {1'b0, walk_node_q.key[i]};
        end
      end
    end
  end

  // probe issue, drain and returns
  logic probe_request;
  logic drain_request;
  logic probe_issue;
  assign probe_request = walk_probe || shift_path_probe;
  assign drain_request = walk_drain || shift_path_drain;
  assign probe_issue = ((probe_state_q == P_IDLE) && probe_request) || ((probe_state_q == P_EMPTY) && (&wq_path_empty));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_state_q <= P_IDLE;
      probe_valid_q <= 1'b0;
      raw_valid_q <= '0;
      ret_valid_q <= '0;
      ret_bad_q <= 1'b0;
    end else if (seq_path_abort) begin
      probe_state_q <= P_IDLE;
      probe_valid_q <= 1'b0;
      raw_valid_q <= '0;
    end else begin
      raw_valid_q <= '0;
      for (int j = 0; j < LEVELS; j++) begin
        if ((probe_state_q == P_WAIT) && probe_return[j].valid) raw_valid_q[j] <= 1'b1;
        if (raw_valid_q[j]) ret_valid_q[j] <= 1'b1;
      end
      if (probe_issue || ((probe_state_q == P_IDLE) && drain_request)) begin
        ret_valid_q <= '0;
        ret_bad_q <= 1'b0;
      end
      if (probe_issue) probe_valid_q <= 1'b1;
      case (probe_state_q)
        P_IDLE: begin
          if (probe_request) probe_state_q <= P_ISSUED;
          else if (drain_request) probe_state_q <= P_PUSH;
        end

        P_PUSH: begin
          if (push_ready) probe_state_q <= P_EMPTY;
        end

        P_EMPTY: begin
          if (&wq_path_empty) probe_state_q <= P_ISSUED;
        end

        P_ISSUED: begin
          if (probe_taken) begin
            probe_valid_q <= 1'b0;
            probe_state_q <= P_WAIT;
          end
        end

        P_WAIT: begin
          if (probe_bad) ret_bad_q <= 1'b1;
          if (probe_complete) probe_state_q <= P_LAST;
        end

        P_LAST: begin
          probe_state_q <= P_IDLE;
        end

        default: probe_state_q <= P_IDLE;
      endcase
    end
  end

  // The probe's fields carry no reset, as its valid qualifies them. This keeps the wide key off the
  // reset tree, whose buffering otherwise missed recovery at the return flags.
  always_ff @(posedge clk) begin
    if (probe_issue && !seq_path_abort) begin
      probe_epoch_q <= shadow_epoch;
      probe_vrf_q <= seq_path_vrf;
      probe_family_q <= seq_path_family;
      probe_key_q <= (probe_state_q == P_EMPTY) ? drain_key_q : (walk_probe ? walk_key_q : shift_path_probe_key);
    end
    if (walk_drain) drain_key_q <= walk_key_q;
    if (shift_path_drain) drain_key_q <= shift_path_probe_key;
  end

  // newest pending write first
  node_t ret_word [LEVELS];
  always_comb begin
    for (int j = 0; j < LEVELS; j++) ret_word[j] = (match_q[j] != '0) ? wq_path_word[j] : raw_word_q[j];
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < LEVELS; j++) begin
      if ((probe_state_q == P_WAIT) && probe_return[j].valid) begin
        raw_addr_q[j] <= probe_return[j].addr;
        raw_word_q[j] <= probe_return[j].word;
        match_q[j] <= wq_path_match[j];
      end
      if (raw_valid_q[j]) begin
        ret_addr_q[j] <= raw_addr_q[j];
        ret_word_q[j] <= ret_word[j];
      end
    end
  end

  // The right edge of each return is the child at the count of the level above and the result at
  // the count of the level. Each is loaded in the cycles that load the words it is selected from, so
  // it is valid together with them.
  always_ff @(posedge clk) begin
    for (int j = 1; j < LEVELS; j++) begin
      if (raw_valid_q[j-1]) ret_edge_expect_q[j] <= ret_word[j-1].child[ret_word[j-1].header.count];
      if (raw_valid_q[j]) ret_edge_result_q[j] <= ret_word[j].result[ret_word[j].header.count];
    end
  end

  always_comb begin
    for (int j = 0; j < LEVELS; j++) path_wq_select[j] = raw_valid_q[j] ? match_q[j] : '0;
  end
  always_comb begin
    for (int j = 0; j < LEVELS; j++) path_seq_ret_take[j] = (probe_state_q == P_WAIT) && probe_return[j].valid && !seq_path_abort;
  end
  always_comb begin
    probe.valid = probe_valid_q;
    probe.epoch = probe_epoch_q;
    probe.vrf = probe_vrf_q;
    probe.family = probe_family_q;
    probe.key = probe_key_q;
  end
  assign path_units_ret_valid = ret_valid_q;
  assign path_units_ret_addr = ret_addr_q;
  assign path_units_ret_edge_expect = ret_edge_expect_q;
  assign path_units_ret_edge_result = ret_edge_result_q;

  // Views for the shift. Every key place and every slot selects its level with its own copy, so
  // that each copy drives a few dozen bits, and the keep stops synthesis from joining the copies.
  // The return word is cut into as many parts as there are places.
  localparam int PLACES = WIDE_KEYS + WIDE_SLOTS;
  localparam int RET_PART = ($bits(node_t) + PLACES - 1) / PLACES;

  (* keep *) logic [PLACES-1:0][LEVEL_W-1:0] shift_level_q;
  wide_node_t shift_node_q;
  wide_node_t shift_parent_q;
  logic [PTR_W-1:0] shift_addr_q;
  logic [SPAN_W-1:0] shift_lo_q;
  logic [SPAN_W-1:0] shift_hi_q;
  logic [LEVEL_W-1:0] shift_parent_level_q;
  logic [SLOT_IDX_W-1:0] shift_parent_idx_q;
  logic [SPAN_W-1:0] shift_parent_lo_q;
  logic [SPAN_W-1:0] shift_parent_hi_q;
  logic shift_ret_valid_q;
  logic [PTR_W-1:0] shift_ret_addr_q;
  node_t shift_ret_q;

  wide_node_t shift_node;
  wide_node_t shift_parent;
  node_t shift_ret;
  always_comb begin
    logic [LEVEL_W-1:0] level;
    logic [LEVEL_W-1:0] up;
    level = shift_level_q[0];
    up = parent_level(level, height);
    shift_node = c_node_q[level_index(level)];
    shift_parent = c_node_q[level_index(up)];
    for (int i = 0; i < WIDE_KEYS; i++) begin
      level = shift_level_q[i];
      up = parent_level(level, height);
      shift_node.key[i] = c_node_q[level_index(level)].key[i];
      shift_parent.key[i] = c_node_q[level_index(up)].key[i];
    end
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      level = shift_level_q[WIDE_KEYS+i];
      up = parent_level(level, height);
      shift_node.child[i] = c_node_q[level_index(level)].child[i];
      shift_node.result[i] = c_node_q[level_index(level)].result[i];
      shift_parent.child[i] = c_node_q[level_index(up)].child[i];
      shift_parent.result[i] = c_node_q[level_index(up)].result[i];
    end
    for (int b = 0; b < $bits(node_t); b++) shift_ret[b] = ret_word_q[level_index(shift_level_q[b/RET_PART])][b];
  end

  always_ff @(posedge clk) begin
    if (shift_path_level_load) shift_level_q <= {PLACES{shift_path_level}};
    shift_node_q <= shift_node;
    shift_parent_q <= shift_parent;
    shift_addr_q <= c_addr_q[level_index(shift_level_q[0])];
    shift_lo_q <= c_lo_q[level_index(shift_level_q[0])];
    shift_hi_q <= c_hi_q[level_index(shift_level_q[0])];
    shift_parent_level_q <= parent_level(shift_level_q[0], height);
    shift_parent_idx_q <= c_idx_q[level_index(parent_level(shift_level_q[0], height))];
    shift_parent_lo_q <= c_lo_q[level_index(parent_level(shift_level_q[0], height))];
    shift_parent_hi_q <= c_hi_q[level_index(parent_level(shift_level_q[0], height))];
    shift_ret_valid_q <= ret_valid_q[level_index(shift_level_q[0])];
    shift_ret_addr_q <= ret_addr_q[level_index(shift_level_q[0])];
    shift_ret_q <= shift_ret;
  end

  assign path_shift_node = shift_node_q;
  assign path_shift_addr = shift_addr_q;
  assign path_shift_lo = shift_lo_q;
  assign path_shift_hi = shift_hi_q;
  assign path_shift_parent_level = shift_parent_level_q;
  assign path_shift_parent = shift_parent_q;
  assign path_shift_parent_idx = shift_parent_idx_q;
  assign path_shift_parent_lo = shift_parent_lo_q;
  assign path_shift_parent_hi = shift_parent_hi_q;
  assign path_shift_ret_valid = shift_ret_valid_q;
  assign path_shift_ret_addr = shift_ret_addr_q;
  assign path_shift_ret_word = shift_ret_q;

  // views for the join, a cycle behind the cache
  logic [WIDE_COUNT_W-1:0] join_count_q;
  wide_node_t join_child_q;
  logic [PTR_W-1:0] join_child_addr_q;
  logic [SLOT_IDX_W-1:0] join_child_idx_q;

  always_ff @(posedge clk) begin
    join_count_q <= c_node_q[level_index(join_path_level)].count;
    join_child_q <= c_node_q[level_index(walk_child('0, height))];
    join_child_addr_q <= c_addr_q[level_index(walk_child('0, height))];
    join_child_idx_q <= c_idx_q[level_index(walk_child('0, height))];
  end

  assign path_join_root_count = c_node_q[0].count;
  assign path_join_root_result = c_node_q[0].result[0];
  assign path_join_count = join_count_q;
  assign path_join_child = join_child_q;
  assign path_join_child_addr = join_child_addr_q;
  assign path_join_child_idx = join_child_idx_q;

  // the leaf is the root or the last level, so it is picked by constant indexes
  assign path_units_height = height;
  assign path_units_leaf_level = leaf_level;
  assign path_units_leaf = (height == '0) ? c_node_q[0] : c_node_q[LEAF_LEVEL];
  assign path_units_leaf_idx = (height == '0) ? c_idx_q[0] : c_idx_q[LEAF_LEVEL];
  assign path_units_leaf_lo = (height == '0) ? c_lo_q[0] : c_lo_q[LEAF_LEVEL];
  assign path_units_leaf_hi = (height == '0) ? c_hi_q[0] : c_hi_q[LEAF_LEVEL];

  // views for the split, a cycle behind the cache
  logic [PTR_W-1:0] split_addr_q;
  logic [SPAN_W-1:0] split_lo_q;
  logic [SPAN_W-1:0] split_hi_q;
  wide_node_t split_parent_q;
  logic [SLOT_IDX_W-1:0] split_parent_idx_q;

  always_ff @(posedge clk) begin
    split_addr_q <= c_addr_q[level_index(split_path_level)];
    split_lo_q <= c_lo_q[level_index(split_path_level)];
    split_hi_q <= c_hi_q[level_index(split_path_level)];
    split_parent_q <= c_node_q[level_index(parent_level(split_path_level, height))];
    split_parent_idx_q <= c_idx_q[level_index(parent_level(split_path_level, height))];
  end

  assign path_split_addr = split_addr_q;
  assign path_split_lo = split_lo_q;
  assign path_split_hi = split_hi_q;
  assign path_split_parent = split_parent_q;
  assign path_split_parent_idx = split_parent_idx_q;

  // copy-on-write sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cow_state_q <= C_IDLE;
      cow_need_q <= '0;
      alloc_q <= '0;
      replace_q <= '0;
    end else begin
      alloc_q <= '0;
      replace_q <= '0;
      if (seq_path_abort) begin
        cow_state_q <= C_IDLE;
      end else begin
        case (cow_state_q)
          C_IDLE: begin
            if (seq_path_cow_start) begin
              cow_need_q <= cow_need;
              cow_state_q <= C_REPLACE;
            end
          end

          C_REPLACE: begin
            if (cow_need_q == '0) begin
              cow_state_q <= C_IDLE;
            end else begin
              replace_q <= cow_need_q;
              cow_state_q <= C_ALLOC;
            end
          end

          C_ALLOC: begin
            alloc_q <= cow_need_q;
            cow_state_q <= C_ANSWER;
          end

          C_ANSWER: begin
            if (cow_answered) cow_state_q <= C_IDLE;
          end

          default: cow_state_q <= C_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((cow_state_q == C_REPLACE) && (cow_need_q != '0)) replace_index_q <= c_addr_q;
  end

  assign path_seq_alloc = alloc_q;
  assign path_seq_replace = replace_q;
  assign path_seq_replace_index = replace_index_q;

  // cache flags
  logic cow_apply;
  assign cow_apply = (cow_state_q == C_ANSWER) && cow_answered && !cow_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= '0;
      c_dirty_q <= '0;
      c_fresh_q <= '0;
    end else begin
      if (walk_probe) begin
        c_valid_q <= c_valid_q & ~evict_mask;
        c_dirty_q <= c_dirty_q & ~evict_mask;
      end
      if (walk_load) begin
        c_valid_q[walk_q] <= 1'b1;
        c_dirty_q[walk_q] <= 1'b0;
        c_fresh_q[walk_q] <= walk_ret_fresh;
      end
      if ((walk_state_q == W_LOAD) && walk_stale) c_valid_q <= c_valid_q & ~evict_mask;
      if ((probe_state_q == P_PUSH) && push_ready) c_dirty_q <= '0;
      if (cow_apply) begin
        for (int j = 1; j < LEVELS; j++) begin
          if (cow_need_q[j]) begin
            c_fresh_q[j] <= 1'b1;
            c_dirty_q[j] <= 1'b1;
            c_dirty_q[parent_level(LEVEL_W'(j), height)] <= 1'b1;
          end
        end
      end
      if (units_path_entry.valid) begin
        c_dirty_q[units_path_entry.level] <= 1'b1;
        if (units_path_entry.enter) begin
          c_valid_q[units_path_entry.level] <= 1'b1;
          c_fresh_q[units_path_entry.level] <= 1'b1;
        end
      end
      if (units_path_parent.valid) c_dirty_q[units_path_parent.level] <= 1'b1;
      if (slot_path_route.valid) c_dirty_q[slot_path_route.level] <= 1'b1;
      if (seq_path_flush && push_ready) c_dirty_q <= '0;
      if (join_path_flush && join_path_touched && push_ready) begin
        c_dirty_q <= '0;
        c_valid_q <= {{(LEVELS - 1) {1'b0}}, c_valid_q[0]};
      end
      if (seq_path_abort || batch_begin) begin
        c_valid_q <= '0;
        c_dirty_q <= '0;
      end
    end
  end

  // Cache contents and tags. A stale return is loaded as well, but its level is left invalid.
  always_ff @(posedge clk) begin
    if (walk_load) begin
      c_addr_q[walk_q] <= walk_ret_addr;
      c_node_q[walk_q] <= unpack_node(walk_ret_word, family);
      if (walk_q == '0) begin
        tag_vrf_q <= seq_path_vrf;
        tag_family_q <= seq_path_family;
        c_node_q[0].leaf <= ret_word_q[0].header.height == '0;
        c_lo_q[0] <= '0;
        c_hi_q[0] <= {1'b1, {KEY_W{1'b0}}};
      end else begin
        c_lo_q[walk_q] <= child_lo_q;
        c_hi_q[walk_q] <= child_hi_q;
      end
    end
    if (walk_state_q == W_IDX) begin
      c_idx_q[walk_q] <= ones_count(le_q);
      c_cpl_q[walk_q] <= span_length(diff_q);
    end
    if (cow_apply) begin
      for (int j = 1; j < LEVELS; j++) begin
        if (cow_need_q[j]) begin
          c_addr_q[j] <= alloc_index[j];
          c_node_q[parent_level(LEVEL_W'(j), height)].child[c_idx_q[parent_level(LEVEL_W'(j), height)]]
              <= alloc_index[j];
        end
      end
    end
    if (units_path_entry.valid) begin
      c_node_q[units_path_entry.level] <= units_path_entry.node;
      if (units_path_entry.addr_en) c_addr_q[units_path_entry.level] <= units_path_entry.addr;
      if (units_path_entry.span_en) begin
        c_lo_q[units_path_entry.level] <= units_path_entry.lo;
        c_hi_q[units_path_entry.level] <= units_path_entry.hi;
        c_cpl_q[units_path_entry.level] <= units_path_entry.cpl;
      end
      if (units_path_entry.idx_en) c_idx_q[units_path_entry.level] <= units_path_entry.idx;
    end
    if (units_path_parent.valid) begin
      c_node_q[units_path_parent.level] <= units_path_parent.node;
      if (units_path_parent.idx_en) c_idx_q[units_path_parent.level] <= units_path_parent.idx;
    end
    if (slot_path_route.valid) c_node_q[slot_path_route.level].result[slot_path_route.slot] <= slot_path_route.route;
  end

  assign path_units_node = c_node_q;
  assign path_units_addr = c_addr_q;
  assign path_units_idx = c_idx_q;

  // views for the separator removal
  wide_node_t sep_node_q;
  wide_node_t sep_level_node_q;
  logic [SPAN_W-1:0] sep_level_hi_q;

  always_comb begin
    for (int j = 0; j < LEVELS; j++) path_units_route[j] = c_node_q[j].result[slot_index(c_idx_q[j])];
  end

  always_ff @(posedge clk) begin
    sep_node_q <= c_node_q[level_index(sep_path_sep_level)];
    sep_level_node_q <= c_node_q[level_index(sep_path_level)];
    sep_level_hi_q <= c_hi_q[level_index(sep_path_level)];
  end

  assign path_sep_node = sep_node_q;
  assign path_sep_level_node = sep_level_node_q;
  assign path_sep_level_hi = sep_level_hi_q;

  // views for the slot pass
  wide_node_t slot_node_q;
  logic [SPAN_W-1:0] slot_lo_q;
  logic [SPAN_W-1:0] slot_hi_q;
  span_cpl_t slot_cpl_q;
  logic [SLOT_IDX_W-1:0] slot_cover_idx_q;
  logic slot_cover_valid_q;
  logic [PLEN_W-1:0] slot_cover_length_q;

  always_ff @(posedge clk) begin
    if (slot_path_issue) begin
      slot_node_q <= c_node_q[level_index(slot_path_level)];
      slot_lo_q <= c_lo_q[level_index(slot_path_level)];
      slot_hi_q <= c_hi_q[level_index(slot_path_level)];
      slot_cpl_q <= c_cpl_q[level_index(slot_path_level)];
    end
    slot_cover_idx_q <= c_idx_q[level_index(slot_path_cover_level)];
    slot_cover_valid_q <= c_node_q[level_index(slot_path_cover_level)].result[slot_index(c_idx_q[level_index(slot_path_cover_level)])].valid;
    slot_cover_length_q <= c_node_q[level_index(slot_path_cover_level)].result[slot_index(c_idx_q[level_index(slot_path_cover_level)])].length;
  end

  assign path_slot_node = slot_node_q;
  assign path_slot_lo = slot_lo_q;
  assign path_slot_hi = slot_hi_q;
  assign path_slot_cpl = slot_cpl_q;
  assign path_slot_cover_idx = slot_cover_idx_q;
  assign path_slot_cover_valid = slot_cover_valid_q;
  assign path_slot_cover_length = slot_cover_length_q;

endmodule
