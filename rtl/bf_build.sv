module bf_build import bf_pkg::*; (
  input  logic clk,
  input  logic rst_n,

  // change queue
  input  logic csr_build_word_valid,
  input  logic [31:0] csr_build_word,
  output logic build_csr_word_pop,

  // probes
  output probe_t build_key_probe,
  input  logic key_build_probe_taken,
  /* verilator lint_off UNUSEDSIGNAL */
  input  probe_return_t [LEVELS-1:0] tree_build_probe_return,
  /* verilator lint_on UNUSEDSIGNAL */

  // node banks
  output node_write_t [LEVELS-1:0] build_mem_write,
  input  logic [LEVELS-1:0] mem_build_write_done,
  output logic build_mem_batch_begin,
  output logic build_mem_retire,
  output logic build_mem_retire_commit,
  output logic build_mem_retire_epoch,
  input  logic mem_build_retire_done,
  input  logic mem_build_log_overflow,

  // next-hop and group tables
  output nh_access_t build_nh_access,
  input  logic nh_build_access_done,
  input  nh_return_t nh_build_return,

  // acl registers
  output range_write_t build_key_range_write,
  output logic [4:0] build_key_overlap_index,
  input  logic [ACL_RANGES-1:0] key_build_overlap_src,
  input  logic [ACL_RANGES-1:0] key_build_overlap_dst,
  output acl_reg_write_t build_acl_reg_write,
  input  acl_tuple_t [1:0][ACL_TUPLES-1:0] acl_build_tuples,
  output logic [ACL_TUPLES-1:0][ACL_ENTRY_COUNT_W-1:0] build_csr_acl_entries,
  output acl_access_t [ACL_WAYS-1:0] build_acl_access,
  input  logic [ACL_WAYS-1:0] acl_build_access_done,
  input  acl_return_t [ACL_WAYS-1:0] acl_build_return,

  // host rows, unused without IPv6
  /* verilator lint_off UNUSEDSIGNAL */
  output host_a_access_t build_host_a_access,
  input  host_a_return_t host_build_a_return,
  output host_b_access_t build_host_b_access,
  input  host_b_return_t host_build_b_return,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [15:0] build_csr_host_count_a,
  output logic [15:0] build_csr_host_count_b,

  // commit
  input  logic tpc_build_epoch,
  output logic build_tpc_prepared,
  output logic build_tpc_failed,
  output logic [BATCH_W-1:0] build_tpc_batch,
  input  logic tpc_build_decide,
  input  logic tpc_build_commit,
  output logic build_tpc_idle,
  output batch_state_e build_tpc_state,
  output fail_reason_e build_tpc_reason,

  // status
  output batch_state_e build_csr_batch_state,
  output fail_reason_e build_csr_fail_reason,
  output logic [BATCH_W-1:0] build_csr_batch,
  output logic [31:0] build_csr_records,
  output logic [31:0] build_csr_cycles,
  output logic build_csr_prepared_event,
  output logic build_csr_failed_event,

  // route engine
  output logic build_engine_op_valid,
  output route_op_t build_engine_op,
  output logic build_engine_op_high,
  input  logic engine_build_op_ready,
  input  logic engine_build_op_done,
  input  fail_reason_e engine_build_op_fail,
  output logic build_engine_batch_begin,
  output logic build_engine_shadow_epoch,
  input  logic engine_build_idle,
  input  probe_t engine_build_probe,
  output logic build_engine_probe_taken,
  input  node_write_t [LEVELS-1:0] engine_build_write,
  output logic [LEVELS-1:0] build_engine_write_done,
  input  logic engine_build_root_touched,
  input  logic [VRF_W-1:0] engine_build_root_touched_vrf,
  input  logic engine_build_root_touched_family
);

  localparam int OPS_W = 8;

  typedef enum logic [2:0] {
    S_IDLE,
    S_BUILD,
    S_CLOSE,
    S_PREPARED,
    S_DRAIN,
    S_RETIRE,
    S_REPLAY,
    S_DECISION
  } control_state_e;

  control_state_e state_q;
  logic failed_q;
  logic closed_q;
  logic commit_q;
  logic retire_pulse_q;
  logic replay_start_q;
  logic begin_q;
  fail_reason_e reason_q;
  logic [BATCH_W-1:0] batch_q;
  logic [31:0] cycles_q;
  logic [OPS_W-1:0] outstanding_q;
  logic prepared_event_q;
  logic failed_event_q;

  // parser
  logic parse_take;
  logic parse_discard;
  logic parse_op_valid;
  route_op_t parse_op;
  nh_access_t parse_access;
  logic parse_touch_valid;
  logic [1:0] parse_touch_kind;
  logic [15:0] parse_touch_index;
  logic parse_head_taken;
  logic parse_malformed;
  logic parse_batch_end;
  logic parse_count_match;
  logic parse_batch_closed;
  logic [BATCH_W-1:0] parse_batch_number;
  logic [31:0] parse_records;
  logic parse_busy;
  logic batch_start;
  logic parse_acl_valid;
  record_head_t parse_acl_head;
  logic [32*(ACL_ADD_WORDS-1)-1:0] parse_acl_body;
  logic acl_done;
  logic acl_malformed;
  logic acl_busy;
  logic acl_fail;
  fail_reason_e acl_fail_reason;
  logic acl_replay_busy;
  logic route_replay_done_q;

  // update sorter
  logic sort_in_ready;
  logic sort_flush;
  logic sort_out_valid;
  route_op_t sort_out_op;
  logic sort_out_high;
  // route number and chunk end serve the sorter's checker and testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [5:0] sort_out_route;
  logic sort_out_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sort_out_ready;
  logic sort_idle;
  nh_access_t parse_access_held;

  // host routes
  /* verilator lint_off UNUSEDSIGNAL */
  logic parse_host_valid;
  host_op_t parse_host_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic host_ready;
  logic host_fail;
  fail_reason_e host_fail_reason;
  logic host_idle;
  logic host_log_overflow;
  logic host_replay_busy;

  // touched log and replay
  logic log_table_ready;
  logic log_pending;
  logic log_overflow;
  logic replay_busy;
  logic replay_done;
  logic route_replay_done;
  probe_t replay_probe;
  node_write_t replay_write;
  nh_access_t replay_access;

  assign parse_take = state_q == S_IDLE || (state_q == S_BUILD && !failed_q);
  assign parse_discard = failed_q && !closed_q;
  assign batch_start = state_q == S_IDLE && parse_head_taken;

  bf_build_parse u_parse (
    .clk(clk),
    .rst_n(rst_n),
    .word_valid(csr_build_word_valid),
    .word(csr_build_word),
    .word_pop(build_csr_word_pop),
    .take(parse_take),
    .discard(parse_discard),
    .shadow_epoch(!tpc_build_epoch),
    .records_clear(batch_start),
    .op_valid(parse_op_valid),
    .op(parse_op),
    .op_ready(sort_in_ready),
    .host_valid(parse_host_valid),
    .host_op(parse_host_op),
    .host_ready(host_ready),
    .access(parse_access),
    .access_done(nh_build_access_done),
    .touch_valid(parse_touch_valid),
    .touch_kind(parse_touch_kind),
    .touch_index(parse_touch_index),
    .touch_ready(log_table_ready),
    .acl_valid(parse_acl_valid),
    .acl_head(parse_acl_head),
    .acl_body(parse_acl_body),
    .acl_done(acl_done),
    .acl_malformed(acl_malformed),
    .head_taken(parse_head_taken),
    .malformed(parse_malformed),
    .batch_end(parse_batch_end),
    .count_match(parse_count_match),
    .batch_closed(parse_batch_closed),
    .batch_number(parse_batch_number),
    .records(parse_records),
    .busy(parse_busy)
  );

  // Routes are sorted in chunks. A record of another kind closes the open chunk and waits
  // until every route before it has gone to the engine.
  assign sort_flush = parse_access.valid || state_q == S_CLOSE;

  bf_sort u_sort (
    .clk(clk),
    .rst_n(rst_n),
    .clear(failed_q),
    .in_valid(parse_op_valid),
    .in_op(parse_op),
    .in_ready(sort_in_ready),
    .flush(sort_flush),
    .out_valid(sort_out_valid),
    .out_op(sort_out_op),
    .out_high(sort_out_high),
    .out_route(sort_out_route),
    .out_last(sort_out_last),
    .out_ready(sort_out_ready),
    .idle(sort_idle)
  );

  // every endpoint event goes to the engine, which counts a route op at its high endpoint
  assign sort_out_ready = engine_build_op_ready;

  always_comb begin
    parse_access_held = parse_access;
    parse_access_held.valid = parse_access.valid && sort_idle;
  end

  bf_build_replay u_replay (
    .clk(clk),
    .rst_n(rst_n),
    .root_touched(engine_build_root_touched),
    .root_vrf(engine_build_root_touched_vrf),
    .root_family(engine_build_root_touched_family),
    .table_valid(parse_touch_valid),
    .table_kind(parse_touch_kind),
    .table_index(parse_touch_index),
    .table_ready(log_table_ready),
    .pending(log_pending),
    .overflow(log_overflow),
    .start(replay_start_q),
    .active_epoch(tpc_build_epoch),
    .busy(replay_busy),
    .done(route_replay_done),
    .probe(replay_probe),
    .probe_taken(key_build_probe_taken),
    .probe_return(tree_build_probe_return[0]),
    .write(replay_write),
    .write_done(mem_build_write_done[0]),
    .access(replay_access),
    .access_done(nh_build_access_done),
    .access_return(nh_build_return)
  );

  if (HOST_EN) begin : g_host
    bf_build_host u_host (
      .clk(clk),
      .rst_n(rst_n),
      .shadow_epoch(!tpc_build_epoch),
      .op_valid(parse_host_valid),
      .op(parse_host_op),
      .op_ready(host_ready),
      .fail(host_fail),
      .fail_reason(host_fail_reason),
      .idle(host_idle),
      .log_overflow(host_log_overflow),
      .replay_start(replay_start_q),
      .replay_busy(host_replay_busy),
      .count_a(build_csr_host_count_a),
      .count_b(build_csr_host_count_b),
      .build_host_a_access(build_host_a_access),
      .host_build_a_return(host_build_a_return),
      .build_host_b_access(build_host_b_access),
      .host_build_b_return(host_build_b_return)
    );
  end else begin : g_no_host
    assign host_ready = 1'b1;
    assign host_fail = 1'b0;
    assign host_fail_reason = FAIL_NONE;
    assign host_idle = 1'b1;
    assign host_log_overflow = 1'b0;
    assign host_replay_busy = 1'b0;
    assign build_csr_host_count_a = '0;
    assign build_csr_host_count_b = '0;
    assign build_host_a_access = '0;
    assign build_host_b_access = '0;
  end

  // failure detection
  logic batch_open;
  logic drained;
  logic fail_now;
  fail_reason_e fail_reason;

  assign batch_open = state_q == S_BUILD || state_q == S_CLOSE || batch_start;
  assign drained = !parse_busy && sort_idle && outstanding_q == '0 && engine_build_idle && !log_pending && !acl_busy &&
                   host_idle;

  // the node log level still shows the previous batch until bf_mem has seen the batch begin pulse
  always_comb begin
    fail_reason = FAIL_NONE;
    if (parse_malformed) begin
      fail_reason = FAIL_MALFORMED;
    end else if (parse_batch_end && !parse_count_match) begin
      fail_reason = FAIL_COUNT;
    end else if (acl_fail) begin
      fail_reason = acl_fail_reason;
    end else if (engine_build_op_done && engine_build_op_fail != FAIL_NONE) begin
      fail_reason = engine_build_op_fail;
    end else if (mem_build_log_overflow && state_q != S_IDLE && !begin_q) begin
      fail_reason = FAIL_LOG;
    end else if (host_fail) begin
      fail_reason = host_fail_reason;
    end else if (log_overflow || host_log_overflow) begin
      fail_reason = FAIL_LOG;
    end
  end

  assign fail_now = batch_open && !failed_q && fail_reason != FAIL_NONE;

  // batch control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      failed_q <= 1'b0;
      closed_q <= 1'b0;
      commit_q <= 1'b0;
      retire_pulse_q <= 1'b0;
      replay_start_q <= 1'b0;
      begin_q <= 1'b0;
      reason_q <= FAIL_NONE;
      batch_q <= '0;
      cycles_q <= '0;
      prepared_event_q <= 1'b0;
      failed_event_q <= 1'b0;
    end else begin
      retire_pulse_q <= 1'b0;
      replay_start_q <= 1'b0;
      prepared_event_q <= 1'b0;
      failed_event_q <= fail_now;
      begin_q <= batch_start;

      if (batch_start) begin
        failed_q <= 1'b0;
        closed_q <= 1'b0;
        reason_q <= FAIL_NONE;
        cycles_q <= 32'd1;
      end else if (state_q == S_BUILD || state_q == S_CLOSE) begin
        cycles_q <= cycles_q + 32'd1;
      end

      if (parse_batch_closed) begin
        closed_q <= 1'b1;
        batch_q <= parse_batch_number;
      end

      if (fail_now) begin
        failed_q <= 1'b1;
        reason_q <= fail_reason;
      end

      case (state_q)
        S_IDLE: begin
          if (batch_start) begin
            state_q <= fail_now ? S_DRAIN : S_BUILD;
          end
        end
        S_BUILD: begin
          if (fail_now) begin
            state_q <= S_DRAIN;
          end else if (parse_batch_end) begin
            state_q <= S_CLOSE;
          end
        end
        S_CLOSE: begin
          if (fail_now) begin
            state_q <= S_DRAIN;
          end else if (drained) begin
            state_q <= S_PREPARED;
            prepared_event_q <= 1'b1;
          end
        end
        S_PREPARED: begin
          if (tpc_build_decide) begin
            state_q <= S_RETIRE;
            commit_q <= tpc_build_commit;
            retire_pulse_q <= 1'b1;
          end
        end
        S_DRAIN: begin
          if (drained) begin
            state_q <= S_RETIRE;
            commit_q <= 1'b0;
            retire_pulse_q <= 1'b1;
          end
        end
        S_RETIRE: begin
          if (mem_build_retire_done) begin
            state_q <= S_REPLAY;
            replay_start_q <= 1'b1;
          end
        end
        S_REPLAY: begin
          if (!replay_start_q && replay_done && !host_replay_busy) begin
            state_q <= failed_q ? S_DECISION : S_IDLE;
          end
        end
        S_DECISION: begin
          if (closed_q && tpc_build_decide) begin
            state_q <= S_IDLE;
            failed_q <= 1'b0;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  // route ops in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OPS_W'(build_engine_op_valid && engine_build_op_ready && build_engine_op_high)
                       - OPS_W'(engine_build_op_done);
    end
  end

  // engine side
  assign build_engine_op_valid = sort_out_valid;
  assign build_engine_op = sort_out_op;
  assign build_engine_op_high = sort_out_high;
  assign build_engine_batch_begin = begin_q;
  assign build_engine_shadow_epoch = !tpc_build_epoch;

  // probe and bank write ports, the replay owns them while the engine is idle
  always_comb begin
    build_key_probe = engine_build_probe;
    build_engine_probe_taken = key_build_probe_taken;
    build_mem_write = engine_build_write;
    build_engine_write_done = mem_build_write_done;
    if (replay_busy) begin
      build_key_probe = replay_probe;
      build_engine_probe_taken = 1'b0;
      build_mem_write = '0;
      build_mem_write[0] = replay_write;
      build_engine_write_done = '0;
    end
  end

  assign build_nh_access = replay_busy ? replay_access : parse_access_held;

  // node banks
  assign build_mem_batch_begin = begin_q;
  assign build_mem_retire = retire_pulse_q;
  assign build_mem_retire_commit = commit_q;
  assign build_mem_retire_epoch = !tpc_build_epoch;

  // the route replay's done is a pulse, and the acl rows may still be syncing then
  assign replay_done = (route_replay_done || route_replay_done_q) && !acl_replay_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_replay_done_q <= 1'b0;
    end else if (replay_start_q) begin
      route_replay_done_q <= 1'b0;
    end else if (route_replay_done) begin
      route_replay_done_q <= 1'b1;
    end
  end

  // acl records, the batch-end range check and the register copy at replay
  if (ACL_EN) begin : g_acl
    bf_build_acl u_acl (
      .clk(clk),
      .rst_n(rst_n),
      .record_valid(parse_acl_valid),
      .record_head(parse_acl_head),
      .record_body(parse_acl_body),
      .record_done(acl_done),
      .record_malformed(acl_malformed),
      .shadow_epoch(!tpc_build_epoch),
      .check_start(parse_batch_end),
      .busy(acl_busy),
      .fail(acl_fail),
      .fail_reason(acl_fail_reason),
      .replay_start(replay_start_q),
      .replay_busy(acl_replay_busy),
      .build_key_range_write(build_key_range_write),
      .build_key_overlap_index(build_key_overlap_index),
      .key_build_overlap_src(key_build_overlap_src),
      .key_build_overlap_dst(key_build_overlap_dst),
      .build_acl_reg_write(build_acl_reg_write),
      .acl_build_tuples(acl_build_tuples),
      .build_csr_acl_entries(build_csr_acl_entries),
      .build_acl_access(build_acl_access),
      .acl_build_access_done(acl_build_access_done),
      .acl_build_return(acl_build_return)
    );
  end else begin : g_no_acl
    assign acl_done = parse_acl_valid;
    assign acl_malformed = parse_acl_valid;
    assign acl_busy = 1'b0;
    assign acl_fail = 1'b0;
    assign acl_fail_reason = FAIL_NONE;
    assign acl_replay_busy = 1'b0;
    assign build_acl_access = '0;
    assign build_key_range_write = '0;
    assign build_key_overlap_index = '0;
    assign build_acl_reg_write = '0;
    assign build_csr_acl_entries = '0;
  end

  // commit side, the participant sees the batch as BATCH_STATUS shows it
  assign build_tpc_prepared = build_csr_batch_state == BATCH_PREPARED;
  assign build_tpc_failed = build_csr_batch_state == BATCH_FAILED;
  assign build_tpc_batch = build_csr_batch;
  assign build_tpc_idle = build_csr_batch_state == BATCH_IDLE;
  assign build_tpc_state = build_csr_batch_state;
  assign build_tpc_reason = build_csr_fail_reason;

  // status
  always_comb begin
    case (state_q)
      S_IDLE: build_csr_batch_state = BATCH_IDLE;
      S_BUILD, S_CLOSE: build_csr_batch_state = BATCH_BUILDING;
      S_PREPARED: build_csr_batch_state = BATCH_PREPARED;
      S_DECISION: build_csr_batch_state = BATCH_FAILED;
      default: build_csr_batch_state = BATCH_REPLAY;
    endcase
    // a drain that outlasts the batch end counts as part of the restore, so failed is shown only after the replay
    if (failed_q && !closed_q) begin
      build_csr_batch_state = BATCH_DISCARDING;
    end
  end

  assign build_csr_fail_reason = reason_q;
  assign build_csr_batch = batch_q;
  assign build_csr_records = parse_records;
  assign build_csr_cycles = cycles_q;
  assign build_csr_prepared_event = prepared_event_q;
  assign build_csr_failed_event = failed_event_q;

endmodule
