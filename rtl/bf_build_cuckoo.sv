module bf_build_cuckoo #(
  parameter int KEY_W = 141,
  parameter int DATA_W = 17,
  parameter int WAYS = 2,
  parameter int BUCKETS = 5120,
  parameter int ENTRIES = 4,
  parameter int BOUND = 32,
  parameter int GROUP_LIMIT = 0,
  parameter logic [KEY_W-1:0] GROUP_MASK = '0,
  parameter int HASH_LATENCY = 2,
  localparam int BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1,
  localparam int HALF_W = DATA_W + 1,
  localparam int ENTRY_W = KEY_W + 2 * HALF_W,
  localparam int ROW_W = ENTRIES * ENTRY_W
) (
  input  logic clk,
  input  logic rst_n,
  input  logic shadow_epoch,

  // ops
  input  logic op_valid,
  output logic op_ready,
  input  logic [1:0] op_kind,
  input  logic [KEY_W-1:0] op_key,
  input  logic [DATA_W-1:0] op_data,
  input  logic op_way,
  input  logic [BUCKET_W-1:0] op_bucket,

  // results
  output logic done,
  output bf_pkg::fail_reason_e done_reason,
  output logic done_taken,
  output logic [2:0] done_freed,
  output logic idle,

  // touched rows
  output logic touch_valid,
  output logic touch_way,
  output logic [BUCKET_W-1:0] touch_bucket,

  // hash of a key
  output logic [KEY_W-1:0] hash_key,
  input  logic [WAYS-1:0][BUCKET_W-1:0] hash_bucket,

  // bucket rows, one port per way
  output logic [WAYS-1:0] access_valid,
  output logic [WAYS-1:0] access_write,
  output logic [WAYS-1:0][BUCKET_W-1:0] access_bucket,
  output logic [WAYS-1:0][ROW_W-1:0] access_row,
  input  logic [WAYS-1:0] access_done,
  input  logic [WAYS-1:0] return_valid,
  input  logic [WAYS-1:0][ROW_W-1:0] return_row,
  input  logic [WAYS-1:0] return_uncorrectable
);

  localparam logic [1:0] OP_SET = 2'd0;
  localparam logic [1:0] OP_DELETE = 2'd1;
  localparam int SLOT_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int PATH = BOUND;
  localparam int PATH_W = $clog2(PATH);
  localparam int READS_W = $clog2(BOUND + 1);
  localparam int WAIT_W = $clog2(HASH_LATENCY + 2);
  localparam int COUNT_W = $clog2(2 * ENTRIES + 1);

  if (WAYS != 2) begin : g_ways_check
    $error("bf_build_cuckoo supports two ways only");
  end
  if (BOUND < 3) begin : g_bound_check
    $error("bf_build_cuckoo needs a bound of at least three reads");
  end

  typedef enum logic [3:0] {
    S_IDLE,
    S_HASH,
    S_READ,
    S_CHECK,
    S_DECIDE,
    S_WALK_HASH,
    S_WALK_READ,
    S_WALK_CHECK,
    S_WALK_DECIDE,
    S_MOVE_ISSUE,
    S_MOVE_READ,
    S_WRITE,
    S_SYNC_READ,
    S_FINISH
  } state_e;

  // entry fields
  function automatic logic [ENTRY_W-1:0] entry_of(input logic [ROW_W-1:0] row, input int slot);
    return row[slot*ENTRY_W+:ENTRY_W];
  endfunction

  function automatic logic [KEY_W-1:0] key_of(input logic [ROW_W-1:0] row, input int slot);
    return row[slot*ENTRY_W+:KEY_W];
  endfunction

  function automatic logic [HALF_W-1:0] half_of(input logic [ROW_W-1:0] row, input int slot, input logic epoch);
    return row[slot*ENTRY_W+KEY_W+(epoch ? HALF_W : 0)+:HALF_W];
  endfunction

  function automatic logic in_use(input logic [ROW_W-1:0] row, input int slot);
    return row[slot*ENTRY_W+KEY_W+HALF_W-1] || row[slot*ENTRY_W+ENTRY_W-1];
  endfunction

  function automatic logic [ENTRY_W-1:0] with_half(input logic [ENTRY_W-1:0] entry, input logic epoch,
                                                   input logic [HALF_W-1:0] half);
    logic [ENTRY_W-1:0] result;
    result = entry;
    if (epoch) begin
      result[KEY_W+HALF_W+:HALF_W] = half;
    end else begin
      result[KEY_W+:HALF_W] = half;
    end
    return result;
  endfunction

  // first set bit of a slot vector, from a rotating start
  function automatic logic [SLOT_W-1:0] pick_slot(input logic [ENTRIES-1:0] slots, input logic [SLOT_W-1:0] start);
    logic [SLOT_W-1:0] index;
    logic [SLOT_W-1:0] position;
    logic found;
    index = '0;
    found = 1'b0;
    for (int k = 0; k < ENTRIES; k++) begin
      position = SLOT_W'((int'(start) + k) % ENTRIES);
      if (!found && slots[position]) begin
        index = position;
        found = 1'b1;
      end
    end
    return index;
  endfunction

  state_e state_q;
  logic epoch_q;
  logic sync_q;
  logic delete_q;
  logic [KEY_W-1:0] key_q;
  logic [DATA_W-1:0] data_q;
  logic [WAYS-1:0][BUCKET_W-1:0] home_q;
  logic [WAYS-1:0][ROW_W-1:0] row_q;
  logic [KEY_W-1:0] hash_key_q;
  logic [WAIT_W-1:0] wait_q;
  logic [READS_W-1:0] reads_q;
  logic turn_way_q;
  logic [SLOT_W-1:0] turn_slot_q;
  bf_pkg::fail_reason_e reason_q;
  logic taken_q;
  logic [2:0] freed_q;
  logic uncorrectable_q;

  // walk path, position 0 lies in a home bucket of the new key
  logic [PATH-1:0] path_way_q;
  logic [PATH-1:0][BUCKET_W-1:0] path_bucket_q;
  logic [PATH-1:0][SLOT_W-1:0] path_slot_q;
  logic [PATH_W-1:0] path_last_q;
  logic [PATH_W-1:0] move_q;
  logic walk_way_q;
  logic [BUCKET_W-1:0] walk_bucket_q;

  // bank requests
  logic [WAYS-1:0] request_q;
  logic [WAYS-1:0] write_q;
  logic [WAYS-1:0][BUCKET_W-1:0] bucket_q;
  logic [WAYS-1:0] wait_done_q;
  logic [WAYS-1:0] wait_return_q;
  logic settled;
  logic hash_ready;
  logic read_failed;
  logic accept;

  assign settled = wait_done_q == '0 && wait_return_q == '0;
  assign hash_ready = wait_q == '0;
  assign read_failed = uncorrectable_q;
  assign op_ready = state_q == S_IDLE;
  assign accept = op_valid && op_ready;

  // home bucket check
  logic [WAYS-1:0][ENTRIES-1:0] match_c;
  logic [WAYS-1:0][ENTRIES-1:0] free_c;
  logic [COUNT_W-1:0] group_count_c;
  logic [WAYS-1:0][ENTRIES-1:0] match_q;
  logic [WAYS-1:0][ENTRIES-1:0] free_q;
  logic group_full_q;

  always_comb begin
    group_count_c = '0;
    for (int w = 0; w < WAYS; w++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        match_c[w][e] = in_use(row_q[w], e) && key_of(row_q[w], e) == key_q;
        free_c[w][e] = !in_use(row_q[w], e);
        if (in_use(row_q[w], e) && ((key_of(row_q[w], e) ^ key_q) & GROUP_MASK) == '0) begin
          group_count_c = group_count_c + 1'b1;
        end
      end
    end
  end

  // walk bucket check
  logic [ENTRIES-1:0] walk_free_c;
  logic [ENTRIES-1:0] walk_on_path_c;
  logic [ENTRIES-1:0] walk_free_q;
  logic [ENTRIES-1:0] walk_on_path_q;

  always_comb begin
    walk_on_path_c = '0;
    for (int i = 0; i < PATH; i++) begin
      if (PATH_W'(i) <= path_last_q && path_way_q[i] == walk_way_q && path_bucket_q[i] == walk_bucket_q) begin
        walk_on_path_c[path_slot_q[i]] = 1'b1;
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      walk_free_c[e] = !in_use(row_q[walk_way_q], e);
    end
  end

  // decisions
  logic match_way;
  logic [SLOT_W-1:0] match_slot;
  logic free_way;
  logic [SLOT_W-1:0] free_slot;
  logic [SLOT_W-1:0] victim_slot;
  logic [SLOT_W-1:0] walk_slot;
  logic [ENTRY_W-1:0] new_entry;

  assign match_way = match_q[0] == '0;
  assign match_slot = pick_slot(match_q[match_way], '0);
  assign free_way = free_q[0] == '0;
  assign free_slot = pick_slot(free_q[free_way], '0);
  assign victim_slot = turn_slot_q;
  assign walk_slot = (walk_free_q != '0) ? pick_slot(walk_free_q, '0) : pick_slot(~walk_on_path_q, turn_slot_q);

  always_comb begin
    new_entry = '0;
    new_entry[KEY_W-1:0] = key_q;
    new_entry = with_half(new_entry, epoch_q, {1'b1, data_q});
  end

  // move from path position move_q - 1 into move_q, or the new key into position 0
  logic move_dest_way;
  logic [SLOT_W-1:0] move_dest_slot;
  logic [PATH_W-1:0] move_source;
  logic [ENTRY_W-1:0] moved_entry;

  assign move_dest_way = path_way_q[move_q];
  assign move_dest_slot = path_slot_q[move_q];
  assign move_source = move_q - 1'b1;
  assign moved_entry = (move_q == '0) ? new_entry :
                       entry_of(row_q[path_way_q[move_source]], int'(path_slot_q[move_source]));

  // sync of one row: every entry's active half is copied to its shadow half
  logic [ROW_W-1:0] synced_row;
  logic [2:0] synced_freed;

  always_comb begin
    synced_row = row_q[walk_way_q];
    synced_freed = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      synced_row[e*ENTRY_W+:ENTRY_W] = with_half(entry_of(row_q[walk_way_q], e), epoch_q,
                                                 half_of(row_q[walk_way_q], e, !epoch_q));
      if (in_use(row_q[walk_way_q], e) && !in_use(synced_row, e)) begin
        synced_freed = synced_freed + 3'd1;
      end
    end
  end

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      sync_q <= 1'b0;
      delete_q <= 1'b0;
      wait_q <= '0;
      reads_q <= '0;
      turn_way_q <= 1'b0;
      turn_slot_q <= '0;
      reason_q <= bf_pkg::FAIL_NONE;
      taken_q <= 1'b0;
      freed_q <= '0;
      uncorrectable_q <= 1'b0;
      path_last_q <= '0;
      move_q <= '0;
      walk_way_q <= 1'b0;
      request_q <= '0;
      write_q <= '0;
      wait_done_q <= '0;
      wait_return_q <= '0;
    end else begin
      if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end

      // bank handshakes
      for (int w = 0; w < WAYS; w++) begin
        if (access_done[w]) begin
          request_q[w] <= 1'b0;
          wait_done_q[w] <= 1'b0;
        end
        if (return_valid[w] && wait_return_q[w]) begin
          wait_return_q[w] <= 1'b0;
          if (return_uncorrectable[w]) begin
            uncorrectable_q <= 1'b1;
          end
        end
      end

      case (state_q)
        S_IDLE: begin
          if (accept) begin
            sync_q <= op_kind != OP_SET && op_kind != OP_DELETE;
            delete_q <= op_kind == OP_DELETE;
            reason_q <= bf_pkg::FAIL_NONE;
            taken_q <= 1'b0;
            freed_q <= '0;
            uncorrectable_q <= 1'b0;
            reads_q <= READS_W'(WAYS);
            path_last_q <= '0;
            wait_q <= WAIT_W'(HASH_LATENCY);
            if (op_kind == OP_SET || op_kind == OP_DELETE) begin
              state_q <= S_HASH;
            end else begin
              walk_way_q <= op_way;
              request_q[op_way] <= 1'b1;
              write_q[op_way] <= 1'b0;
              wait_done_q[op_way] <= 1'b1;
              wait_return_q[op_way] <= 1'b1;
              state_q <= S_SYNC_READ;
            end
          end
        end

        S_HASH: begin
          if (hash_ready) begin
            request_q <= '1;
            write_q <= '0;
            wait_done_q <= '1;
            wait_return_q <= '1;
            state_q <= S_READ;
          end
        end

        S_READ: begin
          if (settled) begin
            state_q <= read_failed ? S_FINISH : S_CHECK;
            if (read_failed) begin
              reason_q <= bf_pkg::FAIL_UNCORRECTABLE;
            end
          end
        end

        S_CHECK: state_q <= S_DECIDE;

        S_DECIDE: begin
          turn_slot_q <= turn_slot_q + 1'b1;
          if (match_q != '0) begin
            // a delete that leaves both halves invalid frees the entry now, since no replay will
            freed_q <= 3'(delete_q && !half_of(row_q[match_way], int'(match_slot), !epoch_q)[HALF_W-1]);
            request_q[match_way] <= 1'b1;
            write_q[match_way] <= 1'b1;
            wait_done_q[match_way] <= 1'b1;
            state_q <= S_WRITE;
          end else if (delete_q) begin
            state_q <= S_FINISH;
          end else if (group_full_q) begin
            reason_q <= bf_pkg::FAIL_CUCKOO_GROUP;
            state_q <= S_FINISH;
          end else if (free_q != '0) begin
            taken_q <= 1'b1;
            request_q[free_way] <= 1'b1;
            write_q[free_way] <= 1'b1;
            wait_done_q[free_way] <= 1'b1;
            state_q <= S_WRITE;
          end else begin
            turn_way_q <= !turn_way_q;
            walk_way_q <= turn_way_q;
            wait_q <= WAIT_W'(HASH_LATENCY);
            state_q <= S_WALK_HASH;
          end
        end

        S_WALK_HASH: begin
          if (hash_ready) begin
            if (int'(reads_q) >= BOUND) begin
              reason_q <= bf_pkg::FAIL_CUCKOO;
              state_q <= S_FINISH;
            end else begin
              reads_q <= reads_q + 1'b1;
              walk_way_q <= !walk_way_q;
              request_q[!walk_way_q] <= 1'b1;
              write_q[!walk_way_q] <= 1'b0;
              wait_done_q[!walk_way_q] <= 1'b1;
              wait_return_q[!walk_way_q] <= 1'b1;
              state_q <= S_WALK_READ;
            end
          end
        end

        S_WALK_READ: begin
          if (settled) begin
            state_q <= read_failed ? S_FINISH : S_WALK_CHECK;
            if (read_failed) begin
              reason_q <= bf_pkg::FAIL_UNCORRECTABLE;
            end
          end
        end

        S_WALK_CHECK: state_q <= S_WALK_DECIDE;

        S_WALK_DECIDE: begin
          turn_slot_q <= turn_slot_q + 1'b1;
          if (walk_free_q != '0) begin
            path_last_q <= path_last_q + 1'b1;
            move_q <= path_last_q + 1'b1;
            state_q <= S_MOVE_ISSUE;
          end else if (walk_on_path_q == '1) begin
            reason_q <= bf_pkg::FAIL_CUCKOO;
            state_q <= S_FINISH;
          end else begin
            path_last_q <= path_last_q + 1'b1;
            wait_q <= WAIT_W'(HASH_LATENCY);
            state_q <= S_WALK_HASH;
          end
        end

        S_MOVE_ISSUE: begin
          request_q[move_dest_way] <= 1'b1;
          write_q[move_dest_way] <= 1'b0;
          wait_done_q[move_dest_way] <= 1'b1;
          wait_return_q[move_dest_way] <= 1'b1;
          if (move_q != '0) begin
            request_q[!move_dest_way] <= 1'b1;
            write_q[!move_dest_way] <= 1'b0;
            wait_done_q[!move_dest_way] <= 1'b1;
            wait_return_q[!move_dest_way] <= 1'b1;
          end
          state_q <= S_MOVE_READ;
        end

        S_MOVE_READ: begin
          if (settled) begin
            if (read_failed) begin
              reason_q <= bf_pkg::FAIL_UNCORRECTABLE;
              state_q <= S_FINISH;
            end else begin
              request_q[move_dest_way] <= 1'b1;
              write_q[move_dest_way] <= 1'b1;
              wait_done_q[move_dest_way] <= 1'b1;
              state_q <= S_WRITE;
            end
          end
        end

        S_WRITE: begin
          if (settled) begin
            if (move_q != '0) begin
              move_q <= move_q - 1'b1;
              state_q <= S_MOVE_ISSUE;
            end else begin
              taken_q <= taken_q || path_last_q != '0;
              state_q <= S_FINISH;
            end
          end
        end

        S_SYNC_READ: begin
          if (settled) begin
            if (read_failed) begin
              reason_q <= bf_pkg::FAIL_UNCORRECTABLE;
              state_q <= S_FINISH;
            end else begin
              freed_q <= synced_freed;
              request_q[walk_way_q] <= 1'b1;
              write_q[walk_way_q] <= 1'b1;
              wait_done_q[walk_way_q] <= 1'b1;
              state_q <= S_WRITE;
            end
          end
        end

        S_FINISH: state_q <= S_IDLE;

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // data path
  // The op keeps the shadow epoch it was accepted in, because the epoch input reaches every row
  // bit and must not be timed from the port. The epoch never flips while an op is open.
  always_ff @(posedge clk) begin
    if (accept) begin
      epoch_q <= shadow_epoch;
      key_q <= op_key;
      data_q <= op_data;
      hash_key_q <= op_key;
      bucket_q[op_way] <= op_bucket;
    end

    if (state_q == S_HASH && hash_ready) begin
      home_q <= hash_bucket;
      bucket_q <= hash_bucket;
    end

    for (int w = 0; w < WAYS; w++) begin
      if (return_valid[w] && wait_return_q[w]) begin
        row_q[w] <= return_row[w];
      end
    end

    if (state_q == S_CHECK) begin
      match_q <= match_c;
      free_q <= free_c;
      group_full_q <= GROUP_LIMIT > 0 && int'(group_count_c) >= GROUP_LIMIT;
    end

    // shadow half of a present key, or a new key into a free slot
    if (state_q == S_DECIDE) begin
      if (match_q != '0) begin
        row_q[match_way][int'(match_slot)*ENTRY_W+:ENTRY_W] <= with_half(
            entry_of(row_q[match_way], int'(match_slot)), epoch_q,
            {!delete_q, delete_q ? half_of(row_q[match_way], int'(match_slot), epoch_q)
                                       [DATA_W-1:0] : data_q});
      end else if (free_q != '0) begin
        row_q[free_way][int'(free_slot)*ENTRY_W+:ENTRY_W] <= new_entry;
      end else begin
        path_way_q[0] <= turn_way_q;
        path_bucket_q[0] <= home_q[turn_way_q];
        path_slot_q[0] <= victim_slot;
        hash_key_q <= key_of(row_q[turn_way_q], int'(victim_slot));
      end
    end

    if (state_q == S_WALK_HASH && hash_ready) begin
      walk_bucket_q <= hash_bucket[!walk_way_q];
      bucket_q[!walk_way_q] <= hash_bucket[!walk_way_q];
    end

    if (state_q == S_WALK_CHECK) begin
      walk_free_q <= walk_free_c;
      walk_on_path_q <= walk_on_path_c;
    end

    if (state_q == S_WALK_DECIDE) begin
      path_way_q[path_last_q+1'b1] <= walk_way_q;
      path_bucket_q[path_last_q+1'b1] <= walk_bucket_q;
      path_slot_q[path_last_q+1'b1] <= walk_slot;
      hash_key_q <= key_of(row_q[walk_way_q], int'(walk_slot));
    end

    if (state_q == S_MOVE_ISSUE) begin
      bucket_q[move_dest_way] <= path_bucket_q[move_q];
      if (move_q != '0) begin
        bucket_q[!move_dest_way] <= path_bucket_q[move_source];
      end
    end

    if (state_q == S_MOVE_READ && settled) begin
      row_q[move_dest_way][int'(move_dest_slot)*ENTRY_W+:ENTRY_W] <= moved_entry;
    end

    if (state_q == S_SYNC_READ && settled) begin
      row_q[walk_way_q] <= synced_row;
    end
  end

  // ports
  assign hash_key = hash_key_q;
  assign access_valid = request_q;
  assign access_write = write_q;
  assign access_bucket = bucket_q;
  assign access_row = row_q;

  assign touch_valid = !sync_q && (access_done & request_q & write_q) != '0;
  assign touch_way = (access_done[1] && request_q[1] && write_q[1]);
  assign touch_bucket = bucket_q[touch_way];

  assign done = state_q == S_FINISH;
  assign done_reason = reason_q;
  assign done_taken = taken_q && reason_q == bf_pkg::FAIL_NONE;
  assign done_freed = freed_q;
  assign idle = state_q == S_IDLE;

endmodule
