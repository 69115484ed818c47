module bf_build_replay import bf_pkg::*; #(
  parameter int LOG_DEPTH = REDUCED ? 512 : 2048
) (
  input  logic clk,
  input  logic rst_n,

  // touched entries
  input  logic root_touched,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [VRF_W-1:0] root_vrf,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic root_family,
  input  logic table_valid,
  input  logic [1:0] table_kind,
  input  logic [15:0] table_index,
  output logic table_ready,
  output logic pending,
  output logic overflow,

  // replay control
  input  logic start,
  input  logic active_epoch,
  output logic busy,
  output logic done,

  // root slot copy
  output probe_t probe,
  input  logic probe_taken,
  /* verilator lint_off UNUSEDSIGNAL */
  input  probe_return_t probe_return,
  /* verilator lint_on UNUSEDSIGNAL */
  output node_write_t write,
  input  logic write_done,

  // next-hop and group copy
  output nh_access_t access,
  input  logic access_done,
  input  nh_return_t access_return
);

  localparam logic [1:0] KIND_ROOT = 2'd0;
  localparam logic [1:0] KIND_NH = 2'd1;
  localparam logic [1:0] KIND_GROUP = 2'd2;
  localparam int ENTRY_W = 18;
  localparam int RECENT = 4;
  localparam int ROOT_INDEX_W = VRF_IDX_W + 1;
  localparam int ROOT_INDICES = 1 << ROOT_INDEX_W;

  function automatic logic [1:0] first_kind(input logic [2:0] kinds);
    if (kinds[KIND_ROOT]) begin
      return KIND_ROOT;
    end else if (kinds[KIND_NH]) begin
      return KIND_NH;
    end
    return KIND_GROUP;
  endfunction

  typedef enum logic [2:0] {
    R_IDLE,
    R_FETCH,
    R_PROBE,
    R_RETURN,
    R_WRITE,
    R_READ,
    R_COPY
  } replay_state_e;

  replay_state_e state_q;

  // log entry push
  logic candidate_valid_q;
  logic [ENTRY_W-1:0] candidate_q;
  logic [RECENT-1:0] recent_valid_q;
  logic [RECENT-1:0][ENTRY_W-1:0] recent_q;
  logic [2:0] lost_q;
  logic root_seen_hit;
  logic [ROOT_INDEX_W-1:0] root_index;
  logic duplicate;
  logic log_push;
  logic log_full;
  logic log_pop;
  logic log_empty;
  logic [ENTRY_W-1:0] log_data;
  logic [$clog2(LOG_DEPTH):0] log_count;

  // root slots are deduplicated exactly, other entries against the last few pushed
  assign root_index = {root_vrf[VRF_IDX_W-1:0], root_family};

  // seen roots, a bit per root index in words of a RAM
  // A word counts as zero until its valid bit is set, so the start of a replay clears every word
  // at once by clearing the valid bits, and the RAM needs no reset sweep.
  localparam int SEEN_WORD_W = 32;
  localparam int SEEN_BIT_W = 5;
  localparam int SEEN_WORDS_USED = (ROOT_INDICES + SEEN_WORD_W - 1) / SEEN_WORD_W;
  localparam int SEEN_WORDS = (SEEN_WORDS_USED < 2) ? 2 : SEEN_WORDS_USED;
  localparam int SEEN_ADDR_W = $clog2(SEEN_WORDS);
  localparam int SET_DEPTH = 4;
  localparam int SET_PTR_W = $clog2(SET_DEPTH);

  function automatic logic [SEEN_ADDR_W-1:0] seen_addr(input logic [ROOT_INDEX_W-1:0] index);
    return SEEN_ADDR_W'(index >> SEEN_BIT_W);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SEEN_BIT_W-1:0] seen_bit(input logic [ROOT_INDEX_W-1:0] index);
    return SEEN_BIT_W'(index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SEEN_WORD_W-1:0] seen_mask(input logic [ROOT_INDEX_W-1:0] index);
    return SEEN_WORD_W'(1) << seen_bit(index);
  endfunction

  logic [SEEN_WORDS-1:0] seen_valid_q;
  logic seen_valid_hit_q;
  logic [SEEN_WORD_W-1:0] seen_pending_q;
  logic [SEEN_WORD_W-1:0] seen_current;
  logic [ROOT_INDEX_W-1:0] candidate_root;
  logic candidate_is_root;
  logic seen_enable;
  logic seen_write;
  logic [SEEN_ADDR_W-1:0] seen_ram_addr;
  logic [SEEN_WORD_W-1:0] seen_rdata;

  // seen words waiting for a cycle without a lookup, searched whole
  logic [SET_DEPTH-1:0] set_valid_q;
  logic [SET_DEPTH-1:0][SEEN_ADDR_W-1:0] set_addr_q;
  logic [SET_DEPTH-1:0][SEEN_WORD_W-1:0] set_word_q;
  logic [SET_PTR_W-1:0] set_head_q;
  logic [SET_PTR_W-1:0] set_tail_q;
  logic set_push;
  logic set_pop;
  logic set_full;
  logic set_lost;
  logic [SEEN_WORD_W-1:0] set_match;

  assign candidate_root = candidate_q[ROOT_INDEX_W-1:0];
  assign candidate_is_root = candidate_valid_q && candidate_q[ENTRY_W-1-:2] == KIND_ROOT;

  // word of the candidate as the batch has set it so far
  assign seen_current = (seen_valid_hit_q ? seen_rdata : '0) | seen_pending_q;
  assign root_seen_hit = seen_current[seen_bit(candidate_root)];

  assign set_full = &set_valid_q;
  assign set_pop = !root_touched && set_valid_q[set_head_q];
  assign set_push = candidate_is_root && !duplicate && (!set_full || set_pop);
  assign set_lost = candidate_is_root && !duplicate && set_full && !set_pop;

  assign seen_enable = root_touched || set_pop;
  assign seen_write = !root_touched;
  assign seen_ram_addr = root_touched ? seen_addr(root_index) : set_addr_q[set_head_q];

  bf_ram_sp #(
    .WIDTH(SEEN_WORD_W),
    .DEPTH(SEEN_WORDS)
  ) u_seen (
    .clk(clk),
    .enable(seen_enable),
    .write(seen_write),
    .addr(seen_ram_addr),
    .wdata(set_word_q[set_head_q]),
    .rdata(seen_rdata)
  );

  // The candidate in flight is forwarded whether or not it is new, because its word then holds
  // exactly the roots set so far. Without it a root set in the last cycle would be lost from the
  // word written back for the next candidate of that word.
  always_comb begin
    set_match = '0;
    for (int i = 0; i < SET_DEPTH; i++) begin
      if (set_valid_q[i] && set_addr_q[i] == seen_addr(root_index)) begin
        set_match = set_match | set_word_q[i];
      end
    end
    if (candidate_is_root && seen_addr(candidate_root) == seen_addr(root_index)) begin
      set_match = set_match | seen_current | seen_mask(candidate_root);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_valid_q <= '0;
      seen_valid_hit_q <= 1'b0;
      set_valid_q <= '0;
      set_head_q <= '0;
      set_tail_q <= '0;
    end else begin
      seen_valid_hit_q <= seen_valid_q[seen_addr(root_index)];
      if (set_pop) begin
        seen_valid_q[set_addr_q[set_head_q]] <= 1'b1;
        set_valid_q[set_head_q] <= 1'b0;
        set_head_q <= set_head_q + 1'b1;
      end
      if (set_push) begin
        set_valid_q[set_tail_q] <= 1'b1;
        set_tail_q <= set_tail_q + 1'b1;
      end
      if (start) begin
        seen_valid_q <= '0;
        set_valid_q <= '0;
        set_head_q <= '0;
        set_tail_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    seen_pending_q <= set_match;
    if (set_push) begin
      set_addr_q[set_tail_q] <= seen_addr(candidate_root);
      set_word_q[set_tail_q] <= seen_current | seen_mask(candidate_root);
    end
  end

  always_comb begin
    duplicate = candidate_q[ENTRY_W-1-:2] == KIND_ROOT && root_seen_hit;
    for (int i = 0; i < RECENT; i++) begin
      if (recent_valid_q[i] && recent_q[i] == candidate_q) begin
        duplicate = 1'b1;
      end
    end
  end

  assign table_ready = !root_touched;
  assign log_push = candidate_valid_q && !duplicate && !log_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q <= 1'b0;
      recent_valid_q <= '0;
      lost_q <= '0;
    end else begin
      candidate_valid_q <= root_touched || table_valid;
      if (candidate_valid_q && !duplicate) begin
        recent_valid_q <= {recent_valid_q[RECENT-2:0], 1'b1};
      end
      if (candidate_valid_q && !duplicate && log_full) begin
        lost_q[candidate_q[ENTRY_W-1-:2]] <= 1'b1;
      end

      // A root that finds no room among the waiting words is no longer deduplicated, so it is
      // treated as a lost log entry: the batch fails and the replay copies every root slot.
      if (set_lost) begin
        lost_q[KIND_ROOT] <= 1'b1;
      end
      if (start) begin
        recent_valid_q <= '0;
      end
      if (done) begin
        lost_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (root_touched) begin
      candidate_q <= {KIND_ROOT, 16'(root_index)};
    end else begin
      candidate_q <= {table_kind, table_index};
    end
    if (candidate_valid_q && !duplicate) begin
      recent_q <= {recent_q[RECENT-2:0], candidate_q};
    end
  end

  bf_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(LOG_DEPTH)
  ) u_log (
    .clk(clk),
    .rst_n(rst_n),
    .push(log_push),
    .push_data(candidate_q),
    .full(log_full),
    .pop(log_pop),
    .pop_data(log_data),
    .empty(log_empty),
    .count(log_count)
  );

  assign pending = candidate_valid_q;
  assign overflow = |lost_q;

  // every entry of a kind whose log entries were lost is copied
  logic [2:0] sweep_kinds_q;
  logic [2:0] sweep_rest;
  logic sweep_q;
  logic [1:0] sweep_kind_q;
  logic [15:0] sweep_index_q;
  logic sweep_last;

  always_comb begin
    case (sweep_kind_q)
      KIND_ROOT: sweep_last = sweep_index_q == 16'((1 << ROOT_INDEX_W) - 1);
      KIND_NH: sweep_last = sweep_index_q == 16'(NH_ENTRIES - 1);
      default: sweep_last = sweep_index_q == 16'(GROUP_ENTRIES - 1);
    endcase
  end

  assign sweep_q = |sweep_kinds_q;
  assign sweep_rest = sweep_kinds_q & ~(3'b001 << sweep_kind_q);

  // entry sequencing
  logic [ENTRY_W-1:0] entry_q;
  logic fetch_log;
  logic fetch_sweep;
  logic [ENTRY_W-1:0] fetch_entry;
  logic done_seen_q;
  logic return_seen_q;
  node_t word_q;
  /* verilator lint_off UNUSEDSIGNAL */
  nh_return_t table_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // the log's count also covers entries still on their way to its output
  assign fetch_log = state_q == R_FETCH && !log_empty;
  assign fetch_sweep = state_q == R_FETCH && log_count == '0 && sweep_q;
  assign fetch_entry = fetch_log ? log_data : {sweep_kind_q, sweep_index_q};
  assign log_pop = fetch_log;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= R_IDLE;
      sweep_kinds_q <= '0;
      sweep_kind_q <= KIND_ROOT;
      sweep_index_q <= '0;
      done_seen_q <= 1'b0;
      return_seen_q <= 1'b0;
    end else begin
      case (state_q)
        R_IDLE: begin
          if (start) begin
            state_q <= R_FETCH;
            sweep_kinds_q <= lost_q;
            sweep_kind_q <= first_kind(lost_q);
            sweep_index_q <= '0;
          end
        end
        R_FETCH: begin
          if (fetch_log || fetch_sweep) begin
            if (fetch_entry[ENTRY_W-1-:2] == KIND_ROOT) begin
              state_q <= R_PROBE;
            end else begin
              state_q <= R_READ;
            end
            done_seen_q <= 1'b0;
            return_seen_q <= 1'b0;
          end else if (log_count == '0 && !sweep_q) begin
            state_q <= R_IDLE;
          end
          if (fetch_sweep) begin
            if (sweep_last) begin
              sweep_index_q <= '0;
              sweep_kinds_q <= sweep_rest;
              sweep_kind_q <= first_kind(sweep_rest);
            end else begin
              sweep_index_q <= sweep_index_q + 16'd1;
            end
          end
        end
        R_PROBE: begin
          if (probe_taken) begin
            state_q <= R_RETURN;
          end
        end
        R_RETURN: begin
          if (probe_return.valid) begin
            state_q <= R_WRITE;
          end
        end
        R_WRITE: begin
          if (write_done) begin
            state_q <= R_FETCH;
          end
        end
        R_READ: begin
          if (access_done) begin
            done_seen_q <= 1'b1;
          end
          if (access_return.valid) begin
            return_seen_q <= 1'b1;
          end
          if ((access_done || done_seen_q) && (access_return.valid || return_seen_q)) begin
            state_q <= R_COPY;
          end
        end
        R_COPY: begin
          if (access_done) begin
            state_q <= R_FETCH;
          end
        end
        default: state_q <= R_IDLE;
      endcase
    end
  end

  assign done = state_q == R_FETCH && log_count == '0 && !sweep_q && !fetch_log;
  assign busy = state_q != R_IDLE;

  always_ff @(posedge clk) begin
    if (fetch_log || fetch_sweep) begin
      entry_q <= fetch_entry;
    end
    if (state_q == R_RETURN && probe_return.valid) begin
      word_q <= probe_return.word;
    end
    if (state_q == R_READ && access_return.valid) begin
      table_q <= access_return;
    end
  end

  // active root read and shadow root write
  logic [VRF_IDX_W-1:0] entry_vrf;
  logic entry_family;

  assign entry_vrf = entry_q[ROOT_INDEX_W-1:1];
  assign entry_family = entry_q[0];

  always_comb begin
    probe = '0;
    probe.valid = state_q == R_PROBE;
    probe.epoch = active_epoch;
    probe.vrf = VRF_W'(entry_vrf);
    probe.family = entry_family;
    write = '0;
    write.valid = state_q == R_WRITE;
    write.addr = PTR_W'({!active_epoch, entry_vrf, entry_family});
    write.word = word_q;
  end

  // next-hop and group copy
  always_comb begin
    access = '0;
    access.epoch = active_epoch;
    access.index = entry_q[15:0];
    if (state_q == R_READ) begin
      access.valid = !done_seen_q;
      access.op = (entry_q[ENTRY_W-1-:2] == KIND_GROUP) ? NH_OP_READ_GROUP : NH_OP_READ_NH;
    end else if (state_q == R_COPY) begin
      access.valid = 1'b1;
      access.epoch = !active_epoch;
      access.op = (entry_q[ENTRY_W-1-:2] == KIND_GROUP) ? NH_OP_WRITE_GROUP : NH_OP_WRITE_NH;
      access.data = table_q.data;
      access.size = table_q.size;
      access.members = table_q.members;
      access.poison = table_q.uncorrectable;
    end
  end

endmodule
