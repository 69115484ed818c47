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

  // unit wiring
  route_op_t seq_units_op;
  logic [KEY_W-1:0] seq_units_key;
  logic abort;
  logic seq_path_walk_start;
  logic seq_path_skip_cached_leaf;
  logic seq_path_cow_start;
  logic seq_path_cow_force;
  logic seq_path_flush;
  logic seq_slot_start;
  logic seq_slot_remove_start;
  logic seq_sep_start;
  logic seq_sep_active;
  logic seq_split_start;
  logic seq_join_start;
  path_write_t merge_path_entry;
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
  logic [LEVELS-1:1][PTR_W-1:0] path_units_ret_edge_expect;
  route_t [LEVELS-1:1] path_units_ret_edge_result;
  logic [LEVELS-1:0] seq_units_ret_fresh;
  logic [LEVELS-1:0] path_seq_ret_take;
  logic shift_path_level_load;
  logic [LEVEL_W-1:0] shift_path_level;
  wide_node_t path_shift_node;
  logic [PTR_W-1:0] path_shift_addr;
  logic [SPAN_W-1:0] path_shift_lo;
  logic [SPAN_W-1:0] path_shift_hi;
  logic [LEVEL_W-1:0] path_shift_parent_level;
  wide_node_t path_shift_parent;
  logic [SLOT_IDX_W-1:0] path_shift_parent_idx;
  logic [SPAN_W-1:0] path_shift_parent_lo;
  logic [SPAN_W-1:0] path_shift_parent_hi;
  logic path_shift_ret_valid;
  logic [PTR_W-1:0] path_shift_ret_addr;
  node_t path_shift_ret_word;
  logic [HEIGHT_W-1:0] path_units_height;
  logic [WIDE_COUNT_W-1:0] path_join_root_count;
  route_t path_join_root_result;
  logic [LEVEL_W-1:0] join_path_level;
  logic [WIDE_COUNT_W-1:0] path_join_count;
  wide_node_t path_join_child;
  logic [PTR_W-1:0] path_join_child_addr;
  logic [SLOT_IDX_W-1:0] path_join_child_idx;
  logic [LEVEL_W-1:0] path_units_leaf_level;
  wide_node_t path_units_leaf;
  logic [SLOT_IDX_W-1:0] path_units_leaf_idx;
  logic [SPAN_W-1:0] path_units_leaf_lo;
  logic [SPAN_W-1:0] path_units_leaf_hi;
  logic [LEVEL_W-1:0] split_path_level;
  logic [PTR_W-1:0] path_split_addr;
  logic [SPAN_W-1:0] path_split_lo;
  logic [SPAN_W-1:0] path_split_hi;
  wide_node_t path_split_parent;
  logic [SLOT_IDX_W-1:0] path_split_parent_idx;
  logic [LEVELS-1:0] path_seq_alloc;
  logic [LEVELS-1:0] path_seq_replace;
  logic [LEVELS-1:0][PTR_W-1:0] path_seq_replace_index;
  path_write_t units_path_entry;
  path_parent_t units_path_parent;
  path_route_t slot_path_route;
  wide_node_t path_units_node [LEVELS];
  logic [LEVELS-1:0][PTR_W-1:0] path_units_addr;
  route_t [LEVELS-1:0] path_units_route;
  logic [LEVEL_W-1:0] sep_path_level;
  logic [LEVEL_W-1:0] sep_path_sep_level;
  wide_node_t path_sep_node;
  wide_node_t path_sep_level_node;
  logic [SPAN_W-1:0] path_sep_level_hi;
  logic [LEVELS-1:0][SLOT_IDX_W-1:0] path_units_idx;
  logic slot_path_issue;
  logic [LEVEL_W-1:0] slot_path_level;
  wide_node_t path_slot_node;
  logic [SPAN_W-1:0] path_slot_lo;
  logic [SPAN_W-1:0] path_slot_hi;
  span_cpl_t path_slot_cpl;
  logic [LEVEL_W-1:0] slot_path_cover_level;
  logic [SLOT_IDX_W-1:0] path_slot_cover_idx;
  logic path_slot_cover_valid;
  logic [PLEN_W-1:0] path_slot_cover_length;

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

  // unit outputs onto the shared cache, queue, probe and pool ports
  node_push_t units_wq_push;
  logic units_path_probe;
  logic units_path_drain;
  logic [KEY_W-1:0] units_path_probe_key;
  logic [LEVELS-1:1] fresh_set;

  bf_build_tree_glue u_glue (
    .merge_path_entry(merge_path_entry),
    .slot_path_write(slot_path_write),
    .split_path_entry(split_path_entry),
    .shift_path_entry(shift_path_entry),
    .join_path_entry(join_path_entry),
    .sep_path_entry(sep_path_entry),
    .units_path_entry(units_path_entry),
    .split_path_parent(split_path_parent),
    .shift_path_parent(shift_path_parent),
    .join_path_parent(join_path_parent),
    .units_path_parent(units_path_parent),
    .split_wq_push(split_wq_push),
    .shift_wq_push(shift_wq_push),
    .units_wq_push(units_wq_push),
    .seq_sep_active(seq_sep_active),
    .shift_path_probe(shift_path_probe),
    .shift_path_drain(shift_path_drain),
    .shift_path_probe_key(shift_path_probe_key),
    .sep_path_probe(sep_path_probe),
    .sep_path_drain(sep_path_drain),
    .sep_path_probe_key(sep_path_probe_key),
    .units_path_probe(units_path_probe),
    .units_path_drain(units_path_drain),
    .units_path_probe_key(units_path_probe_key),
    .path_seq_alloc(path_seq_alloc),
    .split_seq_alloc(split_seq_alloc),
    .shift_seq_alloc(shift_seq_alloc),
    .alloc(alloc),
    .path_seq_replace(path_seq_replace),
    .path_seq_replace_index(path_seq_replace_index),
    .split_seq_replace(split_seq_replace),
    .split_seq_replace_index(split_seq_replace_index),
    .shift_seq_replace(shift_seq_replace),
    .shift_seq_replace_index(shift_seq_replace_index),
    .join_seq_replace(join_seq_replace),
    .join_seq_replace_index(join_seq_replace_index),
    .replace(replace),
    .replace_index(replace_index),
    .alloc_valid(alloc_valid[LEVELS-1:1]),
    .alloc_ok(alloc_ok[LEVELS-1:1]),
    .fresh_set(fresh_set)
  );

  // op sequencer, endpoint events and the open leaf run
  bf_build_tree_seq u_seq (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid(op_valid),
    .op(op),
    .op_high(op_high),
    .op_ready(op_ready),
    .op_done(op_done),
    .op_fail(op_fail),
    .batch_begin(batch_begin),
    .engine_idle(engine_idle),
    .root_touched(root_touched),
    .root_touched_vrf(root_touched_vrf),
    .root_touched_family(root_touched_family),
    .seq_units_op(seq_units_op),
    .seq_units_key(seq_units_key),
    .seq_units_abort(abort),
    .seq_path_walk_start(seq_path_walk_start),
    .seq_path_skip_cached_leaf(seq_path_skip_cached_leaf),
    .path_seq_walk_skip(path_seq_walk_skip),
    .path_seq_walk_done(path_seq_walk_done),
    .path_seq_present(path_seq_present),
    .seq_path_cow_start(seq_path_cow_start),
    .seq_path_cow_force(seq_path_cow_force),
    .path_seq_cow_done(path_seq_cow_done),
    .path_seq_fail(path_seq_fail),
    .path_seq_fail_reason(path_seq_fail_reason),
    .seq_path_flush(seq_path_flush),
    .path_seq_flush_ready(path_seq_flush_ready),
    .path_seq_root_touched(path_seq_root_touched),
    .wq_path_empty(wq_path_empty),
    .seq_path_entry(merge_path_entry),
    .path_units_leaf_level(path_units_leaf_level),
    .path_units_leaf(path_units_leaf),
    .path_units_leaf_lo(path_units_leaf_lo),
    .path_units_leaf_hi(path_units_leaf_hi),
    .seq_slot_start(seq_slot_start),
    .seq_slot_remove_start(seq_slot_remove_start),
    .slot_seq_done(slot_seq_done),
    .slot_seq_removed(slot_seq_removed),
    .seq_sep_start(seq_sep_start),
    .seq_sep_active(seq_sep_active),
    .sep_seq_done(sep_seq_done),
    .sep_seq_removed(sep_seq_removed),
    .seq_split_start(seq_split_start),
    .split_seq_done(split_seq_done),
    .split_seq_fail(split_seq_fail),
    .split_seq_fail_reason(split_seq_fail_reason),
    .shift_seq_fail(shift_seq_fail),
    .seq_join_start(seq_join_start),
    .join_seq_done(join_seq_done)
  );

  // walk, path cache, probes and copy on write
  bf_build_tree_path u_path (
    .clk(clk),
    .rst_n(rst_n),
    .batch_begin(batch_begin),
    .shadow_epoch(shadow_epoch),
    .seq_path_vrf(seq_units_op.vrf),
    .seq_path_family(seq_units_op.family),
    .seq_path_key(seq_units_key),
    .seq_path_abort(abort),
    .seq_path_walk_start(seq_path_walk_start),
    .seq_path_skip_cached_leaf(seq_path_skip_cached_leaf),
    .path_seq_walk_skip(path_seq_walk_skip),
    .path_seq_walk_done(path_seq_walk_done),
    .path_seq_present(path_seq_present),
    .path_slot_le(path_slot_le),
    .path_slot_eq(path_slot_eq),
    .seq_path_cow_start(seq_path_cow_start),
    .seq_path_cow_force(seq_path_cow_force),
    .path_seq_cow_done(path_seq_cow_done),
    .path_seq_fail(path_seq_fail),
    .path_seq_fail_reason(path_seq_fail_reason),
    .seq_path_flush(seq_path_flush),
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
    .shift_path_probe(units_path_probe),
    .shift_path_drain(units_path_drain),
    .shift_path_probe_key(units_path_probe_key),
    .path_shift_probe_done(path_shift_probe_done),
    .probe(probe),
    .probe_taken(probe_taken),
    .probe_return(probe_return),
    .wq_path_match(wq_path_match),
    .path_wq_select(path_wq_select),
    .wq_path_word(wq_path_word),
    .path_units_ret_valid(path_units_ret_valid),
    .path_units_ret_addr(path_units_ret_addr),
    .path_units_ret_edge_expect(path_units_ret_edge_expect),
    .path_units_ret_edge_result(path_units_ret_edge_result),
    .seq_path_ret_fresh(seq_units_ret_fresh),
    .path_seq_ret_take(path_seq_ret_take),
    .shift_path_level_load(shift_path_level_load),
    .shift_path_level(shift_path_level),
    .path_shift_node(path_shift_node),
    .path_shift_addr(path_shift_addr),
    .path_shift_lo(path_shift_lo),
    .path_shift_hi(path_shift_hi),
    .path_shift_parent_level(path_shift_parent_level),
    .path_shift_parent(path_shift_parent),
    .path_shift_parent_idx(path_shift_parent_idx),
    .path_shift_parent_lo(path_shift_parent_lo),
    .path_shift_parent_hi(path_shift_parent_hi),
    .path_shift_ret_valid(path_shift_ret_valid),
    .path_shift_ret_addr(path_shift_ret_addr),
    .path_shift_ret_word(path_shift_ret_word),
    .path_units_height(path_units_height),
    .path_join_root_count(path_join_root_count),
    .path_join_root_result(path_join_root_result),
    .join_path_level(join_path_level),
    .path_join_count(path_join_count),
    .path_join_child(path_join_child),
    .path_join_child_addr(path_join_child_addr),
    .path_join_child_idx(path_join_child_idx),
    .path_units_leaf_level(path_units_leaf_level),
    .path_units_leaf(path_units_leaf),
    .path_units_leaf_idx(path_units_leaf_idx),
    .path_units_leaf_lo(path_units_leaf_lo),
    .path_units_leaf_hi(path_units_leaf_hi),
    .split_path_level(split_path_level),
    .path_split_addr(path_split_addr),
    .path_split_lo(path_split_lo),
    .path_split_hi(path_split_hi),
    .path_split_parent(path_split_parent),
    .path_split_parent_idx(path_split_parent_idx),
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
    .path_units_idx(path_units_idx),
    .path_units_route(path_units_route),
    .sep_path_level(sep_path_level),
    .sep_path_sep_level(sep_path_sep_level),
    .path_sep_node(path_sep_node),
    .path_sep_level_node(path_sep_level_node),
    .path_sep_level_hi(path_sep_level_hi),
    .slot_path_issue(slot_path_issue),
    .slot_path_level(slot_path_level),
    .path_slot_node(path_slot_node),
    .path_slot_lo(path_slot_lo),
    .path_slot_hi(path_slot_hi),
    .path_slot_cpl(path_slot_cpl),
    .slot_path_cover_level(slot_path_cover_level),
    .path_slot_cover_idx(path_slot_cover_idx),
    .path_slot_cover_valid(path_slot_cover_valid),
    .path_slot_cover_length(path_slot_cover_length)
  );

  // slot pass and endpoint removal
  bf_build_tree_slot u_slot (
    .clk(clk),
    .rst_n(rst_n),
    .seq_slot_remove(seq_units_op.remove),
    .seq_slot_family(seq_units_op.family),
    .seq_slot_low(seq_units_op.low),
    .seq_slot_high(seq_units_op.high),
    .seq_slot_result(seq_units_op.result),
    .seq_slot_cover(seq_units_op.cover_result),
    .seq_slot_key(seq_units_key),
    .seq_slot_abort(abort),
    .seq_slot_start(seq_slot_start),
    .seq_slot_remove_start(seq_slot_remove_start),
    .slot_seq_done(slot_seq_done),
    .slot_seq_removed(slot_seq_removed),
    .path_units_height(path_units_height),
    .path_units_leaf_level(path_units_leaf_level),
    .path_units_leaf(path_units_leaf),
    .slot_path_issue(slot_path_issue),
    .slot_path_level(slot_path_level),
    .path_slot_node(path_slot_node),
    .path_slot_lo(path_slot_lo),
    .path_slot_hi(path_slot_hi),
    .path_slot_cpl(path_slot_cpl),
    .slot_path_cover_level(slot_path_cover_level),
    .path_slot_cover_idx(path_slot_cover_idx),
    .path_slot_cover_valid(path_slot_cover_valid),
    .path_slot_cover_length(path_slot_cover_length),
    .path_slot_le(path_slot_le),
    .path_slot_eq(path_slot_eq),
    .slot_path_write(slot_path_write),
    .slot_path_route(slot_path_route)
  );

  // separator removal above the leaf
  bf_build_tree_sep u_sep (
    .clk(clk),
    .rst_n(rst_n),
    .seq_sep_family(seq_units_op.family),
    .seq_sep_key(seq_units_key),
    .seq_sep_abort(abort),
    .seq_sep_start(seq_sep_start),
    .sep_seq_done(sep_seq_done),
    .sep_seq_removed(sep_seq_removed),
    .sep_path_probe(sep_path_probe),
    .sep_path_drain(sep_path_drain),
    .sep_path_probe_key(sep_path_probe_key),
    .path_sep_probe_done(path_shift_probe_done),
    .path_units_ret_valid(path_units_ret_valid),
    .path_units_ret_addr(path_units_ret_addr),
    .path_units_ret_edge_expect(path_units_ret_edge_expect),
    .path_units_ret_edge_result(path_units_ret_edge_result),
    .path_units_height(path_units_height),
    .path_units_leaf_level(path_units_leaf_level),
    .path_units_leaf(path_units_leaf),
    .path_units_leaf_lo(path_units_leaf_lo),
    .path_units_idx(path_units_idx),
    .path_units_route(path_units_route),
    .sep_path_level(sep_path_level),
    .sep_path_sep_level(sep_path_sep_level),
    .path_sep_node(path_sep_node),
    .path_sep_level_node(path_sep_level_node),
    .path_sep_level_hi(path_sep_level_hi),
    .sep_path_entry(sep_path_entry)
  );

  // key insertion, two-way and three-way splits
  bf_build_tree_split u_split (
    .clk(clk),
    .rst_n(rst_n),
    .seq_split_family(seq_units_op.family),
    .seq_split_key(seq_units_key),
    .seq_split_abort(abort),
    .seq_split_start(seq_split_start),
    .split_seq_done(split_seq_done),
    .split_seq_fail(split_seq_fail),
    .split_seq_fail_reason(split_seq_fail_reason),
    .path_units_height(path_units_height),
    .path_units_leaf(path_units_leaf),
    .path_units_leaf_idx(path_units_leaf_idx),
    .split_path_level(split_path_level),
    .path_split_addr(path_split_addr),
    .path_split_lo(path_split_lo),
    .path_split_hi(path_split_hi),
    .path_split_parent(path_split_parent),
    .path_split_parent_idx(path_split_parent_idx),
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
    .seq_shift_family(seq_units_op.family),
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
    .seq_units_ret_fresh(seq_units_ret_fresh),
    .shift_path_level_load(shift_path_level_load),
    .shift_path_level(shift_path_level),
    .path_shift_node(path_shift_node),
    .path_shift_addr(path_shift_addr),
    .path_shift_lo(path_shift_lo),
    .path_shift_hi(path_shift_hi),
    .path_shift_parent_level(path_shift_parent_level),
    .path_shift_parent(path_shift_parent),
    .path_shift_parent_idx(path_shift_parent_idx),
    .path_shift_parent_lo(path_shift_parent_lo),
    .path_shift_parent_hi(path_shift_parent_hi),
    .path_shift_ret_valid(path_shift_ret_valid),
    .path_shift_ret_addr(path_shift_ret_addr),
    .path_shift_ret_word(path_shift_ret_word),
    .shift_seq_alloc(shift_seq_alloc),
    .shift_seq_replace(shift_seq_replace),
    .shift_seq_replace_index(shift_seq_replace_index),
    .shift_seq_fail(shift_seq_fail),
    .alloc_valid(alloc_valid),
    .alloc_ok(alloc_ok),
    .alloc_index(alloc_index),
    .shift_path_entry(shift_path_entry),
    .shift_path_parent(shift_path_parent),
    .shift_wq_push(shift_wq_push),
    .wq_units_full(wq_units_full)
  );

  // underfull nodes after an endpoint removal
  bf_build_tree_join u_join (
    .clk(clk),
    .rst_n(rst_n),
    .seq_join_family(seq_units_op.family),
    .seq_join_abort(abort),
    .seq_join_start(seq_join_start),
    .join_seq_done(join_seq_done),
    .path_units_height(path_units_height),
    .path_join_root_count(path_join_root_count),
    .path_join_root_result(path_join_root_result),
    .join_path_level(join_path_level),
    .path_join_count(path_join_count),
    .path_join_child(path_join_child),
    .path_join_child_addr(path_join_child_addr),
    .path_join_child_idx(path_join_child_idx),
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
    .seq_wq_family(seq_units_op.family),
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
      .set(fresh_set[j]),
      .set_index(alloc_index[j]),
      .clear(retired_alloc[j]),
      .clear_index(retired_alloc_index[j])
    );
  end

endmodule
