`timescale 1ns / 1ps

module tb_build;
  import bf_pkg::*;

  localparam int ROOT_N = 1 << (VRF_IDX_W + 1);
  localparam int WATCHDOG = 600000;
  localparam int LOG_DEPTH = REDUCED ? 512 : 2048;
  localparam int HOST_LOG_DEPTH = REDUCED ? 256 : 2048;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog");
      $finish;
    end
  end

  // dut ports
  logic csr_build_word_valid;
  logic [31:0] csr_build_word;
  logic build_csr_word_pop;
  probe_t build_key_probe;
  logic key_build_probe_taken;
  probe_return_t [LEVELS-1:0] tree_build_probe_return;
  node_write_t [LEVELS-1:0] build_mem_write;
  logic [LEVELS-1:0] mem_build_write_done;
  logic build_mem_batch_begin;
  logic build_mem_retire;
  logic build_mem_retire_commit;
  logic build_mem_retire_epoch;
  logic mem_build_retire_done;
  logic mem_build_log_overflow;
  nh_access_t build_nh_access;
  logic nh_build_access_done;
  nh_return_t nh_build_return;
  range_write_t build_key_range_write;
  logic [4:0] build_key_overlap_index;
  acl_reg_write_t build_acl_reg_write;
  logic [ACL_TUPLES-1:0][ACL_ENTRY_COUNT_W-1:0] build_csr_acl_entries;
  acl_access_t [ACL_WAYS-1:0] build_acl_access;
  logic tpc_build_epoch;
  logic build_tpc_prepared;
  logic build_tpc_failed;
  logic [BATCH_W-1:0] build_tpc_batch;
  logic tpc_build_decide;
  logic tpc_build_commit;
  logic build_tpc_idle;
  batch_state_e build_tpc_state;
  fail_reason_e build_tpc_reason;
  batch_state_e build_csr_batch_state;
  fail_reason_e build_csr_fail_reason;
  logic [BATCH_W-1:0] build_csr_batch;
  logic [31:0] build_csr_records;
  logic [31:0] build_csr_cycles;
  logic build_csr_prepared_event;
  logic build_csr_failed_event;
  logic build_engine_op_valid;
  route_op_t build_engine_op;
  logic build_engine_op_high;
  logic engine_build_op_ready;
  logic engine_build_op_done;
  fail_reason_e engine_build_op_fail;
  logic build_engine_batch_begin;
  logic build_engine_shadow_epoch;
  logic engine_build_idle;
  probe_t engine_build_probe;
  logic build_engine_probe_taken;
  node_write_t [LEVELS-1:0] engine_build_write;
  logic [LEVELS-1:0] build_engine_write_done;
  logic engine_build_root_touched;
  logic [VRF_W-1:0] engine_build_root_touched_vrf;
  logic engine_build_root_touched_family;
  host_a_access_t build_host_a_access;
  host_a_return_t host_build_a_return;
  host_b_access_t build_host_b_access;
  host_b_return_t host_build_b_return;
  logic [15:0] build_csr_host_count_a;
  logic [15:0] build_csr_host_count_b;

  bf_build u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .csr_build_word_valid(csr_build_word_valid),
    .csr_build_word(csr_build_word),
    .build_csr_word_pop(build_csr_word_pop),
    .build_key_probe(build_key_probe),
    .key_build_probe_taken(key_build_probe_taken),
    .tree_build_probe_return(tree_build_probe_return),
    .build_mem_write(build_mem_write),
    .mem_build_write_done(mem_build_write_done),
    .build_mem_batch_begin(build_mem_batch_begin),
    .build_mem_retire(build_mem_retire),
    .build_mem_retire_commit(build_mem_retire_commit),
    .build_mem_retire_epoch(build_mem_retire_epoch),
    .mem_build_retire_done(mem_build_retire_done),
    .mem_build_log_overflow(mem_build_log_overflow),
    .build_nh_access(build_nh_access),
    .nh_build_access_done(nh_build_access_done),
    .nh_build_return(nh_build_return),
    .build_key_range_write(build_key_range_write),
    .build_key_overlap_index(build_key_overlap_index),
    .key_build_overlap_src('0),
    .key_build_overlap_dst('0),
    .build_acl_reg_write(build_acl_reg_write),
    .acl_build_tuples('0),
    .build_csr_acl_entries(build_csr_acl_entries),
    .build_acl_access(build_acl_access),
    .acl_build_access_done('0),
    .acl_build_return('0),
    .build_host_a_access(build_host_a_access),
    .host_build_a_return(host_build_a_return),
    .build_host_b_access(build_host_b_access),
    .host_build_b_return(host_build_b_return),
    .build_csr_host_count_a(build_csr_host_count_a),
    .build_csr_host_count_b(build_csr_host_count_b),
    .tpc_build_epoch(tpc_build_epoch),
    .build_tpc_prepared(build_tpc_prepared),
    .build_tpc_failed(build_tpc_failed),
    .build_tpc_batch(build_tpc_batch),
    .tpc_build_decide(tpc_build_decide),
    .tpc_build_commit(tpc_build_commit),
    .build_tpc_idle(build_tpc_idle),
    .build_tpc_state(build_tpc_state),
    .build_tpc_reason(build_tpc_reason),
    .build_csr_batch_state(build_csr_batch_state),
    .build_csr_fail_reason(build_csr_fail_reason),
    .build_csr_batch(build_csr_batch),
    .build_csr_records(build_csr_records),
    .build_csr_cycles(build_csr_cycles),
    .build_csr_prepared_event(build_csr_prepared_event),
    .build_csr_failed_event(build_csr_failed_event),
    .build_engine_op_valid(build_engine_op_valid),
    .build_engine_op(build_engine_op),
    .build_engine_op_high(build_engine_op_high),
    .engine_build_op_ready(engine_build_op_ready),
    .engine_build_op_done(engine_build_op_done),
    .engine_build_op_fail(engine_build_op_fail),
    .build_engine_batch_begin(build_engine_batch_begin),
    .build_engine_shadow_epoch(build_engine_shadow_epoch),
    .engine_build_idle(engine_build_idle),
    .engine_build_probe(engine_build_probe),
    .build_engine_probe_taken(build_engine_probe_taken),
    .engine_build_write(engine_build_write),
    .build_engine_write_done(build_engine_write_done),
    .engine_build_root_touched(engine_build_root_touched),
    .engine_build_root_touched_vrf(engine_build_root_touched_vrf),
    .engine_build_root_touched_family(engine_build_root_touched_family)
  );

  int errors = 0;

  function automatic void fail_check(input string what);
    errors++;
    $error("%0d: %s", cycle, what);
  endfunction

  function automatic node_t random_node();
    logic [NODE_DATA_W-1:0] bits;
    for (int i = 0; i < NODE_DATA_W / 32; i++) begin
      bits[32*i+:32] = $urandom;
    end
    return node_t'(bits);
  endfunction

  // slot schedule
  logic [3:0] frame_q;
  logic slot_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else begin
      frame_q <= frame_q + 4'd1;
    end
  end

  assign slot_next = frame_q == 4'd14;

  // change queue, first-word fall-through
  logic [31:0] queue_words[$];
  bit queue_stall;
  bit queue_steady = 1'b1;
  int pops_total = 0;

  always @(posedge clk) begin
    if (rst_n && build_csr_word_pop) begin
      if (!csr_build_word_valid || queue_words.size() == 0) begin
        fail_check("pop without a word");
      end else begin
        void'(queue_words.pop_front());
        pops_total++;
      end
    end
    csr_build_word_valid <= queue_words.size() > 0 && !queue_stall && (queue_steady || $urandom % 8 != 0);
    csr_build_word <= (queue_words.size() > 0) ? queue_words[0] : $urandom;
  end

  // probe path and node banks
  node_t root_mem[2][ROOT_N];
  logic [2:0] return_valid_q;
  logic [2:0] return_epoch_q;
  int return_index_q[3];
  int engine_writes_issued = 0;
  int engine_writes_landed = 0;
  int replay_probes = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_build_probe_taken <= 1'b0;
      mem_build_write_done <= '0;
      return_valid_q <= '0;
    end else begin
      // take and write in the slot, a probe blocks the root bank write
      key_build_probe_taken <= slot_next && build_key_probe.valid && !key_build_probe_taken;
      for (int l = 0; l < LEVELS; l++) begin
        mem_build_write_done[l] <= slot_next && build_mem_write[l].valid && !mem_build_write_done[l] &&
                                   !(l == 0 && build_key_probe.valid) && ($urandom % 4 != 0);
      end

      return_valid_q <= {return_valid_q[1:0], 1'b0};
      return_epoch_q <= {return_epoch_q[1:0], 1'b0};
      return_index_q[2] <= return_index_q[1];
      return_index_q[1] <= return_index_q[0];
      if (key_build_probe_taken && build_key_probe.valid) begin
        return_valid_q[0] <= 1'b1;
        return_epoch_q[0] <= build_key_probe.epoch;
        return_index_q[0] <= {build_key_probe.vrf[VRF_IDX_W-1:0], build_key_probe.family};
        if (!engine_build_probe.valid) begin
          replay_probes++;
          if (build_key_probe.epoch != tpc_build_epoch || build_key_probe.key != '0) begin
            fail_check("replay probe not on the active epoch with key 0");
          end
        end
      end

      for (int l = 0; l < LEVELS; l++) begin
        if (mem_build_write_done[l] && build_mem_write[l].valid) begin
          if (l == 0) begin
            root_mem[build_mem_write[l].addr[VRF_IDX_W+1]][build_mem_write[l].addr[VRF_IDX_W:0]] <=
                build_mem_write[l].word;
            if (build_mem_write[l].addr[VRF_IDX_W+1] == tpc_build_epoch) begin
              fail_check("root write into the active epoch");
            end
          end
          if (engine_build_write[l].valid) begin
            engine_writes_landed++;
            if (build_mem_write[l] != engine_build_write[l]) begin
              fail_check("engine write changed on its way to the bank");
            end
          end
        end
      end
    end
  end

  always_comb begin
    tree_build_probe_return = '0;
    tree_build_probe_return[0].valid = return_valid_q[2];
    tree_build_probe_return[0].addr = PTR_W'({return_epoch_q[2], return_index_q[2][VRF_IDX_W:0]});
    tree_build_probe_return[0].word = root_mem[return_epoch_q[2]][return_index_q[2]];
  end

  // retirement
  int retire_count = 0;
  int retire_timer = 0;
  bit retire_commit_seen;
  bit retire_epoch_seen;
  int batch_begin_mem = 0;
  int batch_begin_engine = 0;
  int mem_overflow_at = -1;
  int engine_accepted = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_build_retire_done <= 1'b0;
      mem_build_log_overflow <= 1'b0;
      retire_timer <= 0;
    end else begin
      mem_build_retire_done <= 1'b0;
      if (build_mem_retire) begin
        retire_count++;
        retire_commit_seen = build_mem_retire_commit;
        retire_epoch_seen = build_mem_retire_epoch;
        if (!engine_build_idle) begin
          fail_check("retire while the engine is busy");
        end
        retire_timer <= 3 + $urandom % 30;
      end else if (retire_timer == 1) begin
        mem_build_retire_done <= 1'b1;
        retire_timer <= 0;
      end else if (retire_timer > 0) begin
        retire_timer <= retire_timer - 1;
      end
      if (build_mem_batch_begin) begin
        batch_begin_mem++;
        mem_build_log_overflow <= 1'b0;
      end else if (mem_overflow_at >= 0 && engine_accepted >= mem_overflow_at) begin
        mem_build_log_overflow <= 1'b1;
      end
      if (build_engine_batch_begin) begin
        batch_begin_engine++;
      end
    end
  end

  // host rows: taken in the slot, read rows back two cycles later, buckets two cycles after the key
  localparam int HOST_HALF_W = HOST_DATA_W + 1;
  localparam int HOST_ENTRY_A_W = HOST_A_KEY_W + 2 * HOST_HALF_W;
  localparam int HOST_ENTRY_B_W = HOST_B_KEY_W + 2 * HOST_HALF_W;

  logic [HOST_A_ROW_W-1:0] host_rows_a[2][HOST_A_BUCKETS];
  logic [HOST_B_ROW_W-1:0] host_rows_b[2][HOST_B_BUCKETS];
  logic [1:0] host_done_a_q;
  logic [1:0] host_done_b_q;
  logic [1:0][1:0] host_return_a_q;
  logic [1:0][1:0] host_return_b_q;
  logic [1:0][HOST_A_ROW_W-1:0] host_row_a_q;
  logic [1:0][HOST_B_ROW_W-1:0] host_row_b_q;
  logic [1:0][1:0][HOST_A_BUCKET_W-1:0] host_hash_a_q;
  logic [1:0][1:0][HOST_B_BUCKET_W-1:0] host_hash_b_q;

  initial begin
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < HOST_A_BUCKETS; b++) host_rows_a[w][b] = '0;
      for (int b = 0; b < HOST_B_BUCKETS; b++) host_rows_b[w][b] = '0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_done_a_q <= '0;
      host_done_b_q <= '0;
      host_return_a_q <= '0;
      host_return_b_q <= '0;
    end else begin
      for (int w = 0; w < 2; w++) begin
        host_done_a_q[w] <= slot_next && build_host_a_access.valid[w] && !host_done_a_q[w];
        host_done_b_q[w] <= slot_next && build_host_b_access.valid[w] && !host_done_b_q[w];
        host_return_a_q[w] <= {host_return_a_q[w][0], host_done_a_q[w] && !build_host_a_access.write[w]};
        host_return_b_q[w] <= {host_return_b_q[w][0], host_done_b_q[w] && !build_host_b_access.write[w]};
        if (host_done_a_q[w]) begin
          if (build_host_a_access.write[w]) host_rows_a[w][build_host_a_access.bucket[w]] <= build_host_a_access.row[w];
          else host_row_a_q[w] <= host_rows_a[w][build_host_a_access.bucket[w]];
        end
        if (host_done_b_q[w]) begin
          if (build_host_b_access.write[w]) host_rows_b[w][build_host_b_access.bucket[w]] <= build_host_b_access.row[w];
          else host_row_b_q[w] <= host_rows_b[w][build_host_b_access.bucket[w]];
        end
        host_hash_a_q[w] <= {host_hash_a_q[w][0], HOST_A_BUCKET_W'(host_bucket(HOST_KEY_MAX_W'(build_host_a_access.hash_key),
                                                                                 HOST_A_SEED, w, HOST_A_BUCKETS))};
        host_hash_b_q[w] <= {host_hash_b_q[w][0], HOST_B_BUCKET_W'(host_bucket(
            HOST_KEY_MAX_W'(build_host_b_access.hash_key & {{VRF_IDX_W{1'b1}}, {64{1'b1}}, {(64 + PLEN_W){1'b0}}}),
            HOST_B_SEED, w, HOST_B_BUCKETS))};
      end
    end
  end

  always_comb begin
    host_build_a_return = '0;
    host_build_b_return = '0;
    for (int w = 0; w < 2; w++) begin
      host_build_a_return.done[w] = host_done_a_q[w];
      host_build_a_return.return_valid[w] = host_return_a_q[w][1];
      host_build_a_return.row[w] = host_row_a_q[w];
      host_build_a_return.hash_bucket[w] = host_hash_a_q[w][1];
      host_build_b_return.done[w] = host_done_b_q[w];
      host_build_b_return.return_valid[w] = host_return_b_q[w][1];
      host_build_b_return.row[w] = host_row_b_q[w];
      host_build_b_return.hash_bucket[w] = host_hash_b_q[w][1];
    end
  end

  // host rows written by the batch and synced by the replay, by table, way and bucket
  bit host_written_a[2][HOST_A_BUCKETS];
  bit host_written_b[2][HOST_B_BUCKETS];
  bit host_synced_a[2][HOST_A_BUCKETS];
  bit host_synced_b[2][HOST_B_BUCKETS];
  int host_writes_a = 0;
  int host_writes_b = 0;
  bit host_replay_window = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (build_mem_batch_begin) begin
        host_replay_window = 1'b0;
        host_writes_a = 0;
        host_writes_b = 0;
        for (int w = 0; w < 2; w++) begin
          for (int b = 0; b < HOST_A_BUCKETS; b++) host_written_a[w][b] = 1'b0;
          for (int b = 0; b < HOST_A_BUCKETS; b++) host_synced_a[w][b] = 1'b0;
          for (int b = 0; b < HOST_B_BUCKETS; b++) host_written_b[w][b] = 1'b0;
          for (int b = 0; b < HOST_B_BUCKETS; b++) host_synced_b[w][b] = 1'b0;
        end
      end
      if (build_mem_retire) host_replay_window = 1'b1;

      for (int w = 0; w < 2; w++) begin
        if (host_done_a_q[w] && build_host_a_access.write[w]) begin
          if (host_replay_window) begin
            host_synced_a[w][build_host_a_access.bucket[w]] = 1'b1;
          end else begin
            host_written_a[w][build_host_a_access.bucket[w]] = 1'b1;
            host_writes_a++;
          end
        end
        if (host_done_b_q[w] && build_host_b_access.write[w]) begin
          if (host_replay_window) begin
            host_synced_b[w][build_host_b_access.bucket[w]] = 1'b1;
          end else begin
            host_written_b[w][build_host_b_access.bucket[w]] = 1'b1;
            host_writes_b++;
          end
        end
      end
    end
  end

  // host model: {valid, ecmp, index} of every key by {table, key}
  typedef struct {
    bit table_b;
    logic [HOST_KEY_MAX_W-1:0] key;
    bit remove;
    logic [HOST_DATA_W-1:0] data;
  } host_change_t;

  logic [HOST_DATA_W-1:0] host_active[logic [HOST_KEY_MAX_W:0]];

  // every entry in use with its half in one epoch
  task automatic host_scan(input logic epoch, output logic [HOST_DATA_W-1:0] found[logic [HOST_KEY_MAX_W:0]],
                           output int duplicates);
    duplicates = 0;
    found.delete();
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < HOST_A_BUCKETS; b++) begin
        for (int e = 0; e < HOST_ENTRIES; e++) begin
          logic [HOST_ENTRY_A_W-1:0] entry;
          logic [HOST_HALF_W-1:0] half;
          entry = host_rows_a[w][b][e*HOST_ENTRY_A_W+:HOST_ENTRY_A_W];
          half = entry[HOST_A_KEY_W+int'(epoch)*HOST_HALF_W+:HOST_HALF_W];
          if (half[HOST_HALF_W-1]) begin
            if (found.exists({1'b0, HOST_KEY_MAX_W'(entry[HOST_A_KEY_W-1:0])})) duplicates++;
            found[{1'b0, HOST_KEY_MAX_W'(entry[HOST_A_KEY_W-1:0])}] = half[HOST_DATA_W-1:0];
          end
        end
      end
      for (int b = 0; b < HOST_B_BUCKETS; b++) begin
        for (int e = 0; e < HOST_ENTRIES; e++) begin
          logic [HOST_ENTRY_B_W-1:0] entry;
          logic [HOST_HALF_W-1:0] half;
          entry = host_rows_b[w][b][e*HOST_ENTRY_B_W+:HOST_ENTRY_B_W];
          half = entry[HOST_B_KEY_W+int'(epoch)*HOST_HALF_W+:HOST_HALF_W];
          if (half[HOST_HALF_W-1]) begin
            if (found.exists({1'b1, HOST_KEY_MAX_W'(entry[HOST_B_KEY_W-1:0])})) duplicates++;
            found[{1'b1, HOST_KEY_MAX_W'(entry[HOST_B_KEY_W-1:0])}] = half[HOST_DATA_W-1:0];
          end
        end
      end
    end
  endtask

  task automatic host_check(input string name, input logic epoch,
                            input logic [HOST_DATA_W-1:0] want[logic [HOST_KEY_MAX_W:0]]);
    logic [HOST_DATA_W-1:0] found[logic [HOST_KEY_MAX_W:0]];
    int duplicates;
    int bad;
    host_scan(epoch, found, duplicates);
    bad = duplicates;
    foreach (want[k]) if (!found.exists(k) || found[k] != want[k]) bad++;
    foreach (found[k]) if (!want.exists(k)) bad++;
    if (bad != 0) fail_check($sformatf("%s: %0d host entries differ in epoch %0d", name, bad, epoch));
  endtask

  // after a replay every entry of every row holds the same half in both epochs
  task automatic host_rows_check(input string name);
    int bad;
    bad = 0;
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < HOST_A_BUCKETS; b++) begin
        for (int e = 0; e < HOST_ENTRIES; e++) begin
          logic [HOST_ENTRY_A_W-1:0] entry;
          entry = host_rows_a[w][b][e*HOST_ENTRY_A_W+:HOST_ENTRY_A_W];
          if (entry[HOST_A_KEY_W+:HOST_HALF_W] !== entry[HOST_A_KEY_W+HOST_HALF_W+:HOST_HALF_W]) bad++;
        end
      end
      for (int b = 0; b < HOST_B_BUCKETS; b++) begin
        for (int e = 0; e < HOST_ENTRIES; e++) begin
          logic [HOST_ENTRY_B_W-1:0] entry;
          entry = host_rows_b[w][b][e*HOST_ENTRY_B_W+:HOST_ENTRY_B_W];
          if (entry[HOST_B_KEY_W+:HOST_HALF_W] !== entry[HOST_B_KEY_W+HOST_HALF_W+:HOST_HALF_W]) bad++;
        end
      end
    end
    if (bad != 0) fail_check($sformatf("%s: %0d host entries with different halves after the replay", name, bad));
  endtask

  // The replay syncs every row the batch wrote, and only those while the table's log held them all.
  // A log that lost a row turns the replay into a sync of every row of both ways.
  task automatic host_replay_check(input string name);
    int missed_a;
    int missed_b;
    int extra_a;
    int extra_b;
    missed_a = 0;
    missed_b = 0;
    extra_a = 0;
    extra_b = 0;
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < HOST_A_BUCKETS; b++) begin
        if ((host_written_a[w][b] || host_writes_a > HOST_LOG_DEPTH) && !host_synced_a[w][b]) missed_a++;
        if (host_synced_a[w][b] && !host_written_a[w][b] && host_writes_a <= HOST_LOG_DEPTH) extra_a++;
      end
      for (int b = 0; b < HOST_B_BUCKETS; b++) begin
        if ((host_written_b[w][b] || host_writes_b > HOST_LOG_DEPTH) && !host_synced_b[w][b]) missed_b++;
        if (host_synced_b[w][b] && !host_written_b[w][b] && host_writes_b <= HOST_LOG_DEPTH) extra_b++;
      end
    end
    if (missed_a != 0 || missed_b != 0) begin
      fail_check($sformatf("%s: replay missed %0d rows of table A (%0d writes) and %0d of table B (%0d writes)",
                           name, missed_a, host_writes_a, missed_b, host_writes_b));
    end
    if (extra_a != 0 || extra_b != 0) begin
      fail_check($sformatf("%s: replay synced %0d rows of table A and %0d of table B that the batch never wrote",
                           name, extra_a, extra_b));
    end
  endtask

  function automatic void host_apply(input host_change_t changes[$],
                                     ref logic [HOST_DATA_W-1:0] table_model[logic [HOST_KEY_MAX_W:0]]);
    foreach (changes[i]) begin
      if (changes[i].remove) table_model.delete({changes[i].table_b, changes[i].key});
      else table_model[{changes[i].table_b, changes[i].key}] = changes[i].data;
    end
  endfunction

  // expected op and table-write streams
  route_op_t expected_ops[$];
  bit expected_highs[$];
  nh_access_t expected_writes[$];
  bit prefix_mode;
  bit expect_preset = 1'b0;
  int fail_at = -1;
  fail_reason_e fail_reason_program = FAIL_NONE;

  // route engine model
  typedef enum int {
    E_IDLE,
    E_PROBE,
    E_WRITE,
    E_DONE
  } engine_state_e;

  route_op_t engine_queue[$];
  int engine_index_queue[$];
  engine_state_e engine_state;
  route_op_t engine_op;
  int engine_op_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_state = E_IDLE;
      engine_build_op_ready <= 1'b0;
      engine_build_op_done <= 1'b0;
      engine_build_op_fail <= FAIL_NONE;
      engine_build_idle <= 1'b1;
      engine_build_probe <= '0;
      engine_build_write <= '0;
      engine_build_root_touched <= 1'b0;
      engine_queue.delete();
      engine_index_queue.delete();
    end else begin
      engine_build_op_done <= 1'b0;
      engine_build_op_fail <= FAIL_NONE;
      engine_build_root_touched <= 1'b0;

      if (build_engine_batch_begin) begin
        engine_accepted = 0;
      end

      if (build_engine_op_valid && engine_build_op_ready) begin
        if (expected_ops.size() == 0) begin
          fail_check("route op not expected");
        end else begin
          route_op_t want;
          bit want_high;
          want = expected_ops.pop_front();
          want_high = expected_highs.pop_front();
          if (build_engine_op != want || build_engine_op_high != want_high) begin
            fail_check($sformatf("route event after op %0d: got %h high %0d want %h high %0d", engine_accepted,
                                 build_engine_op, build_engine_op_high, want, want_high));
          end
        end
        // the engine counts an op at its high endpoint
        if (build_engine_op_high) begin
          engine_queue.push_back(build_engine_op);
          engine_index_queue.push_back(engine_accepted);
          engine_accepted++;
        end
      end

      case (engine_state)
        E_IDLE: begin
          if (engine_queue.size() > 0) begin
            engine_op = engine_queue.pop_front();
            engine_op_index = engine_index_queue.pop_front();
            engine_build_probe.valid <= 1'b1;
            engine_build_probe.epoch <= !tpc_build_epoch;
            engine_build_probe.vrf <= engine_op.vrf;
            engine_build_probe.family <= engine_op.family;
            engine_build_probe.key <= engine_op.low;
            engine_state = E_PROBE;
          end
        end
        E_PROBE: begin
          if (build_engine_probe_taken) begin
            int level;
            level = 1 + $urandom % (LEVELS - 1);
            engine_build_probe <= '0;
            engine_build_write[0].valid <= 1'b1;
            engine_build_write[0].addr <= PTR_W'({!tpc_build_epoch, engine_op.vrf[VRF_IDX_W-1:0], engine_op.family});
            engine_build_write[0].word <= random_node();
            engine_build_write[level].valid <= 1'b1;
            engine_build_write[level].addr <= PTR_W'($urandom % level_nodes(level));
            engine_build_write[level].word <= random_node();
            engine_writes_issued += 2;
            engine_state = E_WRITE;
          end
        end
        E_WRITE: begin
          logic any;
          any = 1'b0;
          for (int l = 0; l < LEVELS; l++) begin
            if (build_engine_write_done[l]) begin
              engine_build_write[l].valid <= 1'b0;
            end else if (engine_build_write[l].valid) begin
              any = 1'b1;
            end
          end
          if (!any) begin
            engine_build_root_touched <= 1'b1;
            engine_build_root_touched_vrf <= engine_op.vrf;
            engine_build_root_touched_family <= engine_op.family;
            engine_state = E_DONE;
          end
        end
        E_DONE: begin
          engine_build_op_done <= 1'b1;
          engine_build_op_fail <= (engine_op_index == fail_at) ? fail_reason_program : FAIL_NONE;
          engine_state = E_IDLE;
        end
        default: engine_state = E_IDLE;
      endcase

      engine_build_op_ready <= engine_queue.size() < 2 && ($urandom % 3 != 0);
      engine_build_idle <= engine_queue.size() == 0 && engine_state == E_IDLE &&
                           !(build_engine_op_valid && engine_build_op_ready);
    end
  end

  // next-hop and group tables
  logic [NH_DATA_W-1:0] nh_mem[2][NH_ENTRIES];
  logic [6:0] group_size_mem[2][GROUP_ENTRIES];
  logic [MEMBERS*MEMBER_DATA_W-1:0] group_member_mem[2][GROUP_ENTRIES];
  nh_access_t last_read;
  bit last_was_read = 1'b0;
  int replay_copies = 0;
  int late_returns = 0;

  // read data a fixed number of cycles after the done, where a row asks for it
  localparam int LATE_MAX = 8;
  int return_late = 0;
  nh_return_t late_q[LATE_MAX];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nh_build_access_done <= 1'b0;
      nh_build_return <= '0;
      last_was_read = 1'b0;
      for (int i = 0; i < LATE_MAX; i++) late_q[i] <= '0;
    end else begin
      bit slot_access;
      bit give_done;
      nh_return_t read_data;

      slot_access = slot_next && build_nh_access.valid && !nh_build_access_done;
      give_done = slot_access && ($urandom % 4 != 0);
      read_data = '0;
      read_data.valid = build_nh_access.op == NH_OP_READ_NH || build_nh_access.op == NH_OP_READ_GROUP;
      read_data.data = nh_mem[build_nh_access.epoch][build_nh_access.index[NH_IDX_W-1:0]];
      read_data.size = group_size_mem[build_nh_access.epoch][build_nh_access.index[GROUP_IDX_W-1:0]];
      read_data.members = group_member_mem[build_nh_access.epoch][build_nh_access.index[GROUP_IDX_W-1:0]];

      nh_build_access_done <= give_done;
      for (int i = LATE_MAX - 1; i > 0; i--) late_q[i] <= late_q[i-1];
      late_q[0] <= give_done ? read_data : '0;
      if (return_late > 0) begin
        nh_build_return <= late_q[return_late-1];
        if (late_q[return_late-1].valid) late_returns++;
      end else begin
        nh_build_return <= slot_access ? read_data : '0;
      end

      if (nh_build_access_done && build_nh_access.valid) begin
        case (build_nh_access.op)
          NH_OP_READ_NH, NH_OP_READ_GROUP: begin
            if (build_nh_access.epoch != tpc_build_epoch) begin
              fail_check("table read not on the active epoch");
            end
            last_read = build_nh_access;
            last_was_read = 1'b1;
          end
          default: begin
            if (build_nh_access.epoch == tpc_build_epoch) begin
              fail_check("table write into the active epoch");
            end
            if (last_was_read && last_read.index == build_nh_access.index &&
                (last_read.op == NH_OP_READ_GROUP) == (build_nh_access.op == NH_OP_WRITE_GROUP)) begin
              replay_copies++;
            end else if (expected_writes.size() == 0) begin
              fail_check("table write not expected");
            end else begin
              nh_access_t want;
              want = expected_writes.pop_front();
              if (build_nh_access != want) begin
                fail_check($sformatf("table write: got %h want %h", build_nh_access, want));
              end
            end
            if (build_nh_access.op == NH_OP_WRITE_NH) begin
              nh_mem[build_nh_access.epoch][build_nh_access.index[NH_IDX_W-1:0]] <= build_nh_access.data;
            end else begin
              group_size_mem[build_nh_access.epoch][build_nh_access.index[GROUP_IDX_W-1:0]] <= build_nh_access.size;
              group_member_mem[build_nh_access.epoch][build_nh_access.index[GROUP_IDX_W-1:0]] <=
                  build_nh_access.members;
            end
            last_was_read = 1'b0;
          end
        endcase
      end
    end
  end

  // event counts and the update-rate figure
  int prepared_events = 0;
  int failed_events = 0;
  int first_pop_cycle = 0;
  int prepared_cycle = 0;
  bit prepared_seen_q = 1'b0;
  batch_state_e state_seen_q = BATCH_IDLE;
  int restore_cycles = 0;
  bit host_full_case = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (build_csr_prepared_event) prepared_events++;
      if (build_csr_failed_event) failed_events++;
      if (build_csr_word_pop && build_tpc_idle) first_pop_cycle = cycle;
      if (build_tpc_prepared && !prepared_seen_q) prepared_cycle = cycle;
      prepared_seen_q <= build_tpc_prepared;
      if (build_csr_word_pop && build_csr_batch_state inside {BATCH_PREPARED, BATCH_FAILED}) begin
        fail_check("record taken while waiting for a decision");
      end
      if (build_csr_word_pop && build_csr_batch_state == BATCH_REPLAY) begin
        fail_check("record taken during the replay");
      end
      if (state_seen_q == BATCH_FAILED && build_csr_batch_state == BATCH_REPLAY) begin
        fail_check("failed state shown before the replay");
      end
      state_seen_q <= build_csr_batch_state;

      // the participant sees the batch as BATCH_STATUS shows it
      if (build_tpc_failed != (build_csr_batch_state == BATCH_FAILED)) begin
        fail_check($sformatf("failed %0d shown to the participant in state %0d", build_tpc_failed,
                             build_csr_batch_state));
      end
      if (build_tpc_prepared != (build_csr_batch_state == BATCH_PREPARED)) begin
        fail_check($sformatf("prepared %0d shown to the participant in state %0d", build_tpc_prepared,
                             build_csr_batch_state));
      end
      if (build_tpc_idle != (build_csr_batch_state == BATCH_IDLE)) begin
        fail_check($sformatf("idle %0d shown to the participant in state %0d", build_tpc_idle, build_csr_batch_state));
      end
      if (build_tpc_state != build_csr_batch_state || build_tpc_reason != build_csr_fail_reason
          || build_tpc_batch != build_csr_batch) begin
        fail_check($sformatf("participant sees state %0d reason %0d batch %0d, BATCH_STATUS %0d %0d %0d",
                             build_tpc_state, build_tpc_reason, build_tpc_batch, build_csr_batch_state,
                             build_csr_fail_reason, build_csr_batch));
      end
      if (build_csr_batch_state == BATCH_REPLAY && build_csr_fail_reason != FAIL_NONE) restore_cycles++;
      if (build_key_range_write.valid) begin
        fail_check("range write");
      end
      if (build_engine_shadow_epoch != !tpc_build_epoch) begin
        fail_check("engine shadow epoch");
      end
    end
  end

  // host rows and model kept aside while a case loads rows the builder's counts do not know of
  logic [HOST_A_ROW_W-1:0] host_saved_a[2][HOST_A_BUCKETS];
  logic [HOST_B_ROW_W-1:0] host_saved_b[2][HOST_B_BUCKETS];
  logic [HOST_DATA_W-1:0] host_saved_active[logic [HOST_KEY_MAX_W:0]];
  logic [15:0] host_saved_count_a;
  logic [15:0] host_saved_count_b;

  function automatic void host_save();
    host_saved_a = host_rows_a;
    host_saved_b = host_rows_b;
    host_saved_active = host_active;
    host_saved_count_a = build_csr_host_count_a;
    host_saved_count_b = build_csr_host_count_b;
  endfunction

  function automatic void host_restore();
    host_rows_a = host_saved_a;
    host_rows_b = host_saved_b;
    host_active = host_saved_active;
  endfunction

  // table A filled around its routes, so every new key meets the search bound
  function automatic void host_fill_a();
    host_save();
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < HOST_A_BUCKETS; b++) begin
        for (int e = 0; e < HOST_ENTRIES; e++) begin
          logic [HOST_ENTRY_A_W-1:0] entry;
          logic [HOST_HALF_W-1:0] half;
          logic [HOST_A_KEY_W-1:0] key;
          entry = host_rows_a[w][b][e*HOST_ENTRY_A_W+:HOST_ENTRY_A_W];
          if (entry[HOST_A_KEY_W+HOST_HALF_W-1] || entry[HOST_ENTRY_A_W-1]) continue;
          key = HOST_A_KEY_W'({16'hf111, 1'(w), 16'(b), 8'(e)});
          half = {1'b1, HOST_DATA_W'(b * HOST_ENTRIES + e)};
          host_rows_a[w][b][e*HOST_ENTRY_A_W+:HOST_ENTRY_A_W] = {half, half, key};
          host_active[{1'b0, HOST_KEY_MAX_W'(key)}] = half[HOST_DATA_W-1:0];
        end
      end
    end
  endfunction

  // one route in every row of both ways of both tables, each in a bucket its key hashes to, so that
  // an add of the same route rewrites exactly that row in place
  localparam logic [VRF_W-1:0] HOST_ROW_VRF = 12'd1;

  logic [31:0] row_address_a[2][HOST_A_BUCKETS];
  logic [127:0] row_address_b[2][HOST_B_BUCKETS];

  function automatic logic [HOST_KEY_MAX_W-1:0] row_key_a(input logic [31:0] address);
    return HOST_KEY_MAX_W'({HOST_ROW_VRF[VRF_IDX_W-1:0], 1'b0, 128'(address)});
  endfunction

  function automatic logic [HOST_KEY_MAX_W-1:0] row_key_b(input logic [127:0] address);
    return HOST_KEY_MAX_W'({HOST_ROW_VRF[VRF_IDX_W-1:0], address, 7'd96});
  endfunction

  function automatic int free_entry_a(input int w, input int b);
    for (int e = 0; e < HOST_ENTRIES; e++) begin
      logic [HOST_ENTRY_A_W-1:0] entry;
      entry = host_rows_a[w][b][e*HOST_ENTRY_A_W+:HOST_ENTRY_A_W];
      if (!entry[HOST_A_KEY_W+HOST_HALF_W-1] && !entry[HOST_ENTRY_A_W-1]) return e;
    end
    return -1;
  endfunction

  function automatic int free_entry_b(input int w, input int b);
    for (int e = 0; e < HOST_ENTRIES; e++) begin
      logic [HOST_ENTRY_B_W-1:0] entry;
      entry = host_rows_b[w][b][e*HOST_ENTRY_B_W+:HOST_ENTRY_B_W];
      if (!entry[HOST_B_KEY_W+HOST_HALF_W-1] && !entry[HOST_ENTRY_B_W-1]) return e;
    end
    return -1;
  endfunction

  function automatic void host_fill_rows();
    int left;
    int tries;
    bit placed_a[2][HOST_A_BUCKETS];
    bit placed_b[2][HOST_B_BUCKETS];
    host_save();

    // table A, IPv4 /32 routes
    left = 2 * HOST_A_BUCKETS;
    tries = 0;
    for (int w = 0; w < 2; w++) for (int b = 0; b < HOST_A_BUCKETS; b++) placed_a[w][b] = 1'b0;
    while (left > 0 && tries < 100000) begin
      logic [31:0] address;
      logic [HOST_KEY_MAX_W-1:0] key;
      address = {16'h0ac8, 16'($urandom)};
      key = row_key_a(address);
      tries++;
      if (host_active.exists({1'b0, key})) continue;
      for (int w = 0; w < 2; w++) begin
        int b;
        int e;
        logic [HOST_HALF_W-1:0] half;
        b = host_bucket(key, HOST_A_SEED, w, HOST_A_BUCKETS);
        if (placed_a[w][b]) continue;
        e = free_entry_a(w, b);
        if (e < 0) continue;
        half = {1'b1, HOST_DATA_W'($urandom)};
        host_rows_a[w][b][e*HOST_ENTRY_A_W+:HOST_ENTRY_A_W] = {half, half, HOST_A_KEY_W'(key)};
        host_active[{1'b0, key}] = half[HOST_DATA_W-1:0];
        row_address_a[w][b] = address;
        placed_a[w][b] = 1'b1;
        left--;
        break;
      end
    end
    if (left != 0) fail_check($sformatf("%0d rows of host table A could not take a route", left));

    // table B, IPv6 /96 routes, each in a /64 of its own
    left = 2 * HOST_B_BUCKETS;
    tries = 0;
    for (int w = 0; w < 2; w++) for (int b = 0; b < HOST_B_BUCKETS; b++) placed_b[w][b] = 1'b0;
    while (left > 0 && tries < 100000) begin
      logic [127:0] address;
      logic [HOST_KEY_MAX_W-1:0] key;
      address = {16'h2001, 16'h0db9, $urandom, $urandom, 32'h0};
      key = row_key_b(address);
      tries++;
      if (host_active.exists({1'b1, key})) continue;
      for (int w = 0; w < 2; w++) begin
        int b;
        int e;
        logic [HOST_HALF_W-1:0] half;
        b = host_bucket(HOST_KEY_MAX_W'(key & {{VRF_IDX_W{1'b1}}, {64{1'b1}}, {(64 + PLEN_W){1'b0}}}), HOST_B_SEED,
                        w, HOST_B_BUCKETS);
        if (placed_b[w][b]) continue;
        e = free_entry_b(w, b);
        if (e < 0) continue;
        half = {1'b1, HOST_DATA_W'($urandom)};
        host_rows_b[w][b][e*HOST_ENTRY_B_W+:HOST_ENTRY_B_W] = {half, half, HOST_B_KEY_W'(key)};
        host_active[{1'b1, key}] = half[HOST_DATA_W-1:0];
        row_address_b[w][b] = address;
        placed_b[w][b] = 1'b1;
        left--;
        break;
      end
    end
    if (left != 0) fail_check($sformatf("%0d rows of host table B could not take a route", left));
  endfunction

  // a number of rows of a table in random order, the listed rows left out
  function automatic void shuffled_rows(input int buckets, input int skip[$], input int count, ref int rows[$]);
    rows.delete();
    for (int r = 0; r < 2 * buckets; r++) if (!(r inside {skip})) rows.push_back(r);
    rows.shuffle();
    while (rows.size() > count) void'(rows.pop_back());
  endfunction

  // batch staging
  logic [31:0] stage_words[$];
  route_op_t stage_ops[$];
  bit stage_highs[$];
  route_op_t chunk_ops[$];
  nh_access_t stage_writes[$];
  host_change_t stage_host[$];
  int stage_records;
  bit stage_bad;

  function automatic void stage_clear();
    stage_words.delete();
    stage_ops.delete();
    stage_highs.delete();
    chunk_ops.delete();
    stage_writes.delete();
    stage_host.delete();
    stage_records = 0;
    stage_bad = 1'b0;
  endfunction

  function automatic logic [31:0] head_word(input logic [3:0] kind, input int words, input logic [21:0] body);
    return {kind, 6'(words), body};
  endfunction

  // endpoint events reach the engine sorted by vrf, family and endpoint, arrival order and then the low
  // endpoint first breaking ties, in chunks of 64 routes closed early by any other record or the batch end
  function automatic logic [KEY_W-1:0] event_key(input route_op_t op, input bit high);
    return high ? op.high : op.low;
  endfunction

  function automatic void close_chunk();
    int events[$];
    for (int e = 0; e < 2 * chunk_ops.size(); e++) begin
      int at;
      route_op_t a;
      a = chunk_ops[e / 2];
      at = events.size();
      for (int j = 0; j < events.size(); j++) begin
        route_op_t b;
        b = chunk_ops[events[j] / 2];
        if ({a.vrf, a.family, event_key(a, 1'(e % 2))} < {b.vrf, b.family, event_key(b, 1'(events[j] % 2))}) begin
          at = j;
          break;
        end
      end
      events.insert(at, e);
    end
    foreach (events[i]) begin
      stage_ops.push_back(chunk_ops[events[i] / 2]);
      stage_highs.push_back(1'(events[i] % 2));
    end
    chunk_ops.delete();
  endfunction

  // a failing record empties the sorter, so the open chunk never reaches the engine
  function automatic void mark_bad();
    stage_bad = 1'b1;
    chunk_ops.delete();
  endfunction

  function automatic int stage_op_count();
    return stage_ops.size() / 2 + chunk_ops.size();
  endfunction

  function automatic void stage_route(input bit remove, input bit family, input int length, input logic [127:0] address,
                                      input logic [VRF_W-1:0] vrf, input logic [31:0] route_word);
    route_op_t op;
    logic [64:0] low;
    int width;
    stage_words.push_back(head_word(remove ? REC_ROUTE_DEL : REC_ROUTE_ADD, ROUTE_WORDS,
                                    {family, 8'(length), 1'b0, vrf}));
    for (int w = 0; w < 4; w++) begin
      stage_words.push_back(address[32*w+:32]);
    end
    stage_words.push_back(route_word);
    stage_records++;
    if (stage_bad) return;
    if (HOST_EN && (family ? length > 64 : length == 32)) begin
      host_change_t change;
      change.table_b = family && length < 128;
      change.key = change.table_b ? HOST_KEY_MAX_W'({vrf[VRF_IDX_W-1:0], address, 7'(length)}) :
                                    HOST_KEY_MAX_W'({vrf[VRF_IDX_W-1:0], family, address});
      change.remove = remove;
      change.data = {route_word[16], route_word[15:0]};
      stage_host.push_back(change);
      return;
    end
    width = family ? 64 : 32;
    low = family ? 65'(address[127:64]) : 65'(address[31:0]);
    op = '0;
    op.remove = remove;
    op.vrf = vrf;
    op.family = family;
    op.low = low;
    op.high = low + (65'd1 << (width - length));
    op.result.length = 7'(length);
    if (remove) begin
      op.cover_result.valid = route_word[31];
      op.cover_result.length = route_word[30:24];
      op.cover_result.ecmp = route_word[16];
      op.cover_result.index = route_word[15:0];
    end else begin
      op.result.valid = 1'b1;
      op.result.ecmp = route_word[16];
      op.result.index = route_word[15:0];
    end
    chunk_ops.push_back(op);
    if (chunk_ops.size() == 64) close_chunk();
  endfunction

  function automatic void stage_slot_route(input logic [VRF_W-1:0] vrf, input bit family);
    int length;
    logic [127:0] address;
    length = family ? 1 + $urandom % 64 : 1 + $urandom % 32;
    address = {$urandom, $urandom, $urandom, $urandom};
    if (family) begin
      for (int p = 0; p < 128; p++) if (p < 128 - length) address[p] = 1'b0;
    end else begin
      address[127:32] = '0;
      for (int p = 0; p < 32; p++) if (p < 32 - length) address[p] = 1'b0;
    end
    stage_route($urandom % 2, family, length, address, vrf, {1'b1, 15'($urandom), 16'($urandom)});
  endfunction

  function automatic void stage_random_route(input bit remove);
    bit family;
    int length;
    logic [127:0] address;
    logic [VRF_W-1:0] vrf;
    logic [31:0] route_word;
    family = IPV6_EN ? 1'($urandom) : 1'b0;
    length = family ? $urandom % 65 : $urandom % 33;
    if (HOST_EN && family && $urandom % 4 == 0) length = 65 + $urandom % 64;
    address = {$urandom, $urandom, $urandom, $urandom};
    if (family) begin
      for (int p = 0; p < 128; p++) if (p < 128 - length) address[p] = 1'b0;
    end else begin
      address[127:32] = '0;
      for (int p = 0; p < 32; p++) if (p < 32 - length) address[p] = 1'b0;
    end
    vrf = VRF_W'($urandom % (1 << VRF_IDX_W));
    if ($urandom % 4 == 0) vrf[VRF_W-1] = 1'b1;
    route_word = $urandom;
    if (!remove) route_word[31] = 1'b1;
    stage_route(remove, family, length, address, vrf, route_word);
  endfunction

  function automatic void stage_nh(input int index, input logic [31:0] data);
    nh_access_t want;
    stage_words.push_back(head_word(REC_NH_SET, NH_SET_WORDS, 22'(index)));
    stage_words.push_back(data);
    stage_records++;
    if (stage_bad) return;
    close_chunk();
    want = '0;
    want.valid = 1'b1;
    want.op = NH_OP_WRITE_NH;
    want.epoch = !tpc_build_epoch;
    want.index = 16'(index);
    want.data = data;
    stage_writes.push_back(want);
  endfunction

  function automatic void stage_group(input int group, input int size);
    nh_access_t want;
    logic [MEMBERS*MEMBER_DATA_W-1:0] members;
    for (int w = 0; w < 32; w++) members[32*w+:32] = $urandom;
    stage_words.push_back(head_word(REC_GROUP_SET, GROUP_SET_WORDS, {3'b0, 7'(size), 12'(group)}));
    for (int w = 0; w < 32; w++) stage_words.push_back(members[32*w+:32]);
    stage_records++;
    if (size == 0 || size > MEMBERS) mark_bad();
    if (stage_bad) return;
    close_chunk();
    want = '0;
    want.valid = 1'b1;
    want.op = NH_OP_WRITE_GROUP;
    want.epoch = !tpc_build_epoch;
    want.index = 16'(group);
    want.size = 7'(size);
    want.members = members;
    stage_writes.push_back(want);
  endfunction

  // a record the parser must reject, framed by its own word count
  function automatic void stage_raw(input logic [3:0] kind, input int words, input logic [21:0] body);
    stage_words.push_back(head_word(kind, words, body));
    for (int w = 1; w < words; w++) stage_words.push_back($urandom);
    stage_records++;
    mark_bad();
  endfunction

  // kinds 5 to 9 are well formed at their table length when the build has the ACL stage, so another
  // count is drawn there
  function automatic int wrong_words(input logic [3:0] kind);
    int table_words;
    int words;
    case (kind)
      REC_ACL_ADD: table_words = 12;
      REC_ACL_DEL: table_words = 11;
      REC_RANGE_SET, REC_DEFAULT_SET: table_words = 2;
      REC_TUPLE_SET: table_words = 4;
      default: table_words = 0;
    endcase
    do words = 1 + $urandom % 4;
    while (ACL_EN && words == table_words);
    return words;
  endfunction

  function automatic void stage_bad_route(input bit family, input int length, input logic [127:0] address,
                                          input logic [31:0] route_word);
    mark_bad();
    stage_route(1'b0, family, length, address, 12'd1, route_word);
  endfunction

  function automatic void stage_mixed(input int routes);
    for (int i = 0; i < routes; i++) begin
      stage_random_route($urandom % 3 == 0);
      if ($urandom % 3 == 0) stage_nh($urandom % NH_ENTRIES, $urandom);
      if ($urandom % 5 == 0) stage_group($urandom % GROUP_ENTRIES, 1 + $urandom % MEMBERS);
    end
  endfunction

  function automatic void stage_end(input int number, input int count_delta);
    stage_words.push_back(head_word(REC_BATCH_END, BATCH_END_WORDS, 22'(number)));
    stage_words.push_back(32'(stage_records + count_delta));
    if (count_delta == 0) close_chunk();
    else mark_bad();
  endfunction

  // a staged batch waits here until its turn
  typedef struct {
    logic [31:0] words[$];
    route_op_t ops[$];
    bit highs[$];
    nh_access_t writes[$];
    host_change_t host[$];
    int records;
    int number;
  } batch_t;

  function automatic batch_t stage_take(input int number);
    batch_t b;
    b.words = stage_words;
    b.ops = stage_ops;
    b.highs = stage_highs;
    b.writes = stage_writes;
    b.host = stage_host;
    b.records = stage_records;
    b.number = number;
    return b;
  endfunction

  function automatic void queue_push(input batch_t b);
    foreach (b.words[i]) queue_words.push_back(b.words[i]);
  endfunction

  // table snapshots
  node_t snap_root[ROOT_N];
  logic [NH_DATA_W-1:0] snap_nh[NH_ENTRIES];
  logic [6:0] snap_group_size[GROUP_ENTRIES];
  logic [MEMBERS*MEMBER_DATA_W-1:0] snap_group_members[GROUP_ENTRIES];

  task automatic snapshot(input logic epoch);
    for (int i = 0; i < ROOT_N; i++) snap_root[i] = root_mem[epoch][i];
    for (int i = 0; i < NH_ENTRIES; i++) snap_nh[i] = nh_mem[epoch][i];
    for (int i = 0; i < GROUP_ENTRIES; i++) begin
      snap_group_size[i] = group_size_mem[epoch][i];
      snap_group_members[i] = group_member_mem[epoch][i];
    end
  endtask

  task automatic check_tables(input string name);
    int bad;
    bad = 0;
    for (int e = 0; e < 2; e++) begin
      for (int i = 0; i < ROOT_N; i++) if (root_mem[e][i] !== snap_root[i]) bad++;
      for (int i = 0; i < NH_ENTRIES; i++) if (nh_mem[e][i] !== snap_nh[i]) bad++;
      for (int i = 0; i < GROUP_ENTRIES; i++) begin
        if (group_size_mem[e][i] !== snap_group_size[i]) bad++;
        if (group_member_mem[e][i] !== snap_group_members[i]) bad++;
      end
    end
    if (bad != 0) fail_check($sformatf("%s: %0d table entries differ from the expected copy", name, bad));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic decide(input bit commit);
    @(posedge clk);
    if (commit) begin
      tpc_build_epoch <= !tpc_build_epoch;
      @(posedge clk);
    end
    tpc_build_decide <= 1'b1;
    tpc_build_commit <= commit;
    @(posedge clk);
    tpc_build_decide <= 1'b0;
    tpc_build_commit <= 1'b0;
  endtask

  int begins_mem;
  int begins_engine;
  int retires;
  int prepared_before;
  int failed_before;

  task automatic mark_batch(input batch_t b);
    expected_ops = b.ops;
    expected_highs = b.highs;
    expected_writes = b.writes;
    begins_mem = batch_begin_mem;
    begins_engine = batch_begin_engine;
    retires = retire_count;
    prepared_before = prepared_events;
    failed_before = failed_events;
    snapshot(tpc_build_epoch);
  endtask

  // runs one batch whose words are queued, or are queued by the caller later
  task automatic run_batch(input string name, input batch_t b, input bit commit, input fail_reason_e want_reason,
                           input bit prefix, input batch_t next, input bit push_next_while_waiting);
    int queued;

    if (!expect_preset) begin
      mark_batch(b);
    end
    expect_preset = 1'b0;
    prefix_mode = prefix;

    while (!build_tpc_prepared && !build_tpc_failed) @(posedge clk);
    wait_cycles(2);

    if (want_reason == FAIL_NONE) begin
      if (!build_tpc_prepared) fail_check($sformatf("%s: failed with reason %0d", name, build_csr_fail_reason));
      if (build_csr_batch_state != BATCH_PREPARED) fail_check($sformatf("%s: state %0d", name, build_csr_batch_state));
      if (build_csr_records != 32'(b.records)) fail_check($sformatf("%s: records %0d want %0d", name,
                                                                     build_csr_records, b.records));
      if (build_csr_cycles != 32'(prepared_cycle - first_pop_cycle)) begin
        fail_check($sformatf("%s: cycles %0d want %0d", name, build_csr_cycles, prepared_cycle - first_pop_cycle));
      end
      if (expected_ops.size() != 0) fail_check($sformatf("%s: %0d route events missing", name, expected_ops.size()));
      if (expected_writes.size() != 0) fail_check($sformatf("%s: %0d table writes missing", name,
                                                            expected_writes.size()));
      if (prepared_events != prepared_before + 1) fail_check($sformatf("%s: prepared event count", name));
      if (HOST_EN) begin
        logic [HOST_DATA_W-1:0] shadow[logic [HOST_KEY_MAX_W:0]];
        shadow = host_active;
        host_apply(b.host, shadow);
        host_check($sformatf("%s: shadow", name), !tpc_build_epoch, shadow);
        host_check($sformatf("%s: active", name), tpc_build_epoch, host_active);
        if (commit) host_active = shadow;
      end
      if (commit) snapshot(!tpc_build_epoch);
    end else begin
      if (!build_tpc_failed) fail_check($sformatf("%s: prepared, want a failure", name));
      if (build_csr_fail_reason != want_reason) begin
        fail_check($sformatf("%s: reason %0d want %0d", name, build_csr_fail_reason, want_reason));
      end
      if (build_csr_batch_state != BATCH_FAILED) begin
        fail_check($sformatf("%s: state %0d after failure", name, build_csr_batch_state));
      end
      if (!prefix && expected_ops.size() != 0) fail_check($sformatf("%s: %0d route events missing", name,
                                                                    expected_ops.size()));
      if (!prefix && expected_writes.size() != 0) fail_check($sformatf("%s: %0d table writes missing", name,
                                                                       expected_writes.size()));
      if (failed_events != failed_before + 1) fail_check($sformatf("%s: failed event count", name));
      commit = 1'b0;
      fail_at = -1;
      fail_reason_program = FAIL_NONE;
      mem_overflow_at = -1;
    end
    if (build_tpc_batch != BATCH_W'(b.number) || build_csr_batch != BATCH_W'(b.number)) begin
      fail_check($sformatf("%s: batch number %0d want %0d", name, build_tpc_batch, b.number));
    end

    // records written while the batch waits stay queued
    if (push_next_while_waiting) begin
      queue_push(next);
      queued = queue_words.size();
      wait_cycles(40 + $urandom % 40);
      if (queue_words.size() != queued) fail_check($sformatf("%s: records taken before the decision", name));
    end

    decide(commit);
    while (!build_tpc_idle) @(posedge clk);
    expected_ops.delete();
    expected_highs.delete();
    expected_writes.delete();

    if (retire_count != retires + 1) fail_check($sformatf("%s: %0d retirements", name, retire_count - retires));
    if (retire_commit_seen != commit) fail_check($sformatf("%s: retire commit flag", name));
    if (retire_epoch_seen != !tpc_build_epoch) fail_check($sformatf("%s: retire epoch", name));
    if (batch_begin_mem != begins_mem + 1 || batch_begin_engine != begins_engine + 1) begin
      fail_check($sformatf("%s: batch begin pulses", name));
    end
    if (engine_writes_landed != engine_writes_issued) fail_check($sformatf("%s: engine writes lost", name));
    check_tables(name);
    if (HOST_EN) begin
      host_check($sformatf("%s: host after replay", name), 1'b0, host_active);
      host_check($sformatf("%s: host after replay", name), 1'b1, host_active);
      host_rows_check(name);
      host_replay_check(name);
    end

    // entries in use once the replay has freed those of deleted and undone keys
    if (HOST_EN && !host_full_case) begin
      int keys_a;
      int keys_b;
      keys_a = 0;
      keys_b = 0;
      foreach (host_active[k]) begin
        if (k[HOST_KEY_MAX_W]) keys_b++;
        else keys_a++;
      end
      if (build_csr_host_count_a != 16'(keys_a) || build_csr_host_count_b != 16'(keys_b)) begin
        fail_check($sformatf("%s: HOST_COUNT_A %0d and HOST_COUNT_B %0d want %0d and %0d", name,
                             build_csr_host_count_a, build_csr_host_count_b, keys_a, keys_b));
      end
    end
    $display("%0d: %s done (%s, %0d route ops, %0d host routes)", cycle, name,
             want_reason == FAIL_NONE ? (commit ? "commit" : "abort") : "failed", b.ops.size() / 2, b.host.size());
  endtask

  batch_t none;

  // test plan, one row a batch and an optional batch queued behind it
  typedef enum int {
    FOLLOW_NONE,
    FOLLOW_RETRY,
    FOLLOW_WHILE_WAITING,
    FOLLOW_LATE_TAIL
  } follow_e;

  typedef struct {
    string name;
    fail_reason_e reason;
    bit prefix;
    bit commit;
    follow_e follow;
    int late;
    bit restore_seen;
    int writes_a[2];
    int writes_b[2];
  } plan_t;

  localparam int PLANS = 45;

  int number = 1;
  batch_t main_batch;
  batch_t follow_batch;

  function automatic plan_t plan_default(input string name, input fail_reason_e reason, input bit prefix);
    plan_t plan;
    plan.name = name;
    plan.reason = reason;
    plan.prefix = prefix;
    plan.commit = 1'($urandom);
    plan.follow = (reason == FAIL_NONE) ? FOLLOW_NONE : FOLLOW_RETRY;
    plan.late = 0;
    plan.restore_seen = 1'b0;
    plan.writes_a = '{-1, -1};
    plan.writes_b = '{-1, -1};
    return plan;
  endfunction

  // stages the batch of one row into main_batch, and the batch behind it into follow_batch
  function automatic plan_t make_plan(input int id);
    plan_t plan;
    int kinds[14] = '{0, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 0, 0, 0};
    stage_clear();
    plan = plan_default("", FAIL_MALFORMED, 1'b0);
    case (id)
      0: begin
        stage_route(1'b0, 1'b0, 8, 128'h0a00_0000, 12'd3, 32'h8000_0007);
        stage_route(1'b0, 1'b0, 32, 128'hc0a8_0101, 12'd3, 32'h8001_0002);
        stage_route(1'b1, 1'b0, 0, 128'h0, 12'd5, 32'h0);
        stage_nh(7, 32'hdead_beef);
        stage_group(2, 64);
        stage_group(3, 1);
        if (IPV6_EN) begin
          stage_route(1'b0, 1'b1, 64, 128'h2001_0db8_0000_0001_0000_0000_0000_0000, 12'd2, 32'h8000_0011);
          stage_route(1'b0, 1'b1, 0, 128'h0, 12'd2, 32'h8000_0012);
          stage_route(1'b1, 1'b1, 48, 128'h2001_0db8_0001_0000_0000_0000_0000_0000, 12'd2, 32'h9001_0003);
        end
        stage_mixed(6);
        plan = plan_default("first after reset", FAIL_NONE, 1'b0);
        plan.commit = 1'b1;
      end
      1: begin
        stage_mixed(10);
        plan = plan_default("abort", FAIL_NONE, 1'b0);
        plan.commit = 1'b0;
        plan.follow = FOLLOW_WHILE_WAITING;
      end
      2: plan = plan_default("empty", FAIL_NONE, 1'b0);
      3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13: begin
        stage_mixed(1 + $urandom % 3);
        stage_raw(4'(kinds[id-3]), wrong_words(4'(kinds[id-3])), 22'($urandom));
        stage_mixed(2);
        plan.name = $sformatf("kind %0d", kinds[id-3]);
      end
      14: begin
        stage_mixed(2);
        stage_raw(REC_ROUTE_ADD, 5, 22'h1);
        stage_mixed(2);
        plan.name = "route word count";
      end
      15: begin
        stage_mixed(1);
        stage_raw(REC_NH_SET, 3, 22'h4);
        stage_mixed(1);
        plan.name = "next-hop word count";
      end
      16: begin
        stage_mixed(1);
        stage_raw(REC_GROUP_SET, 2, {3'b0, 7'd4, 12'd1});
        stage_mixed(1);
        plan.name = "group word count";
      end
      17: begin
        stage_mixed(2);
        stage_bad_route(1'b0, 33, 128'h0a00_0000, 32'h8000_0001);
        stage_mixed(1);
        plan.name = "ipv4 length 33";
      end
      18: begin
        stage_mixed(2);
        stage_bad_route(1'b1, HOST_EN ? 129 : 65, 128'h2001_0000_0000_0000_8000_0000_0000_0000, 32'h8000_0001);
        stage_mixed(1);
        plan.name = HOST_EN ? "ipv6 length 129" : "ipv6 length 65";
      end
      19: begin
        stage_mixed(1);
        stage_bad_route(1'b0, 24, 128'h0a01_0201, 32'h8000_0001);
        stage_mixed(1);
        plan.name = "ipv4 host bits";
      end
      20: begin
        stage_mixed(1);
        stage_bad_route(1'b0, 32, 128'h1_0a01_0201, 32'h8000_0001);
        stage_mixed(1);
        plan.name = "ipv4 upper words";
      end
      21: begin
        stage_mixed(1);
        stage_bad_route(1'b1, 40, 128'h2001_0db8_0180_0000_0000_0000_0000_0000, 32'h8000_0001);
        stage_mixed(1);
        plan.name = "ipv6 host bits";
      end
      22: begin
        stage_mixed(1);
        stage_bad_route(1'b1, 64, 128'h2001_0db8_0000_0000_0000_0000_0000_0001, 32'h8000_0001);
        stage_mixed(1);
        plan.name = "ipv6 bits below 64";
      end
      23: begin
        stage_mixed(2);
        stage_bad_route(1'b0, 16, 128'h0a01_0000, 32'h0000_0001);
        stage_mixed(1);
        plan.name = "add without valid";
      end
      24: begin
        stage_mixed(2);
        stage_bad_route(1'b1, 32, 128'h2001_0db8_0000_0000_0000_0000_0000_0000, 32'h8000_0001);
        stage_mixed(1);
        plan.name = "ipv6 without ipv6";
        if (IPV6_EN) begin
          stage_clear();
          stage_route(1'b0, 1'b1, 32, 128'h2001_0db8_0000_0000_0000_0000_0000_0000, 12'd1, 32'h8000_0001);
          stage_mixed(2);
          plan = plan_default("ipv6 /32", FAIL_NONE, 1'b0);
        end
      end
      25: begin
        stage_mixed(2);
        stage_group(4, 0);
        stage_mixed(1);
        plan.name = "group size 0";
        plan.restore_seen = 1'b1;
      end
      26: begin
        stage_mixed(1);
        stage_group(5, 65);
        stage_mixed(1);
        plan.name = "group size 65";
      end
      27: begin
        stage_raw(4'h0, 2, 22'h5);
        stage_mixed(2);
        plan.name = "malformed first record";
      end
      28: begin
        stage_mixed(4);
        plan = plan_default("count high", FAIL_COUNT, 1'b0);
      end
      29: begin
        stage_mixed(3);
        plan = plan_default("count low", FAIL_COUNT, 1'b0);
      end
      30: begin
        stage_mixed(8);
        fail_at = 2;
        fail_reason_program = FAIL_POOL;
        plan = plan_default("engine pool", FAIL_POOL, 1'b1);
        plan.restore_seen = 1'b1;
      end
      31: begin
        stage_mixed(5);
        fail_at = 0;
        fail_reason_program = FAIL_HEIGHT;
        plan = plan_default("engine height", FAIL_HEIGHT, 1'b1);
      end
      32: begin
        stage_mixed(4);
        fail_at = stage_op_count() - 1;
        fail_reason_program = FAIL_UNCORRECTABLE;
        plan = plan_default("engine fails the last op", FAIL_UNCORRECTABLE, 1'b1);
      end
      33: begin
        stage_mixed(8);
        mem_overflow_at = 3;
        plan = plan_default("node log overflow", FAIL_LOG, 1'b1);
      end
      34: begin
        for (int i = 0; i < LOG_DEPTH + 8; i++) stage_nh(i % NH_ENTRIES, $urandom);
        stage_mixed(2);
        plan = plan_default("touched log overflow", FAIL_LOG, 1'b1);
      end
      35: begin
        for (int i = 0; i < LOG_DEPTH - 4; i++) stage_nh(i % NH_ENTRIES, $urandom);
        for (int i = 0; i < 12; i++) stage_slot_route(VRF_W'(i % (1 << VRF_IDX_W)), IPV6_EN ? 1'(i / 4) : 1'b0);
        plan = plan_default("touched log overflow on roots", FAIL_LOG, 1'b1);
      end
      36: begin
        for (int i = 0; i < 2 * LOG_DEPTH; i++) stage_slot_route(VRF_W'(i % 3), IPV6_EN ? 1'(i % 2) : 1'b0);
        plan = plan_default("alternating root slots", FAIL_NONE, 1'b0);
      end
      37: begin
        stage_mixed(2);
        stage_raw(4'h7, 3, 22'h0);
        stage_mixed(3);
        plan.name = "late tail";
        plan.follow = FOLLOW_LATE_TAIL;
      end
      40, 41: begin
        for (int i = 0; i < 6; i++) stage_nh(2 * i + 1, $urandom);
        for (int i = 0; i < 4; i++) stage_group(i + 8, 1 + $urandom % MEMBERS);
        for (int i = 0; i < 4; i++) stage_slot_route(VRF_W'(i), IPV6_EN ? 1'(i % 2) : 1'b0);
        plan = plan_default(id == 40 ? "late read data, commit" : "late read data, abort", FAIL_NONE, 1'b0);
        plan.commit = id == 40;
        plan.late = 2 + $urandom % (LATE_MAX - 1);
      end
      42: begin
        if (HOST_EN) begin
          host_fill_a();
          host_full_case = 1'b1;
          stage_route(1'b0, 1'b0, 32, 128'h0a63_0001, 12'd4, 32'h8000_0021);
          stage_route(1'b0, 1'b0, 32, 128'h0a63_0002, 12'd4, 32'h8000_0022);
          plan = plan_default("host adds at the search bound", FAIL_CUCKOO, 1'b0);
          plan.follow = FOLLOW_NONE;
        end else begin
          stage_mixed(4);
          plan = plan_default("random 42", FAIL_NONE, 1'b0);
        end
      end
      43: begin
        if (HOST_EN) begin
          // each key is added and deleted again, so the host log fills while table A stays almost empty
          for (int i = 0; i < 136; i++) begin
            stage_route(1'b0, 1'b0, 32, 128'(32'h0a64_0100 + i), 12'd6, 32'h8000_0100 + i);
            stage_route(1'b1, 1'b0, 32, 128'(32'h0a64_0100 + i), 12'd6, 32'h0);
          end
          plan = plan_default("host log overflow", FAIL_LOG, 1'b1);
        end else begin
          stage_mixed(4);
          plan = plan_default("random 43", FAIL_NONE, 1'b0);
        end
      end
      48, 49, 50: begin
        if (HOST_EN) begin
          int rows_a[$];
          int rows_b[$];
          int aside_a[$];
          int aside_b[$];
          int writes_a;
          int writes_b;
          int spread_a;
          int spread_b;
          host_fill_rows();
          host_full_case = 1'b1;
          aside_a.delete();
          aside_b.delete();
          if (id == 48) begin
            // a few rows stay unwritten, where a sweep would show
            for (int i = 0; i < 3; i++) begin
              aside_a.push_back($urandom % (2 * HOST_A_BUCKETS));
              aside_b.push_back($urandom % (2 * HOST_B_BUCKETS));
            end
            writes_a = HOST_LOG_DEPTH;
            writes_b = HOST_LOG_DEPTH;
            spread_a = 2 * HOST_A_BUCKETS;
            spread_b = 2 * HOST_B_BUCKETS;
          end else if (id == 49) begin
            aside_a.push_back(2 * HOST_A_BUCKETS - 1);
            writes_a = HOST_LOG_DEPTH;
            writes_b = 16;
            spread_a = 4;
            spread_b = 2 * HOST_B_BUCKETS;
          end else begin
            for (int i = 0; i < 4; i++) aside_b.push_back($urandom % (2 * HOST_B_BUCKETS));
            writes_a = 40;
            writes_b = HOST_LOG_DEPTH;
            spread_a = 6;
            spread_b = 3;
          end

          // The log-filling updates go to the tables in turn. Where a log overflows they rewrite a
          // few rows, so that most rows are synced by the sweep alone.
          shuffled_rows(HOST_A_BUCKETS, aside_a, spread_a, rows_a);
          shuffled_rows(HOST_B_BUCKETS, aside_b, spread_b, rows_b);
          for (int i = 0; i < writes_a || i < writes_b; i++) begin
            if (i < writes_a) begin
              int r;
              r = rows_a[i % rows_a.size()];
              stage_route(1'b0, 1'b0, 32, 128'(row_address_a[r / HOST_A_BUCKETS][r % HOST_A_BUCKETS]), HOST_ROW_VRF,
                          {1'b1, 15'($urandom), 16'($urandom)});
            end
            if (i < writes_b) begin
              int r;
              r = rows_b[i % rows_b.size()];
              stage_route(1'b0, 1'b1, 96, row_address_b[r / HOST_B_BUCKETS][r % HOST_B_BUCKETS], HOST_ROW_VRF,
                          {1'b1, 15'($urandom), 16'($urandom)});
            end
          end

          // Updates past the log follow. The first is lost and fails the batch, and the one behind it
          // may still be applied before the rest are discarded.
          if (id == 49) begin
            stage_route(1'b0, 1'b0, 32, 128'(row_address_a[1][HOST_A_BUCKETS-1]), HOST_ROW_VRF,
                        {1'b1, 15'($urandom), 16'($urandom)});
          end
          if (id == 50) begin
            foreach (aside_b[i]) begin
              stage_route(1'b0, 1'b1, 96, row_address_b[aside_b[i] / HOST_B_BUCKETS][aside_b[i] % HOST_B_BUCKETS],
                          HOST_ROW_VRF, {1'b1, 15'($urandom), 16'($urandom)});
            end
          end

          if (id == 48) begin
            plan = plan_default("host logs exactly full", FAIL_NONE, 1'b0);
            plan.commit = 1'b1;
          end else if (id == 49) begin
            plan = plan_default("host log A over by one", FAIL_LOG, 1'b0);
          end else begin
            plan = plan_default("host log B overflow", FAIL_LOG, 1'b0);
          end
          plan.follow = FOLLOW_NONE;

          // one row write an update
          plan.writes_a = '{writes_a + (id == 49), writes_a + (id == 49)};
          plan.writes_b = '{writes_b + (id == 50), writes_b + aside_b.size()};
        end else begin
          stage_mixed(4);
          plan = plan_default($sformatf("random %0d", id), FAIL_NONE, 1'b0);
        end
      end
      51: begin
        int sets;
        sets = 1 + $urandom % 12;
        for (int i = 0; i < sets; i++) stage_nh(i + 1, $urandom);
        stage_group(6, 0);
        plan.name = "next-hop sets then group size 0";
        plan.restore_seen = 1'b1;
      end
      default: begin
        stage_mixed(5 + $urandom % 12);
        plan = plan_default($sformatf("random %0d", id), FAIL_NONE, 1'b0);
      end
    endcase

    // batch end, wrong on purpose where the row asks for it
    if (id == 28) begin
      stage_end(number, 1);
    end else if (id == 29) begin
      stage_end(number, -1);
    end else if (id == 38) begin
      stage_words.push_back(head_word(REC_BATCH_END, 3, 22'(number)));
      stage_words.push_back(32'(stage_records));
      stage_words.push_back(32'h0);
      plan = plan_default("batch end word count", FAIL_MALFORMED, 1'b0);
    end else if (id == 39) begin
      stage_clear();
      stage_words.push_back(head_word(REC_BATCH_END, 1, 22'(number)));
      plan = plan_default("lone batch end head", FAIL_MALFORMED, 1'b0);
    end else begin
      stage_end(number, 0);
    end
    main_batch = stage_take(number);

    stage_clear();
    if (plan.follow != FOLLOW_NONE) begin
      stage_mixed(2 + $urandom % 6);
      stage_end(number + 1, 0);
    end
    follow_batch = stage_take(number + 1);
    return plan;
  endfunction

  initial begin
    plan_t plan;
    int tail;
    int late_before;
    int restore_before;

    tpc_build_epoch = 1'b0;
    tpc_build_decide = 1'b0;
    tpc_build_commit = 1'b0;
    queue_stall = 1'b0;
    for (int e = 0; e < 2; e++) begin
      for (int i = 0; i < ROOT_N; i++) root_mem[e][i] = '0;
    end
    for (int i = 0; i < NH_ENTRIES; i++) begin
      nh_mem[0][i] = $urandom;
      nh_mem[1][i] = nh_mem[0][i];
    end
    for (int i = 0; i < GROUP_ENTRIES; i++) begin
      group_size_mem[0][i] = 7'($urandom);
      group_size_mem[1][i] = group_size_mem[0][i];
      for (int w = 0; w < 32; w++) group_member_mem[0][i][32*w+:32] = $urandom;
      group_member_mem[1][i] = group_member_mem[0][i];
    end

    for (int id = 0; id < PLANS + 7; id++) begin
      plan = make_plan(id);
      mark_batch(main_batch);
      expect_preset = 1'b1;

      // records waiting at reset release are taken in the first cycle
      if (id == 0) begin
        queue_push(main_batch);
        wait_cycles(4);
        @(negedge clk);
        rst_n = 1'b1;
        @(posedge clk);
        if (!build_csr_word_pop) fail_check("no record taken in the first cycle after reset");
        queue_steady = 1'b0;
      end else if (plan.follow == FOLLOW_LATE_TAIL) begin
        // the failed batch's tail arrives late and the builder keeps discarding
        tail = main_batch.words.size() - 4;
        for (int i = 0; i < tail; i++) queue_words.push_back(main_batch.words[i]);
        wait_cycles(600);
        if (build_csr_batch_state != BATCH_DISCARDING || build_tpc_failed) begin
          fail_check($sformatf("late tail: state %0d failed %0d while discarding", build_csr_batch_state,
                               build_tpc_failed));
        end
        for (int i = tail; i < main_batch.words.size(); i++) queue_words.push_back(main_batch.words[i]);
      end else begin
        queue_push(main_batch);
      end

      // a failed batch's tail is discarded up to its batch end, and the batch behind it is taken whole
      if (plan.follow == FOLLOW_RETRY || plan.follow == FOLLOW_LATE_TAIL) queue_push(follow_batch);

      // the replay must wait for read data that comes after the done
      return_late = plan.late;
      late_before = late_returns;
      restore_before = restore_cycles;
      run_batch(plan.name, main_batch, plan.commit, plan.reason, plan.prefix, follow_batch,
                plan.follow == FOLLOW_WHILE_WAITING);
      return_late = 0;
      if (plan.writes_a[0] >= 0 && !(host_writes_a inside {[plan.writes_a[0]:plan.writes_a[1]]})) begin
        fail_check($sformatf("%s: %0d row writes in host table A, want %0d to %0d", plan.name, host_writes_a,
                             plan.writes_a[0], plan.writes_a[1]));
      end
      if (plan.writes_b[0] >= 0 && !(host_writes_b inside {[plan.writes_b[0]:plan.writes_b[1]]})) begin
        fail_check($sformatf("%s: %0d row writes in host table B, want %0d to %0d", plan.name, host_writes_b,
                             plan.writes_b[0], plan.writes_b[1]));
      end
      if (host_full_case) begin
        if (build_csr_host_count_a != host_saved_count_a || build_csr_host_count_b != host_saved_count_b) begin
          fail_check($sformatf("%s: HOST_COUNT_A %0d and HOST_COUNT_B %0d after the batch, %0d and %0d before",
                               plan.name, build_csr_host_count_a, build_csr_host_count_b, host_saved_count_a,
                               host_saved_count_b));
        end
        host_restore();
        host_full_case = 1'b0;
      end
      // a failed batch is restored in state 5 first, where the participant must not see it failed
      if (plan.restore_seen && restore_cycles == restore_before) begin
        fail_check($sformatf("%s: restore not seen in state 5", plan.name));
      end
      if (plan.late > 0 && late_returns - late_before != 10) begin
        fail_check($sformatf("%s: %0d late reads", plan.name, late_returns - late_before));
      end
      number++;
      if (plan.follow != FOLLOW_NONE) begin
        if (queue_words.size() > follow_batch.words.size()) fail_check($sformatf("%s: discard stopped short",
                                                                                 plan.name));
        run_batch({plan.name, " then next"}, follow_batch, 1'($urandom), FAIL_NONE, 1'b0, none, 1'b0);
        number++;
      end
    end

    wait_cycles(20);
    if (replay_probes == 0 || replay_copies == 0) fail_check("replay never ran");
    if (errors == 0) begin
      $display("RESULT: PASS tb_build");
    end else begin
      $display("RESULT: FAIL tb_build (%0d errors)", errors);
    end
    $finish;
  end

endmodule
