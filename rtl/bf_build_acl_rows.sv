module bf_build_acl_rows
  import bf_pkg::*;
  import bf_acl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic shadow_epoch,

    // rule ops from the record side
    input  logic                   op_valid,
    output logic                   op_ready,
    input  logic                   op_delete,
    input  logic [ACL_TUPLE_W-1:0] op_tuple,
    input  acl_key_t               op_key,
    input  logic [ACL_PRIORITY_W+$bits(acl_action_t)-1:0] op_data,
    output logic                   op_done,
    output fail_reason_e           op_reason,

    // replay of the touched rows
    input  logic replay_start,
    output logic replay_busy,

    // entries in use per tuple
    output logic [ACL_TUPLES-1:0][ACL_ENTRY_COUNT_W-1:0] entries,

    // bucket rows
    output acl_access_t [ACL_WAYS-1:0] build_acl_access,
    input  logic        [ACL_WAYS-1:0] acl_build_access_done,
    input  acl_return_t [ACL_WAYS-1:0] acl_build_return
);

  localparam int RULE_KEY_W = $bits(acl_key_t);
  localparam int RULE_DATA_W = $bits(acl_half_t) - 1;
  localparam int RULE_ROW_W = ACL_SLOTS * $bits(acl_entry_t);
  localparam int BANKS = ACL_TUPLES * ACL_WAYS;
  localparam int BANK_W = $clog2(BANKS);
  localparam int BOUND = 32;
  localparam logic [1:0] OP_SET = 2'd0;
  localparam logic [1:0] OP_DELETE = 2'd1;
  localparam logic [1:0] OP_SYNC = 2'd2;

  typedef enum logic [2:0] {
    R_IDLE,
    R_SCAN,
    R_LOAD,
    R_ISSUE,
    R_WAIT
  } replay_state_e;

  function automatic logic [2:0] in_use_count(input acl_entry_t [ACL_SLOTS-1:0] row);
    logic [2:0] count;
    count = '0;
    for (int e = 0; e < ACL_SLOTS; e++) begin
      if (row[e].half[0].valid || row[e].half[1].valid) begin
        count = count + 3'd1;
      end
    end
    return count;
  endfunction

  // replay scan over the touched-row map
  replay_state_e replay_q;
  logic [BANK_W-1:0] bank_q;
  logic [ACL_BUCKET_W-1:0] bucket_q;
  logic [BANKS-1:0] bank_touched_q;
  logic scan_loaded_q;
  logic [ACL_BUCKETS-1:0] scan_word_q;
  logic [2**ACL_BUCKET_W-1:0] scan_row;
  logic scan_touched;
  logic scan_next_bank;
  logic last_bucket;
  logic last_bank;

  assign last_bucket = bucket_q == ACL_BUCKET_W'(ACL_BUCKETS - 1);

  // scanned bank's word, padded with zeros to the range of the bucket index
  assign scan_row = (2**ACL_BUCKET_W)'(scan_word_q);
  assign scan_touched = scan_row[bucket_q];
  assign last_bank = bank_q == BANK_W'(BANKS - 1);
  assign replay_busy = replay_q != R_IDLE;

  // installer op: rule ops from the record side, sync ops from the replay
  logic installer_valid;
  logic installer_ready;
  logic [1:0] installer_kind;
  logic [ACL_TUPLE_W-1:0] tuple_q;
  logic installer_done;
  fail_reason_e installer_reason;
  /* verilator lint_off UNUSEDSIGNAL */
  logic installer_taken;
  logic [2:0] installer_freed;
  logic installer_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic touch_valid;
  logic touch_way;
  logic [ACL_BUCKET_W-1:0] touch_bucket;
  acl_key_t hash_key;
  logic [ACL_WAYS-1:0][ACL_BUCKET_W-1:0] hash_bucket;
  logic [ACL_WAYS-1:0] access_valid;
  logic [ACL_WAYS-1:0] access_write;
  logic [ACL_WAYS-1:0][ACL_BUCKET_W-1:0] access_bucket;
  logic [ACL_WAYS-1:0][RULE_ROW_W-1:0] access_row;
  logic [ACL_WAYS-1:0] return_valid;
  logic [ACL_WAYS-1:0][RULE_ROW_W-1:0] return_row;
  logic [ACL_WAYS-1:0] return_uncorrectable;

  assign installer_valid = replay_q == R_ISSUE || (replay_q == R_IDLE && op_valid);
  assign installer_kind = (replay_q != R_IDLE) ? OP_SYNC : (op_delete ? OP_DELETE : OP_SET);
  assign op_ready = replay_q == R_IDLE && installer_ready;

  always_ff @(posedge clk) begin
    if (installer_valid && installer_ready) begin
      tuple_q <= (replay_q != R_IDLE) ? ACL_TUPLE_W'(bank_q >> 1) : op_tuple;
    end
  end

  bf_build_cuckoo #(
      .KEY_W(RULE_KEY_W),
      .DATA_W(RULE_DATA_W),
      .WAYS(ACL_WAYS),
      .BUCKETS(ACL_BUCKETS),
      .ENTRIES(ACL_SLOTS),
      .BOUND(BOUND),
      .HASH_LATENCY(2)
  ) u_installer (
      .clk(clk),
      .rst_n(rst_n),
      .shadow_epoch(shadow_epoch),
      .op_valid(installer_valid),
      .op_ready(installer_ready),
      .op_kind(installer_kind),
      .op_key(op_key),
      .op_data(op_data),
      .op_way(bank_q[0]),
      .op_bucket(bucket_q),
      .done(installer_done),
      .done_reason(installer_reason),
      .done_taken(installer_taken),
      .done_freed(installer_freed),
      .idle(installer_idle),
      .touch_valid(touch_valid),
      .touch_way(touch_way),
      .touch_bucket(touch_bucket),
      .hash_key(hash_key),
      .hash_bucket(hash_bucket),
      .access_valid(access_valid),
      .access_write(access_write),
      .access_bucket(access_bucket),
      .access_row(access_row),
      .access_done(acl_build_access_done),
      .return_valid(return_valid),
      .return_row(return_row),
      .return_uncorrectable(return_uncorrectable)
  );

  assign op_done = installer_done && replay_q == R_IDLE;
  assign op_reason = installer_reason;

  // buckets of the installer's key, the same hash as the lookups take, two cycles late
  logic [ACL_WAYS-1:0][ACL_HASH_W-1:0] hash_q;

  always_ff @(posedge clk) begin
    hash_q[0] <= crc(hash_input(hash_key), 1'b0);
    hash_q[1] <= crc(hash_input(hash_key), 1'b1);
    for (int w = 0; w < ACL_WAYS; w++) begin
      hash_bucket[w] <= bucket_index(hash_q[w]);
    end
  end

  // bank ports of the installer's tuple
  always_comb begin
    for (int w = 0; w < ACL_WAYS; w++) begin
      build_acl_access[w].valid = access_valid[w];
      build_acl_access[w].write = access_write[w];
      build_acl_access[w].tuple = tuple_q;
      build_acl_access[w].bucket = access_bucket[w];
      build_acl_access[w].row = '0;
      build_acl_access[w].row.entry = access_row[w];
      return_valid[w] = acl_build_return[w].valid;
      return_row[w] = acl_build_return[w].row.entry;
      return_uncorrectable[w] = acl_build_return[w].uncorrectable;
    end
  end

  // entries in use, from the change each row write makes to the row the op last read in that way
  logic [ACL_WAYS-1:0][2:0] read_in_use_q;
  logic [ACL_TUPLES-1:0][ACL_ENTRY_COUNT_W-1:0] entries_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_in_use_q <= '0;
      entries_q <= '0;
    end else begin
      logic [ACL_ENTRY_COUNT_W-1:0] count;
      count = entries_q[tuple_q];
      for (int w = 0; w < ACL_WAYS; w++) begin
        if (return_valid[w]) begin
          read_in_use_q[w] <= in_use_count(return_row[w]);
        end
        if (acl_build_access_done[w] && access_write[w]) begin
          count = count + ACL_ENTRY_COUNT_W'(in_use_count(access_row[w])) - ACL_ENTRY_COUNT_W'(read_in_use_q[w]);
        end
      end
      entries_q[tuple_q] <= count;
    end
  end

  assign entries = entries_q;

  // touched-row words, a word of bucket bits per bank in a RAM
  // A bank's word counts as zero while its bank_touched_q bit is clear, so clearing that bit at
  // the end of the bank's scan clears the word, and the RAM needs no reset sweep. A touch is
  // written by a read and a write of its bank's word. Touches come from slot accesses, at most
  // one in a frame, so the two cycles always end before the next touch.
  typedef enum logic [1:0] {
    T_IDLE,
    T_READ,
    T_WRITE
  } touch_state_e;

  touch_state_e touch_q;
  logic [BANK_W-1:0] touch_bank_q;
  logic [ACL_BUCKET_W-1:0] touch_bucket_q;
  logic [ACL_BUCKETS-1:0] touch_word;
  logic scan_read;
  logic rows_enable;
  logic rows_write;
  logic [BANK_W-1:0] rows_addr;
  logic [ACL_BUCKETS-1:0] rows_rdata;

  assign scan_read = replay_q == R_SCAN && bank_touched_q[bank_q] && !scan_loaded_q;
  assign touch_word = (bank_touched_q[touch_bank_q] ? rows_rdata : '0) |
                      ACL_BUCKETS'(ACL_BUCKETS'(1) << touch_bucket_q);
  assign rows_enable = touch_q != T_IDLE || scan_read;
  assign rows_write = touch_q == T_WRITE;
  assign rows_addr = (touch_q != T_IDLE) ? touch_bank_q : bank_q;

  bf_ram_sp #(
      .WIDTH(ACL_BUCKETS),
      .DEPTH(BANKS)
  ) u_rows (
      .clk(clk),
      .enable(rows_enable),
      .write(rows_write),
      .addr(rows_addr),
      .wdata(touch_word),
      .rdata(rows_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touch_q <= T_IDLE;
    end else begin
      case (touch_q)
        T_IDLE: if (touch_valid) touch_q <= T_READ;
        T_READ: touch_q <= T_WRITE;
        T_WRITE: touch_q <= T_IDLE;
        default: touch_q <= T_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (touch_valid) begin
      touch_bank_q <= {tuple_q, touch_way};
      touch_bucket_q <= touch_bucket;
    end
  end

  // the replay that syncs each touched row once
  assign scan_next_bank = !bank_touched_q[bank_q] || scan_loaded_q && last_bucket && !scan_touched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q <= R_IDLE;
      bank_q <= '0;
      bucket_q <= '0;
      bank_touched_q <= '0;
      scan_loaded_q <= 1'b0;
    end else begin
      if (touch_q == T_WRITE) begin
        bank_touched_q[touch_bank_q] <= 1'b1;
      end
      case (replay_q)
        R_IDLE: begin
          if (replay_start) begin
            replay_q <= R_SCAN;
            bank_q <= '0;
            bucket_q <= '0;
            scan_loaded_q <= 1'b0;
          end
        end
        R_SCAN: begin
          if (scan_next_bank) begin
            bank_touched_q[bank_q] <= 1'b0;
            scan_loaded_q <= 1'b0;
            bucket_q <= '0;
            bank_q <= bank_q + 1'b1;
            if (last_bank) begin
              replay_q <= R_IDLE;
            end
          end else if (!scan_loaded_q) begin
            replay_q <= R_LOAD;
          end else if (scan_touched) begin
            replay_q <= R_ISSUE;
          end else begin
            bucket_q <= bucket_q + 1'b1;
          end
        end
        R_LOAD: begin
          scan_loaded_q <= 1'b1;
          replay_q <= R_SCAN;
        end
        R_ISSUE: begin
          if (installer_ready) begin
            replay_q <= R_WAIT;
          end
        end
        R_WAIT: begin
          // a sync that meets a double-bit error leaves its row as it is, and the error is counted
          if (installer_done) begin
            replay_q <= R_SCAN;
          end
        end
        default: replay_q <= R_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (replay_q == R_LOAD) begin
      scan_word_q <= rows_rdata;
    end
    if (replay_q == R_WAIT && installer_done) begin
      scan_word_q[bucket_q] <= 1'b0;
    end
  end

endmodule
