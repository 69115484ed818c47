module tb_cuckoo;
  import bf_pkg::*;

  localparam int CASES = 3;
  localparam int DATA_W = 17;
  localparam int BOUND = 32;
  localparam int KEY_W_OF [CASES] = '{40, 40, HOST_A_KEY_W};
  localparam int BUCKETS_OF [CASES] = '{6, 5, 5120};
  localparam int GROUP_OF [CASES] = '{0, 8, 0};
  localparam int LATENCY_OF [CASES] = '{2, 0, 2};
  localparam int CAPACITY = 32768;
  localparam int CYCLES = 6000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;
  bit finished [CASES];

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLES) begin
      $error("watchdog");
      $finish;
    end
  end

  // slot schedule, cycle 15 of every 16
  logic [3:0] frame_q = '0;
  always @(posedge clk) frame_q <= frame_q + 4'd1;

  initial begin
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  initial begin
    wait (finished[0] && finished[1] && finished[2]);
    repeat (4) @(posedge clk);
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $error("cuckoo test failed");
    end
    $finish;
  end

  // case 2 has host table A's size at the default build, its key and its hash, and is only filled
  for (genvar c = 0; c < CASES; c++) begin : g_case
    localparam int KEY_W = KEY_W_OF[c];
    localparam logic [KEY_W-1:0] GROUP_MASK = KEY_W'({16'hffff, 24'h0});
    localparam bit FILL_ONLY = c == 2;
    localparam int BUCKETS = BUCKETS_OF[c];
    localparam int GROUP_LIMIT = GROUP_OF[c];
    localparam int HASH_LATENCY = LATENCY_OF[c];
    localparam int BUCKET_W = $clog2(BUCKETS);
    localparam int HALF_W = DATA_W + 1;
    localparam int ENTRY_W = KEY_W + 2 * HALF_W;
    localparam int ROW_W = 4 * ENTRY_W;
    localparam int SLOTS = 2 * BUCKETS * 4;

    typedef struct packed {
      logic valid;
      logic [DATA_W-1:0] data;
    } half_t;

    typedef struct packed {
      half_t half1;
      half_t half0;
      logic [KEY_W-1:0] key;
    } entry_t;



    logic shadow_epoch;
    logic op_valid;
    logic op_ready;
    logic [1:0] op_kind;
    logic [KEY_W-1:0] op_key;
    logic [DATA_W-1:0] op_data;
    logic op_way;
    logic [BUCKET_W-1:0] op_bucket;
    logic done;
    fail_reason_e done_reason;
    logic done_taken;
    logic [2:0] done_freed;
    logic idle;
    logic touch_valid;
    logic touch_way;
    logic [BUCKET_W-1:0] touch_bucket;
    logic [KEY_W-1:0] hash_key;
    logic [1:0][BUCKET_W-1:0] hash_bucket;
    logic [1:0] access_valid;
    logic [1:0] access_write;
    logic [1:0][BUCKET_W-1:0] access_bucket;
    logic [1:0][ROW_W-1:0] access_row;
    logic [1:0] access_done;
    logic [1:0] return_valid;
    logic [1:0][ROW_W-1:0] return_row;
    logic [1:0] return_uncorrectable;

    bf_build_cuckoo #(
      .KEY_W(KEY_W),
      .DATA_W(DATA_W),
      .WAYS(2),
      .BUCKETS(BUCKETS),
      .ENTRIES(4),
      .BOUND(BOUND),
      .GROUP_LIMIT(GROUP_LIMIT),
      .GROUP_MASK(GROUP_MASK),
      .HASH_LATENCY(HASH_LATENCY)
    ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .shadow_epoch(shadow_epoch),
      .op_valid(op_valid),
      .op_ready(op_ready),
      .op_kind(op_kind),
      .op_key(op_key),
      .op_data(op_data),
      .op_way(op_way),
      .op_bucket(op_bucket),
      .done(done),
      .done_reason(done_reason),
      .done_taken(done_taken),
      .done_freed(done_freed),
      .idle(idle),
      .touch_valid(touch_valid),
      .touch_way(touch_way),
      .touch_bucket(touch_bucket),
      .hash_key(hash_key),
      .hash_bucket(hash_bucket),
      .access_valid(access_valid),
      .access_write(access_write),
      .access_bucket(access_bucket),
      .access_row(access_row),
      .access_done(access_done),
      .return_valid(return_valid),
      .return_row(return_row),
      .return_uncorrectable(return_uncorrectable)
    );

    // hash, written independently of any design code
    function automatic int home(input logic [KEY_W-1:0] key, input int way);
      logic [63:0] x;
      logic [63:0] product;
      if (FILL_ONLY) return host_bucket(HOST_KEY_MAX_W'(key), HOST_A_SEED, way, BUCKETS);
      x = 64'(GROUP_LIMIT > 0 ? key & GROUP_MASK : key) ^ (way != 0 ? 64'h9E3779B97F4A7C15 : 64'hC2B2AE3D27D4EB4F);
      x ^= x >> 29;
      x *= 64'hBF58476D1CE4E5B9;
      x ^= x >> 32;
      product = 64'(x[31:0]) * 64'(BUCKETS);
      return int'(product >> 32);
    endfunction

    logic [HASH_LATENCY:0][1:0][BUCKET_W-1:0] hash_pipe;
    always_comb begin
      hash_pipe[0][0] = BUCKET_W'(home(hash_key, 0));
      hash_pipe[0][1] = BUCKET_W'(home(hash_key, 1));
    end
    for (genvar s = 1; s <= HASH_LATENCY; s++) begin : g_hash
      always @(posedge clk) hash_pipe[s] <= hash_pipe[s-1];
    end
    assign hash_bucket = hash_pipe[HASH_LATENCY];

    // table, with rows that read as uncorrectable
    entry_t table_q [2][BUCKETS][4];
    bit bad_row [2][BUCKETS];
    bit skip_slots;
    int reads_in_op;
    int writes_in_op;
    int search_reads;
    bit bad_read_in_op;

    function automatic logic [ROW_W-1:0] row_of(input int way, input int bucket);
      logic [ROW_W-1:0] row;
      for (int e = 0; e < 4; e++) begin
        row[e*ENTRY_W+:ENTRY_W] = table_q[way][bucket][e];
      end
      return row;
    endfunction

    function automatic bit in_use(input entry_t entry);
      return entry.half0.valid || entry.half1.valid;
    endfunction

    function automatic half_t half_of(input entry_t entry, input int epoch);
      return epoch != 0 ? entry.half1 : entry.half0;
    endfunction

    function automatic bit same_half(input half_t a, input half_t b);
      return a.valid == b.valid && (!a.valid || a.data == b.data);
    endfunction

    function automatic bit same_entry(input entry_t a, input entry_t b);
      return a.key == b.key && same_half(a.half0, b.half0) && same_half(a.half1, b.half1);
    endfunction

    // reference model: both halves of every key in use
    half_t model [logic [KEY_W-1:0]][2];
    half_t prior [logic [KEY_W-1:0]][2];
    logic [KEY_W-1:0] current_key;
    bit current_sync;

    // bank ports
    int pending [2];
    logic [ROW_W-1:0] pending_row [2];
    bit pending_bad [2];
    bit skip [2];

    always_comb begin
      for (int w = 0; w < 2; w++) begin
        access_done[w] = rst_n && frame_q == 4'd15 && access_valid[w] && !skip[w];
      end
    end

    always @(posedge clk) begin
      return_valid <= '0;
      for (int w = 0; w < 2; w++) begin
        if (frame_q == 4'd14) begin
          skip[w] <= skip_slots && $urandom_range(3) == 0;
        end
        if (pending[w] > 0) begin
          pending[w] <= pending[w] - 1;
          if (pending[w] == 1) begin
            return_valid[w] <= 1'b1;
            return_row[w] <= pending_row[w];
            return_uncorrectable[w] <= pending_bad[w];
          end
        end
        if (access_done[w] && !access_write[w]) begin
          reads_in_op++;
          pending[w] <= $urandom_range(14, 1);
          pending_row[w] <= row_of(w, int'(access_bucket[w]));
          pending_bad[w] <= bad_row[w][access_bucket[w]];
          if (bad_row[w][access_bucket[w]]) begin
            bad_read_in_op = 1'b1;
          end
        end
      end
      for (int w = 0; w < 2; w++) begin
        if (access_done[w] && access_write[w]) begin
          writes_in_op++;
          check_write(w, int'(access_bucket[w]), access_row[w]);
        end
      end
    end

    initial begin
      pending = '{0, 0};
      skip = '{0, 0};
      skip_slots = 1'b0;
      for (int w = 0; w < 2; w++) begin
        for (int b = 0; b < BUCKETS; b++) begin
          bad_row[w][b] = 1'b0;
          for (int e = 0; e < 4; e++) begin
            table_q[w][b][e] = '0;
            table_q[w][b][e].key = KEY_W'({$urandom, $urandom});
          end
        end
      end
    end

    function automatic int count_copies(input entry_t entry, input int way, input int bucket, input int slot);
      int copies;
      copies = 0;
      for (int w = 0; w < 2; w++) begin
        for (int b = 0; b < BUCKETS; b++) begin
          for (int s = 0; s < 4; s++) begin
            if (!(w == way && b == bucket && s == slot) && same_entry(table_q[w][b][s], entry)) begin
              copies++;
            end
          end
        end
      end
      return copies;
    endfunction

    // a row write may change shadow halves, fill free slots, or replace an entry that
    // already has an identical copy elsewhere
    task automatic check_write(input int way, input int bucket, input logic [ROW_W-1:0] row);
      entry_t old_entry;
      entry_t new_entry;
      int copies;
      int active;
      active = !shadow_epoch;
      for (int e = 0; e < 4 && !FILL_ONLY; e++) begin
        old_entry = table_q[way][bucket][e];
        new_entry = entry_t'(row[e*ENTRY_W+:ENTRY_W]);
        if (in_use(new_entry) && home(new_entry.key, way) != bucket) begin
          $error("case %0d: key %h written to way %0d bucket %0d, not its home", c, new_entry.key, way, bucket);
          errors++;
        end
        if (same_entry(old_entry, new_entry)) begin
          continue;
        end
        if (!in_use(old_entry)) begin
          if (in_use(new_entry) && half_of(new_entry, active).valid && count_copies(new_entry, way, bucket, e) == 0) begin
            $error("case %0d: key %h placed with a valid active half that exists nowhere else", c, new_entry.key);
            errors++;
          end
          continue;
        end
        if (new_entry.key == old_entry.key) begin
          if (!same_half(half_of(old_entry, active), half_of(new_entry, active))) begin
            $error("case %0d: active half of key %h changed in place", c, old_entry.key);
            errors++;
          end
          continue;
        end
        copies = count_copies(old_entry, way, bucket, e);
        if (copies == 0) begin
          $error("case %0d: entry of key %h overwritten at way %0d bucket %0d slot %0d before it was copied",
                 c, old_entry.key, way, bucket, e);
          errors++;
        end
      end
      for (int e = 0; e < 4; e++) begin
        table_q[way][bucket][e] = entry_t'(row[e*ENTRY_W+:ENTRY_W]);
      end
      if (!FILL_ONLY) check_findable();
    endtask

    // every key keeps its answer in both epochs while an op runs, and every hit on one key agrees
    task automatic check_findable();
      logic [KEY_W-1:0] key;

      // associative arrays are walked with first and next, because foreach over them did not
      // build under Verilator with loops unrolled
      if (prior.first(key)) begin
        do begin
            for (int epoch = 0; epoch < 2; epoch++) begin
              half_t seen;
              int hits;
              bit exempt;
              hits = 0;
              seen = '0;
              for (int w = 0; w < 2; w++) begin
                int b;
                b = home(key, w);
                for (int s = 0; s < 4; s++) begin
                  if (in_use(table_q[w][b][s]) && table_q[w][b][s].key == key &&
                      half_of(table_q[w][b][s], epoch).valid) begin
                    if (hits > 0 && !same_half(seen, half_of(table_q[w][b][s], epoch))) begin
                      $error("case %0d: two hits on key %h in epoch %0d disagree", c, key, epoch);
                      errors++;
                    end
                    seen = half_of(table_q[w][b][s], epoch);
                    hits++;
                  end
                end
              end
              exempt = current_sync ? epoch == int'(shadow_epoch) : key == current_key;
              if (!exempt && !same_half(hits > 0 ? seen : '0, prior[key][epoch])) begin
                $error("case %0d: key %h in epoch %0d reads %0d/%h, expected %0d/%h", c, key, epoch,
                       hits > 0, seen.data, prior[key][epoch].valid, prior[key][epoch].data);
                errors++;
              end
            end
        end while (prior.next(key));
      end
    endtask

    // whole table against the model between ops
    task automatic check_table(input string where);
      int found [logic [KEY_W-1:0]];
      logic [KEY_W-1:0] key;
      for (int w = 0; w < 2; w++) begin
        for (int b = 0; b < BUCKETS; b++) begin
          for (int s = 0; s < 4; s++) begin
            entry_t entry;
            entry = table_q[w][b][s];
            if (!in_use(entry)) continue;
            if (home(entry.key, w) != b) begin
              $error("case %0d %s: key %h outside its home buckets", c, where, entry.key);
              errors++;
            end
            if (!model.exists(entry.key)) begin
              $error("case %0d %s: key %h in the table, not in the model", c, where, entry.key);
              errors++;
              continue;
            end
            if (!same_half(entry.half0, model[entry.key][0]) || !same_half(entry.half1, model[entry.key][1])) begin
              $error("case %0d %s: key %h holds %0d/%h %0d/%h, model %0d/%h %0d/%h", c, where, entry.key,
                     entry.half0.valid, entry.half0.data, entry.half1.valid, entry.half1.data,
                     model[entry.key][0].valid, model[entry.key][0].data,
                     model[entry.key][1].valid, model[entry.key][1].data);
              errors++;
            end
            found[entry.key] = found.exists(entry.key) ? found[entry.key] + 1 : 1;
          end
        end
      end
      if (model.first(key)) begin
        do begin
            if (!found.exists(key) || found[key] != 1) begin
              $error("case %0d %s: key %h found %0d times", c, where, key, found.exists(key) ? found[key] : 0);
              errors++;
            end
        end while (model.next(key));
      end
    endtask

    // ops
    bit touched [2][BUCKETS];
    int stat_bound;
    int stat_group;
    int stat_moves;
    int stat_longest;
    int stat_uncorrectable;
    int stat_delete_freed;

    task automatic run_op(input logic [1:0] kind, input logic [KEY_W-1:0] key, input logic [DATA_W-1:0] data,
                          input int way, input int bucket, output fail_reason_e reason, output bit taken,
                          output int freed);
      if (!FILL_ONLY) prior = model;
      current_key = key;
      current_sync = kind == 2'd2;
      reads_in_op = 0;
      writes_in_op = 0;
      bad_read_in_op = 1'b0;
      @(negedge clk);
      op_valid = 1'b1;
      op_kind = kind;
      op_key = key;
      op_data = data;
      op_way = way[0];
      op_bucket = BUCKET_W'(bucket);
      while (!op_ready) @(negedge clk);
      @(negedge clk);
      op_valid = 1'b0;
      op_key = KEY_W'({$urandom, $urandom});
      while (!done) @(negedge clk);
      reason = done_reason;
      taken = done_taken;
      freed = int'(done_freed);
      // a kick chain of n moves reads both rows of every move and the home row once more
      search_reads = (writes_in_op > 1) ? reads_in_op - 2 * (writes_in_op - 1) - 1 : reads_in_op;
      if (search_reads > BOUND || search_reads < 0) begin
        $error("case %0d: op spent %0d bucket reads in its search, %0d in all", c, search_reads, reads_in_op);
        errors++;
      end
      if (bad_read_in_op != (reason == FAIL_UNCORRECTABLE)) begin
        $error("case %0d: uncorrectable read %0d, reason %0d", c, bad_read_in_op, reason);
        errors++;
      end
    endtask

    function automatic int group_count(input logic [KEY_W-1:0] key);
      int count;
      count = 0;
      foreach (model[k]) begin
        if (((k ^ key) & GROUP_MASK) == '0) count++;
      end
      return count;
    endfunction

    task automatic set_key(input logic [KEY_W-1:0] key, input logic [DATA_W-1:0] data, input bit bound_allowed);
      fail_reason_e reason;
      bit taken;
      int freed;
      bit present;
      bit group_full;
      present = model.exists(key);
      group_full = !present && GROUP_LIMIT > 0 && group_count(key) >= GROUP_LIMIT;
      run_op(2'd0, key, data, 0, 0, reason, taken, freed);
      if (reason == FAIL_UNCORRECTABLE) begin
        stat_uncorrectable++;
      end else if (group_full) begin
        if (reason != FAIL_CUCKOO_GROUP || writes_in_op != 0) begin
          $error("case %0d: key %h over the group limit gave reason %0d with %0d writes", c, key, reason,
                 writes_in_op);
          errors++;
        end
        stat_group++;
      end else if (reason == FAIL_CUCKOO) begin
        stat_bound++;
        if (present || !bound_allowed || writes_in_op != 0) begin
          $error("case %0d: bound reached for key %h (present %0d, load %0d of %0d, %0d writes)", c, key,
                 present, model.num(), SLOTS, writes_in_op);
          errors++;
        end
      end else if (reason != FAIL_NONE) begin
        $error("case %0d: set of key %h failed with reason %0d", c, key, reason);
        errors++;
      end else begin
        if (!present) begin
          model[key][0] = '0;
          model[key][1] = '0;
        end
        model[key][shadow_epoch] = '{valid: 1'b1, data: data};
        if (taken != !present) begin
          $error("case %0d: set of key %h reports taken %0d", c, key, taken);
          errors++;
        end
        if (writes_in_op > 1) begin
          stat_moves += writes_in_op - 1;
          if (writes_in_op - 1 > stat_longest) stat_longest = writes_in_op - 1;
        end
      end
      if (!FILL_ONLY) check_table("after set");
    endtask

    task automatic delete_key(input logic [KEY_W-1:0] key);
      fail_reason_e reason;
      bit taken;
      int freed;
      run_op(2'd1, key, '0, 0, 0, reason, taken, freed);
      if (reason == FAIL_UNCORRECTABLE) begin
        stat_uncorrectable++;
      end else if (reason != FAIL_NONE || taken) begin
        $error("case %0d: delete of key %h gave reason %0d taken %0d", c, key, reason, taken);
        errors++;
      end else if (model.exists(key)) begin
        model[key][shadow_epoch].valid = 1'b0;
        if (freed != int'(!model[key][!shadow_epoch].valid)) begin
          $error("case %0d: delete of key %h freed %0d entries", c, key, freed);
          errors++;
        end
        if (!model[key][!shadow_epoch].valid) begin
          model.delete(key);
          stat_delete_freed++;
        end
      end else if (freed != 0) begin
        $error("case %0d: delete of absent key %h freed %0d entries", c, key, freed);
        errors++;
      end
      check_table("after delete");
    endtask

    // replay of the touched rows, after a flip or for an abort
    task automatic finish_batch(input bit commit);
      fail_reason_e reason;
      bit taken;
      int freed;
      int dropped;
      int freed_total;
      logic [KEY_W-1:0] keys [$];
      logic [KEY_W-1:0] key;
      @(negedge clk);
      if (commit) begin
        shadow_epoch = !shadow_epoch;
      end
      dropped = 0;
      freed_total = 0;
      if (model.first(key)) begin
        do keys.push_back(key);
        while (model.next(key));
      end
      foreach (keys[i]) begin
        model[keys[i]][shadow_epoch] = model[keys[i]][!shadow_epoch];
        if (!model[keys[i]][0].valid && !model[keys[i]][1].valid) begin
          model.delete(keys[i]);
          dropped++;
        end
      end
      for (int w = 0; w < 2; w++) begin
        for (int b = 0; b < BUCKETS; b++) begin
          if (!touched[w][b]) continue;
          touched[w][b] = 1'b0;
          run_op(2'd2, '0, '0, w, b, reason, taken, freed);
          if (reason != FAIL_NONE || taken) begin
            $error("case %0d: sync of way %0d bucket %0d gave reason %0d taken %0d", c, w, b, reason, taken);
            errors++;
          end
          freed_total += freed;
        end
      end
      if (freed_total != dropped) begin
        $error("case %0d: syncs freed %0d entries, the model dropped %0d", c, freed_total, dropped);
        errors++;
      end
      check_table(commit ? "after commit" : "after abort");
    endtask

    always @(posedge clk) begin
      if (touch_valid) begin
        touched[touch_way][touch_bucket] = 1'b1;
      end
    end

    int table_in_use;

    task automatic check_count();
      table_in_use = 0;
      for (int w = 0; w < 2; w++)
        for (int b = 0; b < BUCKETS; b++)
          for (int s = 0; s < 4; s++)
            if (in_use(table_q[w][b][s])) table_in_use++;
      if (table_in_use != model.num()) begin
        $error("case %0d: %0d entries in use, model holds %0d", c, table_in_use, model.num());
        errors++;
      end
    endtask

    function automatic logic [KEY_W-1:0] random_key(input int groups);
      logic [KEY_W-1:0] key;
      key = KEY_W'({$urandom, $urandom});
      if (groups > 0) begin
        key[KEY_W-1-:16] = 16'($urandom_range(groups - 1));
      end
      return key;
    endfunction

    function automatic logic [KEY_W-1:0] model_key();
      logic [KEY_W-1:0] keys [$];
      logic [KEY_W-1:0] key;
      int pick;
      if (model.first(key)) begin
        do keys.push_back(key);
        while (model.next(key));
      end
      pick = $urandom_range(keys.size() - 1);
      return keys[pick];
    endfunction

    // random batches of sets, changes and deletes, each committed or aborted
    task automatic random_batches(input int batches, input int target, input int groups);
      for (int n = 0; n < batches; n++) begin
        int ops;
        ops = $urandom_range(20, 4);
        for (int i = 0; i < ops; i++) begin
          int roll;
          roll = $urandom_range(99);
          if (model.num() > 0 && roll < 25) begin
            set_key(model_key(), DATA_W'($urandom), 1'b0);
          end else if (model.num() > 0 && roll < 40 + (model.num() > target ? 30 : 0)) begin
            delete_key(model_key());
          end else if (roll < 45) begin
            delete_key(random_key(groups));
          end else begin
            set_key(random_key(groups), DATA_W'($urandom), GROUP_LIMIT > 0 || 2 * model.num() >= SLOTS);
          end
        end
        finish_batch($urandom_range(3) != 0);
        check_count();
      end
    endtask

    // table full: an insert finds no free slot on any path and must move nothing
    task automatic fill_to_bound();
      int attempts;
      attempts = 0;
      while (model.num() < SLOTS && attempts < 4 * SLOTS) begin
        set_key(random_key(0), DATA_W'($urandom), 1'b1);
        attempts++;
      end
      finish_batch(1'b1);
      repeat (4) begin
        int bound_before;
        bound_before = stat_bound;
        set_key(random_key(0), DATA_W'($urandom), 1'b1);
        if (model.num() == SLOTS && stat_bound == bound_before) begin
          $error("case %0d: insert into a full table did not fail at the bound", c);
          errors++;
        end
      end
    endtask

    // group limit in detail: a deleted entry keeps its slot until the replay
    task automatic group_limit();
      logic [KEY_W-1:0] keys [$];
      logic [KEY_W-1:0] key;
      int limit_before;
      while (model.num() > 0) begin
        delete_key(model_key());
        finish_batch(1'b1);
      end
      for (int i = 0; i < GROUP_LIMIT; i++) begin
        key = random_key(1);
        while (model.exists(key)) key = random_key(1);
        keys.push_back(key);
        set_key(key, DATA_W'(i), 1'b0);
      end
      limit_before = stat_group;
      set_key(keys[GROUP_LIMIT-1], DATA_W'(9), 1'b0);
      set_key(random_key(1), DATA_W'(1), 1'b0);
      delete_key(keys[0]);
      set_key(random_key(1), DATA_W'(2), 1'b0);
      finish_batch(1'b1);
      delete_key(keys[1]);
      set_key(random_key(1), DATA_W'(3), 1'b0);
      finish_batch(1'b1);
      set_key(random_key(1), DATA_W'(4), 1'b0);
      finish_batch(1'b1);
      if (stat_group != limit_before + 2) begin
        $error("case %0d: %0d group-limit failures, expected 2", c, stat_group - limit_before);
        errors++;
      end
    endtask

    // the rated load of host table A, random IPv4 and IPv6 host keys, no failure allowed
    task automatic fill_capacity();
      while (model.num() < CAPACITY) begin
        logic [KEY_W-1:0] key;
        logic [127:0] address;
        bit family;
        family = $urandom_range(3) == 0;
        address = {$urandom, $urandom, $urandom, $urandom};
        if (!family) address[127:32] = '0;
        key = KEY_W'({VRF_IDX_W'($urandom), family, address});
        if (model.exists(key)) continue;
        set_key(key, DATA_W'($urandom), 1'b0);
        if (stat_bound > 0) break;
      end
      check_table("at the rated load");
      if (stat_bound != 0) begin
        $error("case %0d: an insert failed at the bound below the rated load", c);
        errors++;
      end
      finish_batch(1'b1);
      $display("MEASURE capacity host: %0d keys in %0d entries (%0d %%), %0d moves, longest chain %0d, %0d bound failures, every key found once in both epochs after the commit",
               model.num(), SLOTS, 100 * model.num() / SLOTS, stat_moves, stat_longest, stat_bound);
    endtask

    // uncorrectable rows fail the op that reads them and leave every key as it was
    task automatic uncorrectable_rows();
      for (int n = 0; n < 12; n++) begin
        int w;
        int b;
        w = $urandom_range(1);
        b = $urandom_range(BUCKETS - 1);
        bad_row[w][b] = 1'b1;
        repeat (3) begin
          if (model.num() > 0 && $urandom_range(1)) begin
            set_key(model_key(), DATA_W'($urandom), 1'b1);
          end else begin
            set_key(random_key(0), DATA_W'($urandom), 1'b1);
          end
        end
        bad_row[w][b] = 1'b0;
        finish_batch($urandom_range(1));
      end
    endtask

    initial begin
      op_valid = 1'b0;
      op_kind = '0;
      op_key = '0;
      op_data = '0;
      op_way = 1'b0;
      op_bucket = '0;
      shadow_epoch = 1'b1;
      stat_bound = 0;
      stat_group = 0;
      stat_moves = 0;
      stat_longest = 0;
      stat_uncorrectable = 0;
      stat_delete_freed = 0;
      current_sync = 1'b0;
      for (int w = 0; w < 2; w++)
        for (int b = 0; b < BUCKETS; b++)
          touched[w][b] = 1'b0;
      wait (rst_n);
      repeat (20) @(posedge clk);

      // the host table's capacity alone, for a run at the full size
      if ($test$plusargs("capacity_only") && !FILL_ONLY) begin
        finished[c] = 1'b1;
      end else if (FILL_ONLY) begin
        fill_capacity();
      end else if (GROUP_LIMIT == 0) begin
        random_batches(20, SLOTS / 3, 0);
        skip_slots = 1'b1;
        random_batches(60, SLOTS * 9 / 10, 0);
        skip_slots = 1'b0;
        uncorrectable_rows();
        fill_to_bound();
        random_batches(20, SLOTS / 2, 0);
        if (stat_longest < 3 || stat_bound == 0 || stat_uncorrectable == 0 || stat_delete_freed == 0) begin
          $error("case %0d: longest kick chain %0d, %0d bound failures, %0d uncorrectable, %0d deletes freeing", c,
                 stat_longest, stat_bound, stat_uncorrectable, stat_delete_freed);
          errors++;
        end
      end else begin
        group_limit();
        random_batches(80, SLOTS * 8 / 10, 4);
        if (stat_group < 5) begin
          $error("case %0d: only %0d group-limit failures", c, stat_group);
          errors++;
        end
      end
      if (!FILL_ONLY) $display("case %0d: %0d keys, %0d moves, longest chain %0d, %0d bound, %0d group, %0d uncorrectable", c,
               model.num(), stat_moves, stat_longest, stat_bound, stat_group, stat_uncorrectable);
      finished[c] = 1'b1;
    end
  end

endmodule
