module bf_build_tree_seq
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
  input  logic batch_begin,
  output logic engine_idle,
  output logic root_touched,
  output logic [VRF_W-1:0] root_touched_vrf,
  output logic root_touched_family,

  // op and pass key to the units
  output route_op_t seq_units_op,
  output logic [KEY_W-1:0] seq_units_key,
  output logic seq_units_abort,

  // path cache
  output logic seq_path_walk_start,
  output logic seq_path_skip_cached_leaf,
  input  logic path_seq_walk_skip,
  input  logic path_seq_walk_done,
  input  logic path_seq_present,
  output logic seq_path_cow_start,
  output logic seq_path_cow_force,
  input  logic path_seq_cow_done,
  input  logic path_seq_fail,
  input  fail_reason_e path_seq_fail_reason,
  output logic seq_path_flush,
  input  logic path_seq_flush_ready,
  input  logic path_seq_root_touched,
  input  logic [LEVELS-1:0] wq_path_empty,
  output path_write_t seq_path_entry,
  input  logic [LEVEL_W-1:0] path_units_leaf_level,
  input  wide_node_t path_units_leaf,
  input  logic [SPAN_W-1:0] path_units_leaf_lo,
  input  logic [SPAN_W-1:0] path_units_leaf_hi,

  // unit starts and answers
  output logic seq_slot_start,
  output logic seq_slot_remove_start,
  input  logic slot_seq_done,
  input  logic slot_seq_removed,
  output logic seq_sep_start,
  output logic seq_sep_active,
  input  logic sep_seq_done,
  input  logic sep_seq_removed,
  output logic seq_split_start,
  input  logic split_seq_done,
  input  logic split_seq_fail,
  input  fail_reason_e split_seq_fail_reason,
  input  logic shift_seq_fail,
  output logic seq_join_start,
  input  logic join_seq_done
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

  // merged leaf of the open run, written back a cycle after each merge
  always_comb begin
    seq_path_entry = '{default: '0};
    seq_path_entry.valid = merge_write_q;
    seq_path_entry.level = run_level_q;
    seq_path_entry.node = run_leaf_q;
  end

  logic abort;
  assign abort = state_q == ST_FAIL;

  // Endpoint 0 is never stored, so its insert or removal has nothing to do. The runs have merged every
  // endpoint of an add before its op starts, and they all stay until a delete of this batch runs, so
  // until then the op's own inserts are left out.
  logic removed_q;
  logic pass_skip;
  assign pass_skip = ((pass_kind != PASS_SLOT) && (pass_key == '0))
      || ((pass_kind == PASS_INSERT) && !run_pass_q && !removed_q);

  // unit starts
  assign seq_units_op = op_q;
  assign seq_units_key = pass_key;
  assign seq_units_abort = abort;
  assign seq_path_walk_start = (state_q == ST_PASS) && !pass_skip;
  assign seq_path_skip_cached_leaf = second_slot_pass;
  assign seq_path_cow_start = ((state_q == ST_ACTION) && (pass_kind == PASS_INSERT) && (!path_seq_present || run_pass_q))
      || (state_q == ST_PASS_END);
  assign seq_path_cow_force = state_q == ST_ACTION;
  assign seq_path_flush = state_q == ST_FLUSH;
  assign seq_slot_start = (state_q == ST_ACTION) && (pass_kind == PASS_SLOT);
  assign seq_slot_remove_start = (state_q == ST_ACTION) && (pass_kind == PASS_REMOVE);
  assign seq_sep_start = (state_q == ST_SEPARATOR) && !slot_seq_removed;
  assign seq_sep_active = state_q == ST_SEPARATOR;
  assign seq_split_start = (state_q == ST_COW) && path_seq_cow_done && (cow_return_q == ST_INSERT);
  assign seq_join_start = (state_q == ST_COW) && path_seq_cow_done && (cow_return_q == ST_UNDERFLOW);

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
      run_leaf_q <= path_units_leaf;
      run_level_q <= path_units_leaf_level;
      run_lo_q <= path_units_leaf_lo;
      run_hi_q <= path_units_leaf_hi;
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
  assign root_touched = root_touched_q;
  assign root_touched_vrf = op_q.vrf;
  assign root_touched_family = op_q.family;

endmodule
