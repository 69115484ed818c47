module bf_build_tree_shift
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic seq_shift_family,
  input  logic seq_shift_abort,

  // an overfull node from the insert, or an underfull one on the path
  input  logic split_shift_start,
  input  logic [LEVEL_W-1:0] split_shift_level,
  input  wide_node_t split_shift_over,
  input  logic [SLOT_IDX_W-1:0] split_shift_over_idx,
  input  logic join_shift_start,
  input  logic [LEVEL_W-1:0] join_shift_level,

  // outcome, the sibling found, and the path node and parent as they were at the start
  output logic shift_units_done,
  output sibling_outcome_e shift_units_outcome,
  output wide_node_t shift_units_sibling,
  output logic [PTR_W-1:0] shift_units_sibling_addr,
  output logic shift_units_right,
  output logic [SLOT_IDX_W-1:0] shift_units_sibling_slot,
  output logic [KEY_W-1:0] shift_units_separator,
  output logic [SPAN_W-1:0] shift_units_sibling_lo,
  output logic [SPAN_W-1:0] shift_units_sibling_hi,
  output route_t shift_units_path_span_result,
  output route_t shift_units_sibling_span_result,
  output wide_node_t shift_join_path_node,
  output logic [PTR_W-1:0] shift_join_path_addr,
  output logic [SPAN_W-1:0] shift_join_path_lo,
  output logic [SPAN_W-1:0] shift_join_path_hi,
  output wide_node_t shift_join_parent,
  output logic [SLOT_IDX_W-1:0] shift_join_path_slot,

  // probe of the sibling
  output logic shift_path_probe,
  output logic shift_path_drain,
  output logic [KEY_W-1:0] shift_path_probe_key,
  input  logic path_shift_probe_done,
  input  logic [LEVELS-1:0] seq_units_ret_fresh,

  // the shifted level, its parent and the sibling's return, as the path cache selects them
  output logic shift_path_level_load,
  output logic [LEVEL_W-1:0] shift_path_level,
  input  wide_node_t path_shift_node,
  input  logic [PTR_W-1:0] path_shift_addr,
  input  logic [SPAN_W-1:0] path_shift_lo,
  input  logic [SPAN_W-1:0] path_shift_hi,
  input  logic [LEVEL_W-1:0] path_shift_parent_level,
  input  wide_node_t path_shift_parent,
  input  logic [SLOT_IDX_W-1:0] path_shift_parent_idx,
  input  logic [SPAN_W-1:0] path_shift_parent_lo,
  input  logic [SPAN_W-1:0] path_shift_parent_hi,
  input  logic path_shift_ret_valid,
  input  logic [PTR_W-1:0] path_shift_ret_addr,
  input  node_t path_shift_ret_word,

  // pool, cache and write queues
  output logic [LEVELS-1:0] shift_seq_alloc,
  output logic [LEVELS-1:0] shift_seq_replace,
  output logic [LEVELS-1:0][PTR_W-1:0] shift_seq_replace_index,
  output logic shift_seq_fail,
  input  logic [LEVELS-1:0] alloc_valid,
  input  logic [LEVELS-1:0] alloc_ok,
  input  logic [LEVELS-1:0][PTR_W-1:0] alloc_index,
  output path_write_t shift_path_entry,
  output path_parent_t shift_path_parent,
  output node_push_t shift_wq_push,
  input  logic [LEVELS-1:0] wq_units_full
);

  typedef enum logic [4:0] {
    H_IDLE,
    H_START,
    H_TAKE,
    H_SELECT,
    H_ASK,
    H_PROBE,
    H_RETURN,
    H_CHECK,
    H_DECIDE,
    H_REPLACE,
    H_ALLOC,
    H_ANSWER,
    H_ROTATE,
    H_DIFF,
    H_CPL,
    H_LIFT,
    H_PARENT,
    H_LINK
  } shift_state_e;

  shift_state_e state_q;
  logic underflow_q;
  logic [LEVEL_W-1:0] level_q;

  // the overfull node, the path node and its parent, which hold still while the unit runs
  wide_node_t over_q;
  logic [SLOT_IDX_W-1:0] over_idx_q;
  wide_node_t path_node_q;
  logic [PTR_W-1:0] path_addr_q;
  logic [SPAN_W-1:0] path_lo_q;
  logic [SPAN_W-1:0] path_hi_q;
  wide_node_t parent_q;
  logic [SLOT_IDX_W-1:0] slot_q;
  logic [SPAN_W-1:0] parent_lo_q;
  logic [SPAN_W-1:0] parent_hi_q;

  // the sibling
  logic right_q;
  logic drained_q;
  logic [SLOT_IDX_W-1:0] amount_q;
  logic [SLOT_IDX_W-1:0] sib_idx_q;
  logic [PTR_W-1:0] sib_expect_q;
  logic [PTR_W-1:0] sib_addr_q;
  logic [KEY_W-1:0] sib_key_q;
  logic [SPAN_W-1:0] sib_lo_q;
  logic [SPAN_W-1:0] sib_hi_q;
  logic [KEY_W-1:0] sep_q;
  logic [KEY_IDX_W-1:0] sep_slot_q;
  route_t path_span_q;
  route_t sib_span_q;
  wide_node_t sib_q;
  logic stale_q;
  logic joinable_q;
  logic full_q;
  logic fresh_q;

  // the shift
  // The node that stays on the path is the entry, the other one is pushed to the write queue.
  // A join's donor is the sibling, which takes the place of the overfull node in over_q, and
  // base_q holds the node that takes the entries.
  wide_node_t base_q;
  wide_node_t entry_q;
  wide_node_t push_q;
  logic [KEY_W-1:0] moved_key_q;
  logic [SPAN_W-1:0] entry_lo_q;
  logic [SPAN_W-1:0] entry_hi_q;
  logic [SPAN_W-1:0] push_lo_q;
  logic [SPAN_W-1:0] push_hi_q;
  span_diff_t entry_diff_q;
  span_diff_t push_diff_q;
  route_t lift_entry_q;
  route_t lift_push_q;
  wide_node_t link_parent_q;
  logic moved_q;
  logic [SLOT_IDX_W-1:0] path_idx_q;
  logic [LEVELS-1:0] alloc_q;
  logic [LEVELS-1:0] replace_q;
  logic [LEVELS-1:0][PTR_W-1:0] replace_index_q;

  // The span length has a copy for every slot, which the lift reads, so that each copy drives a
  // few dozen bits. The keep stops synthesis from joining the copies again.
  (* keep *) span_cpl_t [WIDE_SLOTS-1:0] entry_cpl_q;
  (* keep *) span_cpl_t [WIDE_SLOTS-1:0] push_cpl_q;

  logic family;
  assign family = seq_shift_family;

  // The path cache takes the level when the unit starts, and its views of the level follow a
  // cycle later, so the unit reads them a state after it asks.
  assign shift_path_level_load = (state_q == H_IDLE) && (split_shift_start || join_shift_start);
  assign shift_path_level = join_shift_start ? join_shift_level : split_shift_level;

  // entries of the shifted level
  logic level_ret_fresh;
  logic level_wq_full;
  logic level_alloc_valid;
  logic level_alloc_ok;
  logic [PTR_W-1:0] level_alloc_index;
  always_comb begin
    level_ret_fresh = seq_units_ret_fresh[level_index(level_q)];
    level_wq_full = wq_units_full[level_index(level_q)];
    level_alloc_valid = alloc_valid[level_index(level_q)];
    level_alloc_ok = alloc_ok[level_index(level_q)];
    level_alloc_index = alloc_index[level_index(level_q)];
  end

  // whether the pass key's entry moved to the sibling, and its slot afterwards
  logic moved;
  logic [SLOT_IDX_W-1:0] moved_idx;
  assign moved = right_q ? (over_idx_q > over_q.count - amount_q) : (over_idx_q < amount_q);
  always_comb begin
    if (moved) moved_idx = right_q ? over_idx_q - (over_q.count - amount_q + 1'b1) : sib_q.count + 1'b1 + over_idx_q;
    else moved_idx = right_q ? over_idx_q : over_idx_q - amount_q;
  end

  // the sibling, and the donor and the node that takes the entries, swapped for a join
  wide_node_t sibling;
  wide_node_t donor_source;
  wide_node_t base_source;
  bf_build_tree_shift_select u_select (
    .clk(clk),
    .op_load(state_q == H_START),
    .family(family),
    .under(underflow_q),
    .ret_word(path_shift_ret_word),
    .over(over_q),
    .path_node(path_node_q),
    .sibling(sibling),
    .donor_source(donor_source),
    .base_source(base_source)
  );

  // the rotation, with its control copies loaded when the shift is decided
  logic rotate_swap;
  logic [KEY_W-1:0] shift_moved_key;
  wide_node_t shift_entry;
  wide_node_t shift_push;
  bf_build_tree_shift_rotate u_rotate (
    .clk(clk),
    .load(state_q == H_DECIDE),
    .ctl_to_right(underflow_q ? !right_q : right_q),
    .ctl_swap(underflow_q || moved),
    .ctl_amount(amount_q),
    .ctl_over_count(over_q.count),
    .ctl_base_count(base_q.count),
    .ctl_donor_span(underflow_q ? sib_span_q : path_span_q),
    .ctl_base_span(underflow_q ? path_span_q : sib_span_q),
    .over(over_q),
    .base(base_q),
    .sep(sep_q),
    .swapped(rotate_swap),
    .shift_moved_key(shift_moved_key),
    .shift_entry(shift_entry),
    .shift_push(shift_push)
  );

  // spans of the donor and the receiver, which meet at the moved key
  logic [SPAN_W-1:0] donor_lo;
  logic [SPAN_W-1:0] donor_hi;
  logic [SPAN_W-1:0] receiver_lo;
  logic [SPAN_W-1:0] receiver_hi;
  always_comb begin
    if (underflow_q && right_q) begin
      donor_lo = {1'b0, shift_moved_key};
      donor_hi = sib_hi_q;
      receiver_lo = path_lo_q;
      receiver_hi = {1'b0, shift_moved_key};
    end else if (underflow_q) begin
      donor_lo = sib_lo_q;
      donor_hi = {1'b0, shift_moved_key};
      receiver_lo = {1'b0, shift_moved_key};
      receiver_hi = path_hi_q;
    end else if (right_q) begin
      donor_lo = path_lo_q;
      donor_hi = {1'b0, shift_moved_key};
      receiver_lo = {1'b0, shift_moved_key};
      receiver_hi = sib_hi_q;
    end else begin
      donor_lo = {1'b0, shift_moved_key};
      donor_hi = path_hi_q;
      receiver_lo = sib_lo_q;
      receiver_hi = {1'b0, shift_moved_key};
    end
  end

  // results covered by the node's whole span leave it, each slot under its own copy of the prefix
  function automatic wide_node_t lift_slots(input wide_node_t n, input span_cpl_t [WIDE_SLOTS-1:0] c,
                                            output route_t lifted);
    wide_node_t r;
    route_t [31:0] pick;
    r = n;
    pick = '0;
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      if (i <= n.count && n.result[i].valid && covers_span(n.result[i].length, c[i])) begin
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

  logic sibling_stale;
  assign sibling_stale = !path_shift_ret_valid || (path_shift_ret_addr != sib_expect_q);

  // a right sibling first, else the left one
  logic has_right;
  logic has_left;
  logic link_go;
  assign has_right = slot_q < parent_q.count;
  assign has_left = slot_q != '0;

  // the parent key between the path node and the sibling, and the sibling's other bound
  logic [KEY_IDX_W-1:0] sep_slot;
  logic [KEY_IDX_W-1:0] far_slot;
  assign sep_slot = KEY_IDX_W'(has_right ? slot_q : slot_q - 1'b1);
  assign far_slot = KEY_IDX_W'(has_right ? slot_q + 1'b1 : slot_q - SLOT_IDX_W'(2));
  assign link_go = (state_q == H_LINK) && !level_wq_full;

  // the parent's slots of the path node and its two siblings
  route_t slot_span;
  logic [PTR_W-1:0] right_child;
  route_t right_span;
  logic [PTR_W-1:0] left_child;
  route_t left_span;
  always_comb begin
    logic [SLOT_IDX_W-1:0] right_slot;
    logic [SLOT_IDX_W-1:0] left_slot;
    right_slot = slot_q + 1'b1;
    left_slot = slot_q - 1'b1;
    slot_span = parent_q.result[slot_index(slot_q)];
    right_child = parent_q.child[slot_index(right_slot)];
    right_span = parent_q.result[slot_index(right_slot)];
    left_child = parent_q.child[slot_index(left_slot)];
    left_span = parent_q.result[slot_index(left_slot)];
  end

  logic joinable;
  logic sibling_full;
  assign joinable = int'(sibling.count) + int'(path_node_q.count) + 1 <= max_keys(family);
  assign sibling_full = int'(sibling.count) >= max_keys(family);

  // the parent takes the moved key, the sibling's address and both span results
  wide_node_t link_parent;
  always_comb begin
    route_t lift_donor;
    route_t lift_receiver;
    lift_donor = rotate_swap ? lift_push_q : lift_entry_q;
    lift_receiver = rotate_swap ? lift_entry_q : lift_push_q;
    link_parent = parent_q;
    link_parent.key[sep_slot_q] = moved_key_q;
    link_parent.child[sib_idx_q] = sib_addr_q;
    if (underflow_q) begin
      link_parent.result[sib_idx_q] = longer(sib_span_q, lift_donor);
      link_parent.result[slot_q] = lift_receiver;
    end else begin
      link_parent.result[slot_q] = longer(path_span_q, lift_donor);
      link_parent.result[sib_idx_q] = lift_receiver;
    end
  end

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= H_IDLE;
      underflow_q <= 1'b0;
      drained_q <= 1'b0;
      alloc_q <= '0;
      replace_q <= '0;
    end else begin
      alloc_q <= '0;
      replace_q <= '0;
      if (seq_shift_abort) begin
        state_q <= H_IDLE;
      end else begin
        case (state_q)
          H_IDLE: begin
            if (split_shift_start || join_shift_start) begin
              underflow_q <= join_shift_start;
              state_q <= H_START;
            end
          end

          H_START: begin
            drained_q <= 1'b0;
            state_q <= H_TAKE;
          end

          H_TAKE: begin
            state_q <= H_SELECT;
          end

          H_SELECT: begin
            state_q <= (has_right || has_left) ? H_ASK : H_IDLE;
          end

          H_ASK: begin
            state_q <= H_PROBE;
          end

          H_PROBE: begin
            if (path_shift_probe_done) state_q <= H_RETURN;
          end

          H_RETURN: begin
            state_q <= H_CHECK;
          end

          H_CHECK: begin
            state_q <= H_DECIDE;
          end

          // a sibling probe that met a stale path is repeated once every write has landed
          H_DECIDE: begin
            if (stale_q) begin
              drained_q <= 1'b1;
              state_q <= drained_q ? H_IDLE : H_PROBE;
            end else if (underflow_q ? joinable_q : full_q) begin
              state_q <= H_IDLE;
            end else begin
              state_q <= fresh_q ? H_ROTATE : H_REPLACE;
            end
          end

          H_REPLACE: begin
            replace_q[level_q] <= 1'b1;
            state_q <= H_ALLOC;
          end

          H_ALLOC: begin
            alloc_q[level_q] <= 1'b1;
            state_q <= H_ANSWER;
          end

          H_ANSWER: begin
            if (level_alloc_valid) state_q <= level_alloc_ok ? H_ROTATE : H_IDLE;
          end

          H_ROTATE: begin
            state_q <= H_DIFF;
          end

          H_DIFF: begin
            state_q <= H_CPL;
          end

          H_CPL: begin
            state_q <= H_LIFT;
          end

          H_LIFT: begin
            state_q <= H_PARENT;
          end

          H_PARENT: begin
            state_q <= H_LINK;
          end

          H_LINK: begin
            if (link_go) state_q <= H_IDLE;
          end

          default: state_q <= H_IDLE;
        endcase
      end
    end
  end

  // sibling and shift registers
  always_ff @(posedge clk) begin
    case (state_q)
      H_IDLE: begin
        if (split_shift_start) level_q <= split_shift_level;
        if (join_shift_start) level_q <= join_shift_level;
      end

      H_START: begin
        over_q <= split_shift_over;
        over_idx_q <= split_shift_over_idx;
      end

      H_TAKE: begin
        path_node_q <= path_shift_node;
        path_addr_q <= path_shift_addr;
        path_lo_q <= path_shift_lo;
        path_hi_q <= path_shift_hi;
        parent_q <= path_shift_parent;
        slot_q <= path_shift_parent_idx;
        parent_lo_q <= path_shift_parent_lo;
        parent_hi_q <= path_shift_parent_hi;
      end

      H_SELECT: begin
        path_span_q <= slot_span;
        sep_q <= parent_q.key[sep_slot];
        sep_slot_q <= sep_slot;
        if (has_right) begin
          right_q <= 1'b1;
          sib_idx_q <= slot_q + 1'b1;
          sib_expect_q <= right_child;
          sib_key_q <= parent_q.key[sep_slot];
          sib_lo_q <= {1'b0, parent_q.key[sep_slot]};
          sib_hi_q <= (slot_q + 1'b1 < parent_q.count) ? {1'b0, parent_q.key[far_slot]} : parent_hi_q;
          sib_span_q <= right_span;
        end else if (has_left) begin
          right_q <= 1'b0;
          sib_idx_q <= slot_q - 1'b1;
          sib_expect_q <= left_child;
          sib_key_q <= parent_q.key[sep_slot] - 1'b1;
          sib_lo_q <= (slot_q > 5'd1) ? {1'b0, parent_q.key[far_slot]} : parent_lo_q;
          sib_hi_q <= {1'b0, parent_q.key[sep_slot]};
          sib_span_q <= left_span;
        end
      end

      // half the difference moves, at least one entry
      H_CHECK: begin
        sib_q <= sibling;
        over_q <= donor_source;
        base_q <= base_source;
        sib_addr_q <= path_shift_ret_addr;
        stale_q <= sibling_stale;
        joinable_q <= joinable;
        full_q <= sibling_full;
        fresh_q <= level_ret_fresh;
        amount_q <= underflow_q ? (sibling.count - path_node_q.count) >> 1 : (over_q.count - sibling.count) >> 1;
      end

      H_REPLACE: begin
        replace_index_q[level_q] <= sib_addr_q;
      end

      H_ANSWER: begin
        if (level_alloc_valid && level_alloc_ok) sib_addr_q <= level_alloc_index;
      end

      H_ROTATE: begin
        entry_q <= shift_entry;
        push_q <= shift_push;
        moved_key_q <= shift_moved_key;
        entry_lo_q <= rotate_swap ? receiver_lo : donor_lo;
        entry_hi_q <= rotate_swap ? receiver_hi : donor_hi;
        push_lo_q <= rotate_swap ? donor_lo : receiver_lo;
        push_hi_q <= rotate_swap ? donor_hi : receiver_hi;
      end

      H_DIFF: begin
        entry_diff_q <= span_diff(entry_lo_q, entry_hi_q, family);
        push_diff_q <= span_diff(push_lo_q, push_hi_q, family);
      end

      H_CPL: begin
        for (int i = 0; i < WIDE_SLOTS; i++) begin
          entry_cpl_q[i] <= span_length(entry_diff_q);
          push_cpl_q[i] <= span_length(push_diff_q);
        end
      end

      H_LIFT: begin
        route_t lifted_entry;
        route_t lifted_push;
        entry_q <= lift_slots(entry_q, entry_cpl_q, lifted_entry);
        push_q <= lift_slots(push_q, push_cpl_q, lifted_push);
        lift_entry_q <= lifted_entry;
        lift_push_q <= lifted_push;
        moved_q <= moved;
        path_idx_q <= moved_idx;
      end

      H_PARENT: begin
        link_parent_q <= link_parent;
      end

      default: ;
    endcase
  end

  // probe requests
  // The key is taken from sib_key_q a cycle after the sibling is chosen, so the output comes
  // straight from a register.
  assign shift_path_probe = state_q == H_ASK;
  assign shift_path_drain = (state_q == H_DECIDE) && stale_q && !drained_q;
  assign shift_path_probe_key = sib_key_q;

  // outcome
  always_comb begin
    shift_units_done = 1'b0;
    shift_units_outcome = SIB_SHIFTED;
    if ((state_q == H_SELECT) && !(has_right || has_left)) begin
      shift_units_done = 1'b1;
      shift_units_outcome = SIB_NONE;
    end
    if (state_q == H_DECIDE) begin
      if (stale_q) begin
        shift_units_done = drained_q;
        shift_units_outcome = SIB_NONE;
      end else if (underflow_q) begin
        shift_units_done = joinable_q;
        shift_units_outcome = SIB_JOIN;
      end else begin
        shift_units_done = full_q;
        shift_units_outcome = SIB_FULL;
      end
    end
    if (link_go) begin
      shift_units_done = 1'b1;
      shift_units_outcome = SIB_SHIFTED;
    end
  end

  assign shift_seq_fail = (state_q == H_ANSWER) && level_alloc_valid && !level_alloc_ok;
  assign shift_seq_alloc = alloc_q;
  assign shift_seq_replace = replace_q;
  assign shift_seq_replace_index = replace_index_q;

  assign shift_units_sibling = sib_q;
  assign shift_units_sibling_addr = sib_addr_q;
  assign shift_units_right = right_q;
  assign shift_units_sibling_slot = sib_idx_q;
  assign shift_units_separator = sep_q;
  assign shift_units_sibling_lo = sib_lo_q;
  assign shift_units_sibling_hi = sib_hi_q;
  assign shift_units_path_span_result = path_span_q;
  assign shift_units_sibling_span_result = sib_span_q;
  assign shift_join_path_node = path_node_q;
  assign shift_join_path_addr = path_addr_q;
  assign shift_join_path_lo = path_lo_q;
  assign shift_join_path_hi = path_hi_q;
  assign shift_join_parent = parent_q;
  assign shift_join_path_slot = slot_q;

  // link writes
  // Only the valid bits wait for the write queue. The engine reads the other fields only beside a
  // valid bit, and the full flag would otherwise reach every bit of the three nodes.
  always_comb begin
    shift_path_parent.valid = link_go;
    shift_path_parent.level = path_shift_parent_level;
    shift_path_parent.idx_en = !underflow_q && moved_q;
    shift_path_parent.node = link_parent_q;
    shift_path_parent.idx = sib_idx_q;

    shift_path_entry.valid = link_go;
    shift_path_entry.level = level_q;
    shift_path_entry.enter = 1'b1;
    shift_path_entry.addr_en = !underflow_q && moved_q;
    shift_path_entry.span_en = 1'b1;
    shift_path_entry.idx_en = !underflow_q;
    shift_path_entry.node = entry_q;
    shift_path_entry.addr = sib_addr_q;
    shift_path_entry.lo = entry_lo_q;
    shift_path_entry.hi = entry_hi_q;
    shift_path_entry.cpl = entry_cpl_q[0];
    shift_path_entry.idx = path_idx_q;

    shift_wq_push.valid = link_go;
    shift_wq_push.level = level_q;
    shift_wq_push.addr = (!underflow_q && moved_q) ? path_addr_q : sib_addr_q;
    shift_wq_push.node = push_q;
  end

endmodule
