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
  logic [ROOT_INDICES-1:0] root_seen_q;
  logic root_seen_hit_q;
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

  always_comb begin
    duplicate = candidate_q[ENTRY_W-1-:2] == KIND_ROOT && root_seen_hit_q;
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
      root_seen_q <= '0;
      root_seen_hit_q <= 1'b0;
    end else begin
      candidate_valid_q <= root_touched || table_valid;
      root_seen_hit_q <= root_seen_q[root_index];
      if (candidate_valid_q && !duplicate) begin
        recent_valid_q <= {recent_valid_q[RECENT-2:0], 1'b1};
      end
      if (candidate_valid_q && candidate_q[ENTRY_W-1-:2] == KIND_ROOT) begin
        root_seen_q[candidate_q[ROOT_INDEX_W-1:0]] <= 1'b1;
      end
      if (candidate_valid_q && !duplicate && log_full) begin
        lost_q[candidate_q[ENTRY_W-1-:2]] <= 1'b1;
      end
      if (start) begin
        recent_valid_q <= '0;
        root_seen_q <= '0;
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
    end
  end

endmodule
