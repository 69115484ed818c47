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

  // outcome and the sibling found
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

  // probe of the sibling
  output logic shift_path_probe,
  output logic shift_path_drain,
  output logic [KEY_W-1:0] shift_path_probe_key,
  input  logic path_shift_probe_done,
  input  logic [LEVELS-1:0] path_units_ret_valid,
  input  logic [LEVELS-1:0][PTR_W-1:0] path_units_ret_addr,
  input  node_t [LEVELS-1:0] path_units_ret_word,
  input  logic [LEVELS-1:0] seq_units_ret_fresh,

  // pool, cache and write queues
  output logic [LEVELS-1:0] shift_seq_alloc,
  output logic [LEVELS-1:0] shift_seq_replace,
  output logic [LEVELS-1:0][PTR_W-1:0] shift_seq_replace_index,
  output logic shift_seq_fail,
  input  logic [LEVELS-1:0] alloc_valid,
  input  logic [LEVELS-1:0] alloc_ok,
  input  logic [LEVELS-1:0][PTR_W-1:0] alloc_index,
  input  wide_node_t [LEVELS-1:0] path_units_node,
  input  logic [LEVELS-1:0][PTR_W-1:0] path_units_addr,
  input  logic [LEVELS-1:0][SPAN_W-1:0] path_units_lo,
  input  logic [LEVELS-1:0][SPAN_W-1:0] path_units_hi,
  input  logic [LEVELS-1:0][SLOT_IDX_W-1:0] path_units_idx,
  output path_write_t shift_path_entry,
  output path_parent_t shift_path_parent,
  output node_push_t shift_wq_push,
  input  logic [LEVELS-1:0] wq_units_full
);

  typedef enum logic [3:0] {
    H_IDLE,
    H_START,
    H_PROBE,
    H_CHECK,
    H_REPLACE,
    H_ALLOC,
    H_ANSWER,
    H_ROTATE,
    H_CPL,
    H_LIFT,
    H_LINK
  } shift_state_e;

  shift_state_e state_q;
  logic underflow_q;
  logic [LEVEL_W-1:0] level_q;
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
  logic [LEVELS-1:0] alloc_q;
  logic [LEVELS-1:0] replace_q;
  logic [LEVELS-1:0][PTR_W-1:0] replace_index_q;

  logic family;
  logic [HEIGHT_W-1:0] height;
  logic [LEVEL_W-1:0] parent;
  wide_node_t parent_node;
  logic [SLOT_IDX_W-1:0] path_slot;
  wide_node_t path_node;

  assign family = seq_shift_family;
  assign height = path_units_node[0].height;
  assign parent = parent_level(level_q, height);
  assign parent_node = path_units_node[parent];
  assign path_slot = path_units_idx[parent];
  assign path_node = path_units_node[level_q];

  logic [LEVEL_W-1:0] start_level;
  assign start_level = join_shift_start ? join_shift_level : split_shift_level;

  route_t path_span_result;
  route_t sib_span_result;
  assign path_span_result = parent_node.result[path_slot];
  assign sib_span_result = parent_node.result[sib_idx_q];

  // an underfull node takes entries from its sibling, so the sibling is the donor
  wide_node_t shift_donor;
  wide_node_t shift_receiver;
  logic [KEY_W-1:0] shift_moved_key;
  bf_build_tree_rotate u_rotate (
    .over(underflow_q ? sib_q : split_shift_over),
    .sibling(underflow_q ? path_node : sib_q),
    .to_right(underflow_q ? !right_q : right_q),
    .amount(amount_q),
    .separator(sep_q),
    .donor_span_result(underflow_q ? sib_span_result : path_span_result),
    .sibling_span_result(underflow_q ? path_span_result : sib_span_result),
    .donor(shift_donor),
    .receiver(shift_receiver),
    .moved_key(shift_moved_key)
  );

  // whether the pass key's entry moved to the sibling
  logic moved;
  assign moved = right_q ? (split_shift_over_idx > split_shift_over.count - amount_q)
      : (split_shift_over_idx < amount_q);

  // the sibling's word from the probe
  wide_node_t sibling;
  logic sibling_stale;
  assign sibling = unpack_node(path_units_ret_word[level_q], family);
  assign sibling_stale = !path_units_ret_valid[level_q] || (path_units_ret_addr[level_q] != sib_expect_q);

  logic has_right;
  logic has_left;
  logic link_go;
  assign has_right = path_slot < parent_node.count;
  assign has_left = path_slot != '0;
  assign link_go = (state_q == H_LINK) && !wq_units_full[level_q];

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

          // a right sibling first, else the left one
          H_START: begin
            drained_q <= 1'b0;
            state_q <= (has_right || has_left) ? H_PROBE : H_IDLE;
          end

          H_PROBE: begin
            if (path_shift_probe_done) state_q <= H_CHECK;
          end

          // a sibling probe that met a stale path is repeated once every write has landed
          H_CHECK: begin
            if (sibling_stale) begin
              drained_q <= 1'b1;
              state_q <= drained_q ? H_IDLE : H_PROBE;
            end else if (underflow_q) begin
              if (int'(sibling.count) + int'(path_node.count) + 1 <= max_keys(family)) state_q <= H_IDLE;
              else state_q <= seq_units_ret_fresh[level_q] ? H_ROTATE : H_REPLACE;
            end else if (int'(sibling.count) >= max_keys(family)) begin
              state_q <= H_IDLE;
            end else begin
              state_q <= seq_units_ret_fresh[level_q] ? H_ROTATE : H_REPLACE;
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
            if (alloc_valid[level_q]) state_q <= alloc_ok[level_q] ? H_ROTATE : H_IDLE;
          end

          H_ROTATE: begin
            state_q <= H_CPL;
          end

          H_CPL: begin
            state_q <= H_LIFT;
          end

          H_LIFT: begin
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
        if (split_shift_start || join_shift_start) level_q <= start_level;
      end

      H_START: begin
        if (path_slot < parent_node.count) begin
          right_q <= 1'b1;
          sib_idx_q <= path_slot + 1'b1;
          sib_expect_q <= parent_node.child[path_slot+1'b1];
          sib_key_q <= parent_node.key[path_slot];
          sep_q <= parent_node.key[path_slot];
          sib_lo_q <= {1'b0, parent_node.key[path_slot]};
          sib_hi_q <= (path_slot + 1'b1 < parent_node.count) ? {1'b0, parent_node.key[path_slot+1'b1]}
              : path_units_hi[parent];
        end else if (path_slot != '0) begin
          right_q <= 1'b0;
          sib_idx_q <= path_slot - 1'b1;
          sib_expect_q <= parent_node.child[path_slot-1'b1];
          sib_key_q <= parent_node.key[path_slot-1'b1] - 1'b1;
          sep_q <= parent_node.key[path_slot-1'b1];
          sib_lo_q <= (path_slot > 5'd1) ? {1'b0, parent_node.key[path_slot-5'd2]} : path_units_lo[parent];
          sib_hi_q <= {1'b0, parent_node.key[path_slot-1'b1]};
        end
      end

      // half the difference moves, at least one entry
      H_CHECK: begin
        sib_q <= sibling;
        sib_addr_q <= path_units_ret_addr[level_q];
        amount_q <= underflow_q ? (sibling.count - path_node.count) >> 1
            : (split_shift_over.count - sibling.count) >> 1;
      end

      H_REPLACE: begin
        replace_index_q[level_q] <= sib_addr_q;
      end

      H_ANSWER: begin
        if (alloc_valid[level_q] && alloc_ok[level_q]) sib_addr_q <= alloc_index[level_q];
      end

      H_ROTATE: begin
        donor_q <= shift_donor;
        receiver_q <= shift_receiver;
        moved_key_q <= shift_moved_key;
        if (underflow_q && right_q) begin
          donor_lo_q <= {1'b0, shift_moved_key};
          donor_hi_q <= sib_hi_q;
          receiver_lo_q <= path_units_lo[level_q];
          receiver_hi_q <= {1'b0, shift_moved_key};
        end else if (underflow_q) begin
          donor_lo_q <= sib_lo_q;
          donor_hi_q <= {1'b0, shift_moved_key};
          receiver_lo_q <= {1'b0, shift_moved_key};
          receiver_hi_q <= path_units_hi[level_q];
        end else if (right_q) begin
          donor_lo_q <= path_units_lo[level_q];
          donor_hi_q <= {1'b0, shift_moved_key};
          receiver_lo_q <= {1'b0, shift_moved_key};
          receiver_hi_q <= sib_hi_q;
        end else begin
          donor_lo_q <= {1'b0, shift_moved_key};
          donor_hi_q <= path_units_hi[level_q];
          receiver_lo_q <= sib_lo_q;
          receiver_hi_q <= {1'b0, shift_moved_key};
        end
      end

      H_CPL: begin
        donor_cpl_q <= span_cpl(donor_lo_q, donor_hi_q, family);
        receiver_cpl_q <= span_cpl(receiver_lo_q, receiver_hi_q, family);
      end

      H_LIFT: begin
        route_t lifted_donor;
        route_t lifted_receiver;
        donor_q <= lift_clear(donor_q, donor_cpl_q, lifted_donor);
        receiver_q <= lift_clear(receiver_q, receiver_cpl_q, lifted_receiver);
        lift_donor_q <= lifted_donor;
        lift_receiver_q <= lifted_receiver;
      end

      default: ;
    endcase
  end

  // probe requests
  assign shift_path_probe = (state_q == H_START) && (has_right || has_left);
  assign shift_path_drain = (state_q == H_CHECK) && sibling_stale && !drained_q;
  always_comb begin
    shift_path_probe_key = sib_key_q;
    if (state_q == H_START) begin
      shift_path_probe_key = has_right ? parent_node.key[path_slot] : parent_node.key[path_slot-1'b1] - 1'b1;
    end
  end

  // outcome
  always_comb begin
    shift_units_done = 1'b0;
    shift_units_outcome = SIB_SHIFTED;
    if ((state_q == H_START) && !(has_right || has_left)) begin
      shift_units_done = 1'b1;
      shift_units_outcome = SIB_NONE;
    end
    if (state_q == H_CHECK) begin
      if (sibling_stale) begin
        shift_units_done = drained_q;
        shift_units_outcome = SIB_NONE;
      end else if (underflow_q) begin
        shift_units_done = int'(sibling.count) + int'(path_node.count) + 1 <= max_keys(family);
        shift_units_outcome = SIB_JOIN;
      end else if (int'(sibling.count) >= max_keys(family)) begin
        shift_units_done = 1'b1;
        shift_units_outcome = SIB_FULL;
      end
    end
    if (link_go) begin
      shift_units_done = 1'b1;
      shift_units_outcome = SIB_SHIFTED;
    end
  end

  assign shift_seq_fail = (state_q == H_ANSWER) && alloc_valid[level_q] && !alloc_ok[level_q];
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
  assign shift_units_path_span_result = path_span_result;
  assign shift_units_sibling_span_result = sib_span_result;

  // the parent takes the moved key and both span results, the path keeps the node that holds the key
  always_comb begin
    shift_path_entry = '0;
    shift_path_parent = '0;
    shift_wq_push = '0;
    if (link_go) begin
      shift_path_parent.valid = 1'b1;
      shift_path_parent.level = parent;
      shift_path_parent.node = parent_node;
      shift_path_parent.node.key[right_q ? path_slot : path_slot - 1'b1] = moved_key_q;
      shift_path_parent.node.child[sib_idx_q] = sib_addr_q;
      if (underflow_q) begin
        shift_path_parent.node.result[sib_idx_q] = longer(sib_span_result, lift_donor_q);
        shift_path_parent.node.result[path_slot] = lift_receiver_q;
      end else begin
        shift_path_parent.node.result[path_slot] = longer(path_span_result, lift_donor_q);
        shift_path_parent.node.result[sib_idx_q] = lift_receiver_q;
      end

      shift_path_entry.valid = 1'b1;
      shift_path_entry.level = level_q;
      shift_path_entry.enter = 1'b1;
      shift_path_entry.span_en = 1'b1;
      if (underflow_q || moved) begin
        shift_path_entry.node = receiver_q;
        shift_path_entry.lo = receiver_lo_q;
        shift_path_entry.hi = receiver_hi_q;
        shift_path_entry.cpl = receiver_cpl_q;
      end else begin
        shift_path_entry.node = donor_q;
        shift_path_entry.lo = donor_lo_q;
        shift_path_entry.hi = donor_hi_q;
        shift_path_entry.cpl = donor_cpl_q;
      end
      if (!underflow_q) begin
        shift_path_entry.idx_en = 1'b1;
        if (moved) begin
          shift_path_entry.addr_en = 1'b1;
          shift_path_entry.addr = sib_addr_q;
          shift_path_entry.idx = right_q ? split_shift_over_idx - (split_shift_over.count - amount_q + 1'b1)
              : sib_q.count + 1'b1 + split_shift_over_idx;
          shift_path_parent.idx_en = 1'b1;
          shift_path_parent.idx = sib_idx_q;
        end else begin
          shift_path_entry.idx = right_q ? split_shift_over_idx : split_shift_over_idx - amount_q;
        end
      end

      shift_wq_push.valid = 1'b1;
      shift_wq_push.level = level_q;
      if (underflow_q) begin
        shift_wq_push.addr = sib_addr_q;
        shift_wq_push.node = donor_q;
      end else begin
        shift_wq_push.addr = moved ? path_units_addr[level_q] : sib_addr_q;
        shift_wq_push.node = moved ? donor_q : receiver_q;
      end
    end
  end

endmodule
