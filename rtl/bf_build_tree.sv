module bf_build_tree
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic op_valid,
  input  route_op_t op,
  input  logic op_high,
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
  input  logic [LEVELS-1:0] retired_alloc,
  input  logic [LEVELS-1:0][PTR_W-1:0] retired_alloc_index,
  output logic [LEVELS-1:0] replace,
  output logic [LEVELS-1:0][PTR_W-1:0] replace_index,
  output logic root_touched,
  output logic [VRF_W-1:0] root_touched_vrf,
  output logic root_touched_family
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_EVENT,
    ST_MERGE_POS,
    ST_MERGE_PUT,
    ST_RUN_OPEN,
    ST_PASS,
    ST_WALK,
    ST_ACTION,
    ST_COW,
    ST_INSERT,
    ST_SLOT,
    ST_SEPARATOR,
    ST_PASS_END,
    ST_UNDERFLOW,
    ST_FLUSH,
    ST_FAIL
  } state_e;

  state_e state_q;
  state_e cow_return_q;

  route_op_t op_q;
  logic [KEY_W-1:0] last_q;
  logic [1:0] pass_q;
  fail_reason_e fail_q;
  logic op_done_q;
  fail_reason_e op_fail_q;
  logic root_touched_q;
  logic op_active_q;
  fail_reason_e fail_hold_q;

  // sorted endpoint events and the leaf run they merge into
  route_op_t event_q;
  logic event_high_q;
  logic [KEY_W-1:0] event_key_q;
  logic event_pending_q;
  logic draining_q;
  logic run_open_q;
  logic run_pass_q;
  logic [KEY_W-1:0] run_key_q;
  wide_node_t run_leaf_q;
  logic [LEVEL_W-1:0] run_level_q;
  logic [SPAN_W-1:0] run_lo_q;
  logic [SPAN_W-1:0] run_hi_q;
  logic [WIDE_KEYS-1:0] merge_le_q;
  logic [WIDE_KEYS-1:0] merge_eq_q;
  logic merge_lo_eq_q;
  logic [SLOT_IDX_W-1:0] merge_pos_q;
  logic merge_present_q;
  logic merge_write_q;

  // An add inserts both endpoints and then places its result along both boundary paths. A delete
  // clears its result along both paths first and then removes the endpoints that no longer separate.
  pass_kind_e pass_kind;
  logic [KEY_W-1:0] pass_key;
  logic second_slot_pass;
  always_comb begin
    pass_kind = PASS_SLOT;
    pass_key = op_q.low;
    second_slot_pass = 1'b0;
    if (!op_q.remove) begin
      case (pass_q)
        2'd0: pass_kind = PASS_INSERT;
        2'd1: begin
          pass_kind = PASS_INSERT;
          pass_key = op_q.high;
        end
        2'd2: pass_kind = PASS_SLOT;
        default: begin
          pass_key = last_q;
          second_slot_pass = 1'b1;
        end
      endcase
    end else begin
      case (pass_q)
        2'd0: pass_kind = PASS_SLOT;
        2'd1: begin
          pass_key = last_q;
          second_slot_pass = 1'b1;
        end
        2'd2: pass_kind = PASS_REMOVE;
        default: begin
          pass_kind = PASS_REMOVE;
          pass_key = op_q.high;
        end
      endcase
    end
    if (run_pass_q) begin
      pass_kind = PASS_INSERT;
      pass_key = run_key_q;
      second_slot_pass = 1'b0;
    end
  end

  // unit wiring
  logic abort;
  logic path_seq_walk_skip;
  logic path_seq_walk_done;
  logic path_seq_present;
  logic [WIDE_KEYS-1:0] path_slot_le;
  logic [WIDE_KEYS-1:0] path_slot_eq;
  logic path_seq_cow_done;
  logic path_seq_fail;
  fail_reason_e path_seq_fail_reason;
  logic path_seq_flush_ready;
  logic join_path_flush;
  logic join_path_touched;
  logic path_join_flush_ready;
  logic [LEVELS-1:0] path_wq_push;
  logic [PTR_W-1:0] path_wq_root_addr;
  logic path_wq_family;
  logic [LEVELS-1:0] wq_units_full;
  logic [LEVELS-1:0] wq_units_near_full;
  logic [LEVELS-1:0] wq_path_empty;
  logic path_seq_root_touched;
  logic shift_path_probe;
  logic shift_path_drain;
  logic [KEY_W-1:0] shift_path_probe_key;
  logic path_shift_probe_done;
  logic [LEVELS-1:0][WQ_DEPTH-1:0] wq_path_match;
  logic [LEVELS-1:0][WQ_DEPTH-1:0] path_wq_select;
  node_t wq_path_word [LEVELS];
  logic [LEVELS-1:0] path_units_ret_valid;
  logic [LEVELS-1:0][PTR_W-1:0] path_units_ret_addr;
  node_t path_units_ret_word [LEVELS];
  logic [LEVELS-1:0] seq_units_ret_fresh;
  logic [LEVELS-1:0] path_seq_ret_take;
  logic [LEVELS-1:0] path_seq_alloc;
  logic [LEVELS-1:0] path_seq_replace;
  logic [LEVELS-1:0][PTR_W-1:0] path_seq_replace_index;
  path_write_t units_path_entry;
  path_parent_t units_path_parent;
  path_route_t slot_path_route;
  wide_node_t path_units_node [LEVELS];
  logic [LEVELS-1:0][PTR_W-1:0] path_units_addr;
  logic [LEVELS-1:0][SPAN_W-1:0] path_units_lo;
  logic [LEVELS-1:0][SPAN_W-1:0] path_units_hi;
  logic [LEVELS-1:0][SLOT_IDX_W-1:0] path_units_idx;
  span_cpl_t [LEVELS-1:0] path_slot_cpl;

  logic slot_seq_done;
  logic slot_seq_removed;
  path_write_t slot_path_write;

  logic sep_seq_done;
  logic sep_seq_removed;
  logic sep_path_probe;
  logic sep_path_drain;
  logic [KEY_W-1:0] sep_path_probe_key;
  path_write_t sep_path_entry;

  logic split_seq_done;
  logic split_seq_fail;
  fail_reason_e split_seq_fail_reason;
  logic split_shift_start;
  logic [LEVEL_W-1:0] split_shift_level;
  wide_node_t split_shift_over;
  logic [SLOT_IDX_W-1:0] split_shift_over_idx;
  logic [LEVELS-1:0] split_seq_alloc;
  logic [LEVELS-1:0] split_seq_replace;
  logic [LEVELS-1:0][PTR_W-1:0] split_seq_replace_index;
  path_write_t split_path_entry;
  path_parent_t split_path_parent;
  node_push_t split_wq_push;

  logic shift_units_done;
  sibling_outcome_e shift_units_outcome;
  wide_node_t shift_units_sibling;
  logic [PTR_W-1:0] shift_units_sibling_addr;
  logic shift_units_right;
  logic [SLOT_IDX_W-1:0] shift_units_sibling_slot;
  logic [KEY_W-1:0] shift_units_separator;
  logic [SPAN_W-1:0] shift_units_sibling_lo;
  logic [SPAN_W-1:0] shift_units_sibling_hi;
  route_t shift_units_path_span_result;
  route_t shift_units_sibling_span_result;
  wide_node_t shift_join_path_node;
  logic [PTR_W-1:0] shift_join_path_addr;
  logic [SPAN_W-1:0] shift_join_path_lo;
  logic [SPAN_W-1:0] shift_join_path_hi;
  wide_node_t shift_join_parent;
  logic [SLOT_IDX_W-1:0] shift_join_path_slot;
  logic [LEVELS-1:0] shift_seq_alloc;
  logic [LEVELS-1:0] shift_seq_replace;
  logic [LEVELS-1:0][PTR_W-1:0] shift_seq_replace_index;
  logic shift_seq_fail;
  path_write_t shift_path_entry;
  path_parent_t shift_path_parent;
  node_push_t shift_wq_push;

  logic join_seq_done;
  logic join_shift_start;
  logic [LEVEL_W-1:0] join_shift_level;
  logic [LEVELS-1:0] join_seq_replace;
  logic [LEVELS-1:0][PTR_W-1:0] join_seq_replace_index;
  logic join_seq_replace_abandon;
  path_write_t join_path_entry;
  path_parent_t join_path_parent;

  // merged leaf of the open run, written back a cycle after each merge
  path_write_t merge_path_entry;
  always_comb begin
    merge_path_entry = '{default: '0};
    merge_path_entry.valid = merge_write_q;
    merge_path_entry.level = run_level_q;
    merge_path_entry.node = run_leaf_q;
  end

  // at most one unit writes the cache or pushes a node in a cycle
  node_push_t units_wq_push;
  always_comb begin
    units_path_entry = slot_path_write;
    if (merge_path_entry.valid) units_path_entry = merge_path_entry;
    if (split_path_entry.valid) units_path_entry = split_path_entry;
    if (shift_path_entry.valid) units_path_entry = shift_path_entry;
    if (join_path_entry.valid) units_path_entry = join_path_entry;
    if (sep_path_entry.valid) units_path_entry = sep_path_entry;
    units_path_parent = split_path_parent;
    if (shift_path_parent.valid) units_path_parent = shift_path_parent;
    if (join_path_parent.valid) units_path_parent = join_path_parent;
    units_wq_push = split_wq_push;
    if (shift_wq_push.valid) units_wq_push = shift_wq_push;
  end

  assign abort = state_q == ST_FAIL;

  // Endpoint 0 is never stored, so its insert or removal has nothing to do. The runs have merged every
  // endpoint of an add before its op starts, and they all stay until a delete of this batch runs, so
  // until then the op's own inserts are left out.
  logic removed_q;
  logic pass_skip;
  assign pass_skip = ((pass_kind != PASS_SLOT) && (pass_key == '0))
      || ((pass_kind == PASS_INSERT) && !run_pass_q && !removed_q);

  // walk, path cache, probes and copy on write
  bf_build_tree_path u_path (
    .clk(clk),
    .rst_n(rst_n),
    .batch_begin(batch_begin),
    .shadow_epoch(shadow_epoch),
    .seq_path_vrf(op_q.vrf),
    .seq_path_family(op_q.family),
    .seq_path_key(pass_key),
    .seq_path_abort(abort),
    .seq_path_walk_start((state_q == ST_PASS) && !pass_skip),
    .seq_path_skip_cached_leaf(second_slot_pass),
    .path_seq_walk_skip(path_seq_walk_skip),
    .path_seq_walk_done(path_seq_walk_done),
    .path_seq_present(path_seq_present),
    .path_slot_le(path_slot_le),
    .path_slot_eq(path_slot_eq),
    .seq_path_cow_start(((state_q == ST_ACTION) && (pass_kind == PASS_INSERT) && (!path_seq_present || run_pass_q))
        || (state_q == ST_PASS_END)),
    .seq_path_cow_force(state_q == ST_ACTION),
    .path_seq_cow_done(path_seq_cow_done),
    .path_seq_fail(path_seq_fail),
    .path_seq_fail_reason(path_seq_fail_reason),
    .seq_path_flush(state_q == ST_FLUSH),
    .path_seq_flush_ready(path_seq_flush_ready),
    .join_path_flush(join_path_flush),
    .join_path_touched(join_path_touched),
    .path_join_flush_ready(path_join_flush_ready),
    .path_wq_push(path_wq_push),
    .path_wq_root_addr(path_wq_root_addr),
    .path_wq_family(path_wq_family),
    .wq_path_full(wq_units_full),
    .wq_path_empty(wq_path_empty),
    .path_seq_root_touched(path_seq_root_touched),
    .shift_path_probe(shift_path_probe || sep_path_probe),
    .shift_path_drain(shift_path_drain || sep_path_drain),
    .shift_path_probe_key((state_q == ST_SEPARATOR) ? sep_path_probe_key : shift_path_probe_key),
    .path_shift_probe_done(path_shift_probe_done),
    .probe(probe),
    .probe_taken(probe_taken),
    .probe_return(probe_return),
    .wq_path_match(wq_path_match),
    .path_wq_select(path_wq_select),
    .wq_path_word(wq_path_word),
    .path_units_ret_valid(path_units_ret_valid),
    .path_units_ret_addr(path_units_ret_addr),
    .path_units_ret_word(path_units_ret_word),
    .seq_path_ret_fresh(seq_units_ret_fresh),
    .path_seq_ret_take(path_seq_ret_take),
    .path_seq_alloc(path_seq_alloc),
    .path_seq_replace(path_seq_replace),
    .path_seq_replace_index(path_seq_replace_index),
    .alloc_valid(alloc_valid),
    .alloc_ok(alloc_ok),
    .alloc_index(alloc_index),
    .units_path_entry(units_path_entry),
    .units_path_parent(units_path_parent),
    .slot_path_route(slot_path_route),
    .path_units_node(path_units_node),
    .path_units_addr(path_units_addr),
    .path_units_lo(path_units_lo),
    .path_units_hi(path_units_hi),
    .path_units_idx(path_units_idx),
    .path_slot_cpl(path_slot_cpl)
  );

  // slot pass and endpoint removal
  bf_build_tree_slot u_slot (
    .clk(clk),
    .rst_n(rst_n),
    .seq_slot_remove(op_q.remove),
    .seq_slot_family(op_q.family),
    .seq_slot_low(op_q.low),
    .seq_slot_high(op_q.high),
    .seq_slot_result(op_q.result),
    .seq_slot_cover(op_q.cover_result),
    .seq_slot_key(pass_key),
    .seq_slot_abort(abort),
    .seq_slot_start((state_q == ST_ACTION) && (pass_kind == PASS_SLOT)),
    .seq_slot_remove_start((state_q == ST_ACTION) && (pass_kind == PASS_REMOVE)),
    .slot_seq_done(slot_seq_done),
    .slot_seq_removed(slot_seq_removed),
    .path_units_node(path_units_node),
    .path_units_lo(path_units_lo),
    .path_units_hi(path_units_hi),
    .path_units_idx(path_units_idx),
    .path_slot_cpl(path_slot_cpl),
    .path_slot_le(path_slot_le),
    .path_slot_eq(path_slot_eq),
    .slot_path_write(slot_path_write),
    .slot_path_route(slot_path_route)
  );

  // separator removal above the leaf
  bf_build_tree_sep u_sep (
    .clk(clk),
    .rst_n(rst_n),
    .seq_sep_family(op_q.family),
    .seq_sep_key(pass_key),
    .seq_sep_abort(abort),
    .seq_sep_start((state_q == ST_SEPARATOR) && !slot_seq_removed),
    .sep_seq_done(sep_seq_done),
    .sep_seq_removed(sep_seq_removed),
    .sep_path_probe(sep_path_probe),
    .sep_path_drain(sep_path_drain),
    .sep_path_probe_key(sep_path_probe_key),
    .path_sep_probe_done(path_shift_probe_done),
    .path_units_ret_valid(path_units_ret_valid),
    .path_units_ret_addr(path_units_ret_addr),
    .path_units_ret_word(path_units_ret_word),
    .path_units_node(path_units_node),
    .path_units_lo(path_units_lo),
    .path_units_hi(path_units_hi),
    .path_units_idx(path_units_idx),
    .sep_path_entry(sep_path_entry)
  );

  // key insertion, two-way and three-way splits
  bf_build_tree_split u_split (
    .clk(clk),
    .rst_n(rst_n),
    .seq_split_family(op_q.family),
    .seq_split_key(pass_key),
    .seq_split_abort(abort),
    .seq_split_start((state_q == ST_COW) && path_seq_cow_done && (cow_return_q == ST_INSERT)),
    .split_seq_done(split_seq_done),
    .split_seq_fail(split_seq_fail),
    .split_seq_fail_reason(split_seq_fail_reason),
    .path_units_node(path_units_node),
    .path_units_addr(path_units_addr),
    .path_units_lo(path_units_lo),
    .path_units_hi(path_units_hi),
    .path_units_idx(path_units_idx),
    .seq_units_ret_fresh(seq_units_ret_fresh),
    .split_shift_start(split_shift_start),
    .split_shift_level(split_shift_level),
    .split_shift_over(split_shift_over),
    .split_shift_over_idx(split_shift_over_idx),
    .shift_units_done(shift_units_done),
    .shift_units_outcome(shift_units_outcome),
    .shift_units_sibling(shift_units_sibling),
    .shift_units_sibling_addr(shift_units_sibling_addr),
    .shift_units_right(shift_units_right),
    .shift_units_sibling_slot(shift_units_sibling_slot),
    .shift_units_separator(shift_units_separator),
    .shift_units_sibling_lo(shift_units_sibling_lo),
    .shift_units_sibling_hi(shift_units_sibling_hi),
    .shift_units_path_span_result(shift_units_path_span_result),
    .shift_units_sibling_span_result(shift_units_sibling_span_result),
    .split_seq_alloc(split_seq_alloc),
    .split_seq_replace(split_seq_replace),
    .split_seq_replace_index(split_seq_replace_index),
    .alloc_valid(alloc_valid),
    .alloc_ok(alloc_ok),
    .alloc_index(alloc_index),
    .split_path_entry(split_path_entry),
    .split_path_parent(split_path_parent),
    .split_wq_push(split_wq_push),
    .wq_units_near_full(wq_units_near_full)
  );

  // sibling probe and shift
  bf_build_tree_shift u_shift (
    .clk(clk),
    .rst_n(rst_n),
    .seq_shift_family(op_q.family),
    .seq_shift_abort(abort),
    .split_shift_start(split_shift_start),
    .split_shift_level(split_shift_level),
    .split_shift_over(split_shift_over),
    .split_shift_over_idx(split_shift_over_idx),
    .join_shift_start(join_shift_start),
    .join_shift_level(join_shift_level),
    .shift_units_done(shift_units_done),
    .shift_units_outcome(shift_units_outcome),
    .shift_units_sibling(shift_units_sibling),
    .shift_units_sibling_addr(shift_units_sibling_addr),
    .shift_units_right(shift_units_right),
    .shift_units_sibling_slot(shift_units_sibling_slot),
    .shift_units_separator(shift_units_separator),
    .shift_units_sibling_lo(shift_units_sibling_lo),
    .shift_units_sibling_hi(shift_units_sibling_hi),
    .shift_units_path_span_result(shift_units_path_span_result),
    .shift_units_sibling_span_result(shift_units_sibling_span_result),
    .shift_join_path_node(shift_join_path_node),
    .shift_join_path_addr(shift_join_path_addr),
    .shift_join_path_lo(shift_join_path_lo),
    .shift_join_path_hi(shift_join_path_hi),
    .shift_join_parent(shift_join_parent),
    .shift_join_path_slot(shift_join_path_slot),
    .shift_path_probe(shift_path_probe),
    .shift_path_drain(shift_path_drain),
    .shift_path_probe_key(shift_path_probe_key),
    .path_shift_probe_done(path_shift_probe_done),
    .path_units_ret_valid(path_units_ret_valid),
    .path_units_ret_addr(path_units_ret_addr),
    .path_units_ret_word(path_units_ret_word),
    .seq_units_ret_fresh(seq_units_ret_fresh),
    .shift_seq_alloc(shift_seq_alloc),
    .shift_seq_replace(shift_seq_replace),
    .shift_seq_replace_index(shift_seq_replace_index),
    .shift_seq_fail(shift_seq_fail),
    .alloc_valid(alloc_valid),
    .alloc_ok(alloc_ok),
    .alloc_index(alloc_index),
    .path_units_node(path_units_node),
    .path_units_addr(path_units_addr),
    .path_units_lo(path_units_lo),
    .path_units_hi(path_units_hi),
    .path_units_idx(path_units_idx),
    .shift_path_entry(shift_path_entry),
    .shift_path_parent(shift_path_parent),
    .shift_wq_push(shift_wq_push),
    .wq_units_full(wq_units_full)
  );

  // underfull nodes after an endpoint removal
  bf_build_tree_join u_join (
    .clk(clk),
    .rst_n(rst_n),
    .seq_join_family(op_q.family),
    .seq_join_abort(abort),
    .seq_join_start((state_q == ST_COW) && path_seq_cow_done && (cow_return_q == ST_UNDERFLOW)),
    .join_seq_done(join_seq_done),
    .path_units_node(path_units_node),
    .path_units_addr(path_units_addr),
    .path_units_idx(path_units_idx),
    .join_shift_start(join_shift_start),
    .join_shift_level(join_shift_level),
    .shift_units_done(shift_units_done),
    .shift_units_outcome(shift_units_outcome),
    .shift_units_sibling(shift_units_sibling),
    .shift_units_sibling_addr(shift_units_sibling_addr),
    .shift_units_right(shift_units_right),
    .shift_units_sibling_slot(shift_units_sibling_slot),
    .shift_units_separator(shift_units_separator),
    .shift_units_sibling_lo(shift_units_sibling_lo),
    .shift_units_sibling_hi(shift_units_sibling_hi),
    .shift_units_path_span_result(shift_units_path_span_result),
    .shift_units_sibling_span_result(shift_units_sibling_span_result),
    .shift_join_path_node(shift_join_path_node),
    .shift_join_path_addr(shift_join_path_addr),
    .shift_join_path_lo(shift_join_path_lo),
    .shift_join_path_hi(shift_join_path_hi),
    .shift_join_parent(shift_join_parent),
    .shift_join_path_slot(shift_join_path_slot),
    .join_seq_replace(join_seq_replace),
    .join_seq_replace_index(join_seq_replace_index),
    .join_seq_replace_abandon(join_seq_replace_abandon),
    .join_path_entry(join_path_entry),
    .join_path_parent(join_path_parent),
    .join_path_flush(join_path_flush),
    .join_path_touched(join_path_touched),
    .path_join_flush_ready(path_join_flush_ready)
  );

  // write queues
  bf_build_tree_wq u_wq (
    .clk(clk),
    .rst_n(rst_n),
    .seq_wq_family(op_q.family),
    .path_wq_push(path_wq_push),
    .path_wq_root_addr(path_wq_root_addr),
    .path_wq_family(path_wq_family),
    .path_units_node(path_units_node),
    .path_units_addr(path_units_addr),
    .units_wq_push(units_wq_push),
    .wq_units_full(wq_units_full),
    .wq_units_near_full(wq_units_near_full),
    .wq_path_empty(wq_path_empty),
    .write(write),
    .write_done(write_done),
    .probe_return(probe_return),
    .wq_path_match(wq_path_match),
    .path_wq_select(path_wq_select),
    .wq_path_word(wq_path_word)
  );

  // nodes allocated in this batch are written in place
  // only the returns that the path takes are looked up
  assign seq_units_ret_fresh[0] = 1'b0;
  for (genvar j = 1; j < LEVELS; j++) begin : g_fresh
    bf_build_tree_fresh #(
      .LEVEL(j)
    ) u_fresh (
      .clk(clk),
      .rst_n(rst_n),
      .batch_begin(batch_begin),
      .lookup(path_seq_ret_take[j]),
      .lookup_index(probe_return[j].addr),
      .fresh(seq_units_ret_fresh[j]),
      .set(alloc_valid[j] && alloc_ok[j]),
      .set_index(alloc_index[j]),
      .clear(retired_alloc[j]),
      .clear_index(retired_alloc_index[j])
    );
  end

  // first failure of the op
  logic unit_fail;
  fail_reason_e unit_fail_reason;
  always_comb begin
    unit_fail = path_seq_fail || split_seq_fail || shift_seq_fail;
    unit_fail_reason = FAIL_POOL;
    if (split_seq_fail) unit_fail_reason = split_seq_fail_reason;
    if (path_seq_fail) unit_fail_reason = path_seq_fail_reason;
  end

  // route ops wait here from their high endpoint's merge until the open run ends
  logic queue_push;
  logic queue_pop;
  logic queue_full;
  logic queue_empty;
  route_op_t queue_head;
  logic [$clog2(OP_QUEUE_DEPTH):0] queue_count;
  bf_fifo #(
    .WIDTH($bits(route_op_t)),
    .DEPTH(OP_QUEUE_DEPTH)
  ) u_queue (
    .clk(clk),
    .rst_n(rst_n),
    .push(queue_push),
    .push_data(event_q),
    .full(queue_full),
    .pop(queue_pop),
    .pop_data(queue_head),
    .empty(queue_empty),
    .count(queue_count)
  );

  logic merge_fits;
  assign merge_fits = int'(run_leaf_q.count) < max_keys(op_q.family);

  logic event_take;
  logic run_start;
  logic fail_held;
  assign fail_held = fail_hold_q != FAIL_NONE;
  assign op_ready = (state_q == ST_IDLE) && !batch_begin && !draining_q && !event_pending_q && !queue_full;
  assign event_take = op_valid && op_ready;
  assign queue_push = event_high_q && !fail_held
      && (((state_q == ST_EVENT) && (event_q.remove || (event_key_q == '0)))
          || ((state_q == ST_MERGE_PUT) && (merge_present_q || merge_fits))
          || (state_q == ST_RUN_OPEN));
  assign queue_pop = (state_q == ST_IDLE) && !batch_begin && draining_q && !queue_empty;

  assign run_start = (state_q == ST_EVENT) && !fail_held && !event_q.remove && (event_key_q != '0) && !run_open_q;

  // the event lies in the open run's leaf
  logic run_holds;
  assign run_holds = run_open_q && (event_q.vrf == op_q.vrf) && (event_q.family == op_q.family)
      && (run_lo_q <= {1'b0, event_key_q}) && ({1'b0, event_key_q} < run_hi_q);

  // sequencer
  logic [1:0] pass_next;
  state_e pass_end_state;
  assign pass_next = pass_q + 1'b1;
  assign pass_end_state = (pass_q == 2'd3) ? ST_FLUSH : ST_PASS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      cow_return_q <= ST_IDLE;
      pass_q <= '0;
      fail_q <= FAIL_NONE;
      op_done_q <= 1'b0;
      op_fail_q <= FAIL_NONE;
      root_touched_q <= 1'b0;
      op_active_q <= 1'b0;
      fail_hold_q <= FAIL_NONE;
      event_pending_q <= 1'b0;
      draining_q <= 1'b0;
      run_open_q <= 1'b0;
      run_pass_q <= 1'b0;
      merge_write_q <= 1'b0;
      removed_q <= 1'b0;
    end else begin
      op_done_q <= 1'b0;
      root_touched_q <= path_seq_root_touched;
      merge_write_q <= 1'b0;

      if (queue_pop && queue_head.remove) removed_q <= 1'b1;

      if (batch_begin) begin
        removed_q <= 1'b0;
        fail_hold_q <= FAIL_NONE;
        event_pending_q <= 1'b0;
        draining_q <= 1'b0;
        run_open_q <= 1'b0;
        run_pass_q <= 1'b0;
      end

      // the first failure of a batch is the one reported
      if (unit_fail && (state_q != ST_FAIL)) begin
        fail_q <= unit_fail_reason;
        state_q <= ST_FAIL;
      end else begin
        case (state_q)
          // Queued ops run once the run has ended. A failed batch answers each of them at once.
          ST_IDLE: begin
            if (queue_pop) begin
              if (fail_held) begin
                op_done_q <= 1'b1;
                op_fail_q <= fail_hold_q;
              end else begin
                op_active_q <= 1'b1;
                pass_q <= '0;
                state_q <= ST_PASS;
              end
            end else if (draining_q) begin
              draining_q <= 1'b0;
              if (event_pending_q) begin
                event_pending_q <= 1'b0;
                state_q <= ST_EVENT;
              end
            end else if (event_take) begin
              state_q <= ST_EVENT;
            end else if (!batch_begin && (run_open_q || !queue_empty)) begin
              run_open_q <= 1'b0;
              draining_q <= 1'b1;
              state_q <= ST_FLUSH;
            end
          end

          // deletes leave their endpoints to their own op, and endpoint 0 is never stored
          ST_EVENT: begin
            if (fail_held) begin
              op_done_q <= event_high_q;
              op_fail_q <= fail_hold_q;
              state_q <= ST_IDLE;
            end else if (event_q.remove || (event_key_q == '0)) begin
              state_q <= ST_IDLE;
            end else if (run_holds) begin
              state_q <= ST_MERGE_POS;
            end else if (run_open_q) begin
              run_open_q <= 1'b0;
              draining_q <= 1'b1;
              event_pending_q <= 1'b1;
              state_q <= ST_FLUSH;
            end else begin
              run_key_q <= event_key_q;
              run_pass_q <= 1'b1;
              state_q <= ST_PASS;
            end
          end

          ST_MERGE_POS: begin
            state_q <= ST_MERGE_PUT;
          end

          // a key that finds the leaf full goes through the insert pass and its splits
          ST_MERGE_PUT: begin
            if (merge_present_q) begin
              state_q <= ST_IDLE;
            end else if (merge_fits) begin
              merge_write_q <= 1'b1;
              state_q <= ST_IDLE;
            end else begin
              run_key_q <= event_key_q;
              run_pass_q <= 1'b1;
              state_q <= ST_PASS;
            end
          end

          ST_RUN_OPEN: begin
            run_pass_q <= 1'b0;
            run_open_q <= 1'b1;
            state_q <= ST_IDLE;
          end

          ST_PASS: begin
            if (pass_skip) begin
              pass_q <= pass_next;
              state_q <= pass_end_state;
            end else begin
              state_q <= ST_WALK;
            end
          end

          ST_WALK: begin
            if (path_seq_walk_skip) begin
              pass_q <= pass_next;
              state_q <= pass_end_state;
            end else if (path_seq_walk_done) begin
              state_q <= ST_ACTION;
            end
          end

          // the run's first key copies the path even when the key is already there
          ST_ACTION: begin
            if (pass_kind != PASS_INSERT) begin
              state_q <= ST_SLOT;
            end else if (path_seq_present && run_pass_q) begin
              cow_return_q <= ST_RUN_OPEN;
              state_q <= ST_COW;
            end else if (path_seq_present) begin
              pass_q <= pass_next;
              state_q <= pass_end_state;
            end else begin
              cow_return_q <= ST_INSERT;
              state_q <= ST_COW;
            end
          end

          ST_COW: begin
            if (path_seq_cow_done) begin
              if (cow_return_q == ST_PASS) begin
                pass_q <= pass_next;
                state_q <= pass_end_state;
              end else begin
                state_q <= cow_return_q;
              end
            end
          end

          ST_SLOT: begin
            if (slot_seq_done) state_q <= (pass_kind == PASS_REMOVE) ? ST_SEPARATOR : ST_PASS_END;
          end

          ST_SEPARATOR: begin
            if (slot_seq_removed || sep_seq_done) state_q <= ST_PASS_END;
          end

          ST_PASS_END: begin
            cow_return_q <= ((pass_kind == PASS_REMOVE) && (slot_seq_removed || sep_seq_removed)) ? ST_UNDERFLOW
                : ST_PASS;
            state_q <= ST_COW;
          end

          ST_INSERT: begin
            if (split_seq_done) begin
              if (run_pass_q) begin
                state_q <= ST_RUN_OPEN;
              end else begin
                pass_q <= pass_next;
                state_q <= pass_end_state;
              end
            end
          end

          ST_UNDERFLOW: begin
            if (join_seq_done) begin
              pass_q <= pass_next;
              state_q <= pass_end_state;
            end
          end

          // an op or a run ends when every dirty cached node is queued
          ST_FLUSH: begin
            if (path_seq_flush_ready) begin
              if (op_active_q) begin
                op_done_q <= 1'b1;
                op_fail_q <= FAIL_NONE;
              end
              op_active_q <= 1'b0;
              state_q <= ST_IDLE;
            end
          end

          // The rest of the batch is answered with this failure. An event whose run failed is taken up
          // again, so that its op is answered as well.
          ST_FAIL: begin
            if (op_active_q) begin
              op_done_q <= 1'b1;
              op_fail_q <= fail_q;
            end
            if (run_pass_q) event_pending_q <= 1'b1;
            op_active_q <= 1'b0;
            if (!fail_held) fail_hold_q <= fail_q;
            run_open_q <= 1'b0;
            run_pass_q <= 1'b0;
            draining_q <= 1'b1;
            state_q <= ST_IDLE;
          end

          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

  // event, op and run capture
  always_ff @(posedge clk) begin
    if (event_take) begin
      event_q <= op;
      event_high_q <= op_high;
      event_key_q <= op_high ? op.high : op.low;
    end
    if (queue_pop) op_q <= queue_head;
    if (run_start) op_q <= event_q;
    if ((state_q == ST_PASS) && (pass_q == 2'd0) && !run_pass_q) last_q <= op_q.high - 1'b1;
    if (state_q == ST_RUN_OPEN) begin
      run_leaf_q <= path_units_node[leaf_level_of(path_units_node[0].height)];
      run_level_q <= leaf_level_of(path_units_node[0].height);
      run_lo_q <= path_units_lo[leaf_level_of(path_units_node[0].height)];
      run_hi_q <= path_units_hi[leaf_level_of(path_units_node[0].height)];
    end
    // the compares are made for every event and used only when it lies in the run
    if (state_q == ST_EVENT) begin
      merge_le_q <= keys_le(run_leaf_q, event_key_q);
      merge_eq_q <= keys_eq(run_leaf_q, event_key_q);
      merge_lo_eq_q <= run_lo_q == {1'b0, event_key_q};
    end
    if (state_q == ST_MERGE_POS) begin
      merge_pos_q <= ones_count(merge_le_q);
      merge_present_q <= (|merge_eq_q) || merge_lo_eq_q;
    end
    if ((state_q == ST_MERGE_PUT) && !merge_present_q && merge_fits)
      run_leaf_q <= insert_key(run_leaf_q, merge_pos_q, event_key_q);
  end

  assign op_done = op_done_q;
  assign op_fail = op_fail_q;
  assign engine_idle = (state_q == ST_IDLE) && (&wq_path_empty) && !run_open_q && !draining_q && queue_empty
      && !merge_write_q;
  assign alloc = path_seq_alloc | split_seq_alloc | shift_seq_alloc;
  assign replace = path_seq_replace | split_seq_replace | shift_seq_replace | join_seq_replace;
  always_comb begin
    for (int j = 0; j < LEVELS; j++) begin
      replace_index[j] = ({PTR_W{path_seq_replace[j]}} & path_seq_replace_index[j])
          | ({PTR_W{split_seq_replace[j]}} & split_seq_replace_index[j])
          | ({PTR_W{shift_seq_replace[j]}} & shift_seq_replace_index[j])
          | ({PTR_W{join_seq_replace[j]}} & join_seq_replace_index[j]);
    end
  end
  assign root_touched = root_touched_q;
  assign root_touched_vrf = op_q.vrf;
  assign root_touched_family = op_q.family;

endmodule
