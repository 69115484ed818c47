module tb_host;
  import bf_pkg::*;

  // the scrub cases wait for whole passes, which grow with the table
  localparam int CYCLES = 400000 + 160 * (HOST_A_BUCKETS + HOST_B_BUCKETS);
  localparam int HALF_W = HOST_DATA_W + 1;
  localparam int ENTRY_A_W = HOST_A_KEY_W + 2 * HALF_W;
  localparam int ENTRY_B_W = HOST_B_KEY_W + 2 * HALF_W;
  localparam int CODE_A_W = (HOST_A_ROW_W + 63) / 64 * 72;
  localparam int CODE_B_W = (HOST_B_ROW_W + 63) / 64 * 72;
  localparam int RESULT_DELAY = 24;
  localparam int POOL = 240;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLES) begin
      $error("watchdog");
      $finish;
    end
  end

  logic host_init_done;
  token_t key_host_token_c1;
  request_t key_host_req_c1;
  host_result_t host_nh_result_c25;
  host_a_access_t build_host_a_access;
  host_a_return_t host_build_a_return;
  host_b_access_t build_host_b_access;
  host_b_return_t host_build_b_return;
  mem_error_t host_csr_corrected;
  logic [HOST_EVENTS_W-1:0] host_csr_corrected_count;
  mem_error_t host_csr_uncorrectable;
  logic [HOST_EVENTS_W-1:0] host_csr_uncorrectable_count;
  logic scrub_enable;
  logic [1:0] host_passes_begin;

  bf_host dut (
    .clk(clk),
    .rst_n(rst_n),
    .host_init_done(host_init_done),
    .key_host_token_c1(key_host_token_c1),
    .key_host_req_c1(key_host_req_c1),
    .host_nh_result_c25(host_nh_result_c25),
    .build_host_a_access(build_host_a_access),
    .host_build_a_return(host_build_a_return),
    .build_host_b_access(build_host_b_access),
    .host_build_b_return(host_build_b_return),
    .csr_host_scrub_enable(scrub_enable),
    .host_passes_begin(host_passes_begin),
    .host_csr_corrected(host_csr_corrected),
    .host_csr_corrected_count(host_csr_corrected_count),
    .host_csr_uncorrectable(host_csr_uncorrectable),
    .host_csr_uncorrectable_count(host_csr_uncorrectable_count)
  );

  typedef struct packed {
    logic valid;
    logic ecmp;
    logic [NH_W-1:0] index;
  } half_t;

  // table contents as written, and the error stored over each row (0 none, 1 single, 2 double)
  logic [HOST_A_ROW_W-1:0] rows_a [2][HOST_A_BUCKETS];
  logic [HOST_B_ROW_W-1:0] rows_b [2][HOST_B_BUCKETS];
  int bad_a [2][HOST_A_BUCKETS];
  int bad_b [2][HOST_B_BUCKETS];

  // lookup keys with the buckets the builder's hash port gave for them
  typedef struct {
    logic [VRF_IDX_W-1:0] vrf;
    logic family;
    logic [ADDR_W-1:0] addr;
    int bucket_a [2];
    int bucket_b [2];
  } probe_key_t;

  probe_key_t pool [$];

  function automatic logic [HOST_A_KEY_W-1:0] key_a(input logic [VRF_IDX_W-1:0] vrf, input logic family,
                                                    input logic [ADDR_W-1:0] addr);
    return {vrf, family, family ? addr : {96'b0, addr[31:0]}};
  endfunction

  function automatic logic [ADDR_W-1:0] prefix_mask(input int length);
    logic [ADDR_W-1:0] mask;
    for (int i = 0; i < ADDR_W; i++) mask[i] = i >= ADDR_W - length;
    return mask;
  endfunction

  function automatic half_t half_of(input logic [ENTRY_B_W-1:0] entry, input int key_w, input int epoch);
    return half_t'(entry[key_w+epoch*HALF_W+:HALF_W]);
  endfunction

  // expected answer, scanning whole tables rather than the hashed buckets
  function automatic host_result_t expected(input probe_key_t k, input logic epoch);
    host_result_t result;
    logic [HOST_A_KEY_W-1:0] wanted;
    int best;
    result = '0;
    wanted = key_a(k.vrf, k.family, k.addr);
    for (int w = 0; w < 2; w++) begin
      if (bad_a[w][k.bucket_a[w]] == 2) result.uncorrectable = 1'b1;
      if (k.family && bad_b[w][k.bucket_b[w]] == 2) result.uncorrectable = 1'b1;
    end
    if (result.uncorrectable) return result;
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < HOST_A_BUCKETS; b++) begin
        for (int e = 0; e < HOST_ENTRIES; e++) begin
          logic [ENTRY_A_W-1:0] entry;
          half_t half;
          entry = rows_a[w][b][e*ENTRY_A_W+:ENTRY_A_W];
          half = half_t'(entry[HOST_A_KEY_W+int'(epoch)*HALF_W+:HALF_W]);
          if (entry[HOST_A_KEY_W-1:0] == wanted && half.valid) begin
            result.hit = 1'b1;
            result.source = SRC_HOST_A;
            result.length = k.family ? 8'd128 : 8'd32;
            result.ecmp = half.ecmp;
            result.index = half.index;
          end
        end
      end
    end
    if (result.hit || !k.family) return result;
    best = -1;
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < HOST_B_BUCKETS; b++) begin
        for (int e = 0; e < HOST_ENTRIES; e++) begin
          logic [ENTRY_B_W-1:0] entry;
          logic [HOST_B_KEY_W-1:0] key;
          half_t half;
          int length;
          entry = rows_b[w][b][e*ENTRY_B_W+:ENTRY_B_W];
          key = entry[HOST_B_KEY_W-1:0];
          half = half_t'(entry[HOST_B_KEY_W+int'(epoch)*HALF_W+:HALF_W]);
          length = int'(key[PLEN_W-1:0]);
          if (half.valid && key[HOST_B_KEY_W-1-:VRF_IDX_W] == k.vrf &&
              (key[PLEN_W+:ADDR_W] & prefix_mask(length)) == (k.addr & prefix_mask(length)) && length > best) begin
            best = length;
            result.hit = 1'b1;
            result.source = SRC_HOST_B;
            result.length = 8'(length);
            result.ecmp = half.ecmp;
            result.index = half.index;
          end
        end
      end
    end
    return result;
  endfunction

  // frame and lookups
  logic [3:0] frame_q;
  bit lookups_on;
  int lookup_pick [$];
  int lookup_at [int];
  logic lookup_epoch [int];
  host_result_t expect_at [int];
  int expected_corrected;
  int expected_uncorrectable;
  int seen_corrected;
  int seen_uncorrectable;
  int lookups_checked;
  int hits_a;
  int hits_b;
  int uncorrectable_results;
  int where_checked;

  // reports due three cycles after the read, the highest table and way named
  mem_error_t corrected_due [int];
  mem_error_t uncorrectable_due [int];
  int corrected_rank [int];
  int uncorrectable_rank [int];

  // the scrub cases count on their own
  bit scrub_phase;
  int scrub_corrected;
  int scrub_uncorrectable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else begin
      frame_q <= frame_q + 4'd1;
    end
  end

  always @(posedge clk) begin
    probe_key_t k;

    // result of the lookup whose first cycle was 24 cycles ago
    if (rst_n) begin
      host_result_t want;
      want = expect_at.exists(cycle - RESULT_DELAY) ? expect_at[cycle - RESULT_DELAY] : '0;
      if (host_nh_result_c25 != want) begin
        $error("cycle %0d: result hit %0d unc %0d src %0d len %0d nh %0d/%h, expected hit %0d unc %0d src %0d len %0d nh %0d/%h",
               cycle, host_nh_result_c25.hit, host_nh_result_c25.uncorrectable, host_nh_result_c25.source,
               host_nh_result_c25.length, host_nh_result_c25.ecmp, host_nh_result_c25.index, want.hit,
               want.uncorrectable, want.source, want.length, want.ecmp, want.index);
        errors++;
      end
      if (expect_at.exists(cycle - RESULT_DELAY)) begin
        lookups_checked++;
        if (want.hit && want.source == SRC_HOST_A) hits_a++;
        if (want.hit && want.source == SRC_HOST_B) hits_b++;
        if (want.uncorrectable) uncorrectable_results++;
        expect_at.delete(cycle - RESULT_DELAY);
      end
    end

    // rows are read in the lookup's fourth cycle
    if (lookup_at.exists(cycle - 3)) begin
      k = pool[lookup_at[cycle - 3]];
      expect_at[cycle - 3] = expected(k, lookup_epoch[cycle - 3]);
      for (int w = 0; w < 2; w++) begin
        note_read(1'b0, w, k.bucket_a[w], bad_a[w][k.bucket_a[w]]);
        if (k.family) note_read(1'b1, w, k.bucket_b[w], bad_b[w][k.bucket_b[w]]);
      end
      lookup_at.delete(cycle - 3);
      lookup_epoch.delete(cycle - 3);
    end

    // builder rows land at the end of the slot
    for (int w = 0; w < 2; w++) begin
      if (host_build_a_return.done[w]) begin
        if (build_host_a_access.write[w]) begin
          rows_a[w][build_host_a_access.bucket[w]] = build_host_a_access.row[w];
          bad_a[w][build_host_a_access.bucket[w]] = 0;
        end else begin
          note_read(1'b0, w, int'(build_host_a_access.bucket[w]), bad_a[w][build_host_a_access.bucket[w]]);
        end
      end
      if (host_build_b_return.done[w]) begin
        if (build_host_b_access.write[w]) begin
          rows_b[w][build_host_b_access.bucket[w]] = build_host_b_access.row[w];
          bad_b[w][build_host_b_access.bucket[w]] = 0;
        end else begin
          note_read(1'b1, w, int'(build_host_b_access.bucket[w]), bad_b[w][build_host_b_access.bucket[w]]);
        end
      end
    end

    // error reports
    if (rst_n && !scrub_phase) seen_corrected += int'(host_csr_corrected_count);
    if (rst_n && !scrub_phase) seen_uncorrectable += int'(host_csr_uncorrectable_count);
    if (rst_n && scrub_phase) scrub_corrected += int'(host_csr_corrected_count);
    if (rst_n && scrub_phase) scrub_uncorrectable += int'(host_csr_uncorrectable_count);
    if (rst_n && !scrub_phase) begin
      mem_error_t want_corrected;
      mem_error_t want_uncorrectable;
      want_corrected = corrected_due.exists(cycle - 3) ? corrected_due[cycle - 3] : '0;
      want_uncorrectable = uncorrectable_due.exists(cycle - 3) ? uncorrectable_due[cycle - 3] : '0;
      if (host_csr_corrected != want_corrected || host_csr_uncorrectable != want_uncorrectable) begin
        $error("cycle %0d: reports %p and %p, expected %p and %p", cycle, host_csr_corrected,
               host_csr_uncorrectable, want_corrected, want_uncorrectable);
        errors++;
      end
      if (want_corrected.valid || want_uncorrectable.valid) where_checked++;
      corrected_due.delete(cycle - 3);
      uncorrectable_due.delete(cycle - 3);
      corrected_rank.delete(cycle - 3);
      uncorrectable_rank.delete(cycle - 3);
    end
    if (rst_n && scrub_phase) begin
      if (host_csr_corrected.valid && scrub_bad(host_csr_corrected) != 1) begin
        $error("cycle %0d: scrub report %p names a row without a single error", cycle, host_csr_corrected);
        errors++;
      end
      if (host_csr_uncorrectable.valid && scrub_bad(host_csr_uncorrectable) != 2) begin
        $error("cycle %0d: scrub report %p names a row without a double error", cycle, host_csr_uncorrectable);
        errors++;
      end
    end
    if (rst_n && host_csr_corrected.valid != (host_csr_corrected_count != 0)) begin
      $error("corrected report and count disagree");
      errors++;
    end

    // next lookup, never in the slot cycle
    key_host_token_c1 <= '0;
    if (rst_n && frame_q == 4'd14) begin
      key_host_token_c1.slot <= 1'b1;
    end else if (rst_n && lookups_on && pool.size() > 0 && $urandom_range(9) != 0) begin
      int pick;
      logic epoch;
      pick = $urandom_range(pool.size() - 1);
      epoch = 1'($urandom);
      k = pool[pick];
      key_host_token_c1.valid <= 1'b1;
      key_host_token_c1.epoch <= epoch;
      key_host_token_c1.vrf <= VRF_W'({$urandom} << VRF_IDX_W) | VRF_W'(k.vrf);
      key_host_token_c1.family <= k.family;
      key_host_req_c1 <= request_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                     $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      key_host_req_c1.dst_addr <= k.family ? k.addr : {{3{$urandom}}, k.addr[31:0]};
      lookup_at[cycle + 1] = pick;
      lookup_epoch[cycle + 1] = epoch;
    end
  end

  // a host row's address is its bucket with bit 16 for way 1, and table B way 1 ranks highest
  function automatic mem_error_t row_report(input bit table_b, input int way, input int bucket);
    mem_error_t report;
    report.valid = 1'b1;
    report.table_id = table_b ? 4'd9 : 4'd8;
    report.addr = 28'(bucket) | (28'(way) << 16);
    return report;
  endfunction

  task automatic note_read(input bit table_b, input int way, input int bucket, input int bad);
    int rank;
    rank = 2 * int'(table_b) + way;
    if (bad == 1) begin
      expected_corrected++;
      if (!corrected_rank.exists(cycle) || corrected_rank[cycle] < rank) begin
        corrected_rank[cycle] = rank;
        corrected_due[cycle] = row_report(table_b, way, bucket);
      end
    end
    if (bad == 2) begin
      expected_uncorrectable++;
      if (!uncorrectable_rank.exists(cycle) || uncorrectable_rank[cycle] < rank) begin
        uncorrectable_rank[cycle] = rank;
        uncorrectable_due[cycle] = row_report(table_b, way, bucket);
      end
    end
  endtask

  function automatic int scrub_bad(input mem_error_t report);
    int way;
    int bucket;
    way = int'(report.addr[16]);
    bucket = int'(report.addr[15:0]);
    if (report.addr[27:17] != '0) return -1;
    if (report.table_id == 4'd8 && bucket < HOST_A_BUCKETS) return bad_a[way][bucket];
    if (report.table_id == 4'd9 && bucket < HOST_B_BUCKETS) return bad_b[way][bucket];
    return -1;
  endfunction

  // builder port
  task automatic hash_of(inout probe_key_t k);
    @(negedge clk);
    build_host_a_access.hash_key = key_a(k.vrf, k.family, k.addr);
    build_host_b_access.hash_key = {k.vrf, k.addr, PLEN_W'($urandom)};
    repeat (3) @(negedge clk);
    for (int w = 0; w < 2; w++) begin
      k.bucket_a[w] = int'(host_build_a_return.hash_bucket[w]);
      k.bucket_b[w] = int'(host_build_b_return.hash_bucket[w]);
      if (k.bucket_a[w] >= HOST_A_BUCKETS || k.bucket_b[w] >= HOST_B_BUCKETS) begin
        $error("hash gave bucket %0d / %0d", k.bucket_a[w], k.bucket_b[w]);
        errors++;
        k.bucket_a[w] = 0;
        k.bucket_b[w] = 0;
      end
    end
  endtask

  task automatic access(input bit table_b, input int way, input bit write, input int bucket,
                        input logic [HOST_B_ROW_W-1:0] row);
    int waited;
    @(negedge clk);
    if (table_b) begin
      build_host_b_access.valid[way] = 1'b1;
      build_host_b_access.write[way] = write;
      build_host_b_access.bucket[way] = HOST_B_BUCKET_W'(bucket);
      build_host_b_access.row[way] = row;
    end else begin
      build_host_a_access.valid[way] = 1'b1;
      build_host_a_access.write[way] = write;
      build_host_a_access.bucket[way] = HOST_A_BUCKET_W'(bucket);
      build_host_a_access.row[way] = HOST_A_ROW_W'(row);
    end
    waited = 0;
    while (!(table_b ? host_build_b_return.done[way] : host_build_a_return.done[way])) begin
      @(negedge clk);
      waited++;
    end
    if (waited > 16) begin
      $error("builder access waited %0d cycles for the slot", waited);
      errors++;
    end
    @(negedge clk);
    build_host_a_access.valid = '0;
    build_host_b_access.valid = '0;
    if (!write) begin
      logic [HOST_B_ROW_W-1:0] want;
      int bad;
      bad = table_b ? bad_b[way][bucket] : bad_a[way][bucket];
      want = table_b ? rows_b[way][bucket] : HOST_B_ROW_W'(rows_a[way][bucket]);
      while (!(table_b ? host_build_b_return.return_valid[way] : host_build_a_return.return_valid[way])) begin
        @(negedge clk);
      end
      if ((table_b ? host_build_b_return.uncorrectable[way] : host_build_a_return.uncorrectable[way]) != (bad == 2)) begin
        $error("builder read of table %0d way %0d bucket %0d: uncorrectable flag wrong", table_b, way, bucket);
        errors++;
      end
      if (bad != 2 && (table_b ? host_build_b_return.row[way] : HOST_B_ROW_W'(host_build_a_return.row[way])) != want) begin
        $error("builder read of table %0d way %0d bucket %0d returned a different row", table_b, way, bucket);
        errors++;
      end
    end
  endtask

  function automatic half_t random_half();
    half_t half;
    half.valid = $urandom_range(3) != 0;
    half.ecmp = 1'($urandom);
    half.index = NH_W'($urandom);
    return half;
  endfunction

  // whether a home row already holds the key in an entry in use
  function automatic bit held(input bit table_b, input logic [HOST_B_KEY_W-1:0] key, input int buckets [2]);
    int entry_w;
    int key_w;
    entry_w = table_b ? ENTRY_B_W : ENTRY_A_W;
    key_w = table_b ? HOST_B_KEY_W : HOST_A_KEY_W;
    for (int w = 0; w < 2; w++) begin
      logic [HOST_B_ROW_W-1:0] row;
      row = table_b ? rows_b[w][buckets[w]] : HOST_B_ROW_W'(rows_a[w][buckets[w]]);
      for (int e = 0; e < HOST_ENTRIES; e++) begin
        logic [ENTRY_B_W-1:0] entry;
        entry = ENTRY_B_W'(row >> (e * entry_w));
        if ((entry & ((ENTRY_B_W'(1) << key_w) - 1)) == ENTRY_B_W'(key) &&
            (half_of(entry, key_w, 0).valid || half_of(entry, key_w, 1).valid)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // place an entry in a free slot of one of its home rows
  task automatic place(input bit table_b, input logic [HOST_B_KEY_W-1:0] key, input int buckets [2]);
    int w;

    // A key that a home row already holds is refused. The installer never keeps two copies with
    // different halves, and with two copies the answer would hang on table A's first-hit rule.
    if (held(table_b, key, buckets)) begin
      $error("table %0d key %h placed twice", table_b, key);
      errors++;
      return;
    end

    w = $urandom_range(1);
    for (int attempt = 0; attempt < 2; attempt++) begin
      if (attempt == 1) w = 1 - w;
      for (int e = 0; e < HOST_ENTRIES; e++) begin
        logic [HOST_B_ROW_W-1:0] row;
        int entry_w;
        int key_w;
        logic [ENTRY_B_W-1:0] entry;
        entry_w = table_b ? ENTRY_B_W : ENTRY_A_W;
        key_w = table_b ? HOST_B_KEY_W : HOST_A_KEY_W;
        row = table_b ? rows_b[w][buckets[w]] : HOST_B_ROW_W'(rows_a[w][buckets[w]]);
        entry = ENTRY_B_W'(row >> (e * entry_w));
        if (!half_of(entry, key_w, 0).valid && !half_of(entry, key_w, 1).valid) begin
          half_t h0;
          half_t h1;
          h0 = random_half();
          h1 = random_half();
          h0.valid = 1'b1;
          for (int i = 0; i < entry_w; i++) begin
            if (i < key_w) row[e*entry_w+i] = key[i];
            else if (i < key_w + HALF_W) row[e*entry_w+i] = h0[i-key_w];
            else row[e*entry_w+i] = h1[i-key_w-HALF_W];
          end
          access(table_b, w, 1'b1, buckets[w], row);
          return;
        end
      end
    end
  endtask

  // new halves for one entry in use, which may leave it free
  task automatic churn_row(input bit table_b, input int way, input int bucket);
    logic [HOST_B_ROW_W-1:0] row;
    logic [ENTRY_B_W-1:0] entry;
    int entry_w;
    int key_w;
    int used [$];
    int e;
    entry_w = table_b ? ENTRY_B_W : ENTRY_A_W;
    key_w = table_b ? HOST_B_KEY_W : HOST_A_KEY_W;
    row = table_b ? rows_b[way][bucket] : HOST_B_ROW_W'(rows_a[way][bucket]);
    for (int s = 0; s < HOST_ENTRIES; s++) begin
      entry = ENTRY_B_W'(row >> (s * entry_w));
      if (half_of(entry, key_w, 0).valid || half_of(entry, key_w, 1).valid) used.push_back(s);
    end
    if (used.size() == 0) begin
      access(table_b, way, 1'b0, bucket, '0);
      return;
    end
    e = used[$urandom_range(used.size() - 1)];
    for (int i = key_w; i < entry_w; i++) begin
      row[e*entry_w+i] = 1'($urandom);
    end
    access(table_b, way, 1'b1, bucket, row);
  endtask

  // backdoor errors in the stored codewords
  task automatic inject(input bit table_b, input int way, input int bucket, input int flips);
    @(negedge clk);
    inject_now(table_b, way, bucket, flips);
  endtask

  task automatic inject_now(input bit table_b, input int way, input int bucket, input int flips);
    int first;
    int second;
    int code_w;
    code_w = table_b ? CODE_B_W : CODE_A_W;
    first = $urandom_range(code_w - 1);
    second = first;
    while (flips == 2 && (second == first || second / 72 != first / 72)) second = (first / 72) * 72 + $urandom_range(71);
    if (!table_b && way == 0) begin
      dut.u_table_a.g_way[0].u_ram.mem_q[bucket][first] ^= 1'b1;
      if (flips == 2) dut.u_table_a.g_way[0].u_ram.mem_q[bucket][second] ^= 1'b1;
    end else if (!table_b) begin
      dut.u_table_a.g_way[1].u_ram.mem_q[bucket][first] ^= 1'b1;
      if (flips == 2) dut.u_table_a.g_way[1].u_ram.mem_q[bucket][second] ^= 1'b1;
    end else if (way == 0) begin
      dut.u_table_b.g_way[0].u_ram.mem_q[bucket][first] ^= 1'b1;
      if (flips == 2) dut.u_table_b.g_way[0].u_ram.mem_q[bucket][second] ^= 1'b1;
    end else begin
      dut.u_table_b.g_way[1].u_ram.mem_q[bucket][first] ^= 1'b1;
      if (flips == 2) dut.u_table_b.g_way[1].u_ram.mem_q[bucket][second] ^= 1'b1;
    end
    if (table_b) bad_b[way][bucket] = flips;
    else bad_a[way][bucket] = flips;
  endtask

  function automatic logic [1023:0] stored_code(input bit table_b, input int way, input int bucket);
    if (!table_b && way == 0) return 1024'(dut.u_table_a.g_way[0].u_ram.mem_q[bucket]);
    if (!table_b) return 1024'(dut.u_table_a.g_way[1].u_ram.mem_q[bucket]);
    if (way == 0) return 1024'(dut.u_table_b.g_way[0].u_ram.mem_q[bucket]);
    return 1024'(dut.u_table_b.g_way[1].u_ram.mem_q[bucket]);
  endfunction

  // Errors are placed at the mark of a pass, so the next pass reads every row once. Single
  // errors must then be counted once and gone, double errors counted in every pass and kept.
  task automatic scrub_case(input bit table_b);
    int buckets;
    int way [$];
    int bucket [$];
    int flips [$];
    logic [1023:0] clean [$];
    buckets = table_b ? HOST_B_BUCKETS : HOST_A_BUCKETS;
    while (way.size() < 9) begin
      int w;
      int b;
      bit taken;
      w = $urandom_range(1);
      b = $urandom_range(buckets - 1);
      taken = w == 0 && b == 0;
      foreach (way[i]) if (way[i] == w && bucket[i] == b) taken = 1'b1;
      if (taken) continue;
      way.push_back(w);
      bucket.push_back(b);
      flips.push_back(way.size() <= 6 ? 1 : 2);
      clean.push_back(stored_code(table_b, w, b));
    end

    @(negedge clk);
    while (!host_passes_begin[table_b]) @(negedge clk);
    foreach (way[i]) inject_now(table_b, way[i], bucket[i], flips[i]);
    scrub_corrected = 0;
    scrub_uncorrectable = 0;
    @(negedge clk);
    while (!host_passes_begin[table_b]) @(negedge clk);
    repeat (4) @(negedge clk);
    if (scrub_corrected != 6 || scrub_uncorrectable != 3) begin
      $error("table %0d scrub pass counted %0d corrected and %0d uncorrectable rows, expected 6 and 3", table_b,
             scrub_corrected, scrub_uncorrectable);
      errors++;
    end
    foreach (way[i]) begin
      if ((stored_code(table_b, way[i], bucket[i]) == clean[i]) != (flips[i] == 1)) begin
        $error("table %0d way %0d bucket %0d with %0d flips: stored row %s after a pass", table_b, way[i], bucket[i],
               flips[i], flips[i] == 1 ? "not written back" : "lost its error");
        errors++;
      end
      if (flips[i] == 1) begin
        if (table_b) bad_b[way[i]][bucket[i]] = 0;
        else bad_a[way[i]][bucket[i]] = 0;
      end
    end

    scrub_corrected = 0;
    scrub_uncorrectable = 0;
    while (!host_passes_begin[table_b]) @(negedge clk);
    repeat (4) @(negedge clk);
    if (scrub_corrected != 0 || scrub_uncorrectable != 3) begin
      $error("table %0d second scrub pass counted %0d corrected and %0d uncorrectable rows, expected 0 and 3",
             table_b, scrub_corrected, scrub_uncorrectable);
      errors++;
    end
    foreach (way[i]) begin
      if (flips[i] == 2) access(table_b, way[i], 1'b1, bucket[i], table_b ? rows_b[way[i]][bucket[i]] :
                                                                  HOST_B_ROW_W'(rows_a[way[i]][bucket[i]]));
    end
  endtask

  // a builder write between the scrub read and its write-back wins, and the write-back is dropped
  task automatic scrub_race();
    int w;
    int b;
    logic [HOST_B_ROW_W-1:0] row;
    w = $urandom_range(1);
    b = $urandom_range(1, HOST_A_BUCKETS - 1);
    @(negedge clk);
    while (dut.u_table_a.u_scrub.bank_q != 1'(w) || dut.u_table_a.u_scrub.bucket_q != HOST_A_BUCKET_W'(b)) begin
      @(negedge clk);
    end
    inject_now(1'b0, w, b, 1);
    while (!dut.u_table_a.u_scrub.pending_q) @(negedge clk);
    row = HOST_B_ROW_W'(rows_a[w][b]);
    for (int i = 0; i < HOST_A_ROW_W; i += 7) row[i] = !row[i];
    access(1'b0, w, 1'b1, b, row);
    repeat (64) @(negedge clk);
    access(1'b0, w, 1'b0, b, '0);
    if (dut.u_table_a.u_scrub.pending_q) begin
      $error("scrub write-back still pending after a builder write to its row");
      errors++;
    end
  endtask

  function automatic bit pooled(input probe_key_t k);
    foreach (pool[i]) begin
      if (key_a(pool[i].vrf, pool[i].family, pool[i].addr) == key_a(k.vrf, k.family, k.addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  initial begin
    int init_cycles;
    probe_key_t k;
    int pick;
    logic [ADDR_W-1:0] groups [$];
    logic [VRF_IDX_W-1:0] group_vrf [$];
    logic [HOST_B_KEY_W-1:0] long_keys [$];

    key_host_token_c1 = '0;
    key_host_req_c1 = '0;
    build_host_a_access = '0;
    build_host_b_access = '0;
    lookups_on = 1'b0;
    expected_corrected = 0;
    expected_uncorrectable = 0;
    seen_corrected = 0;
    seen_uncorrectable = 0;
    lookups_checked = 0;
    hits_a = 0;
    hits_b = 0;
    uncorrectable_results = 0;
    where_checked = 0;
    scrub_phase = 1'b0;
    scrub_enable = 1'b0;
    scrub_corrected = 0;
    scrub_uncorrectable = 0;
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < HOST_A_BUCKETS; b++) begin
        rows_a[w][b] = '0;
        bad_a[w][b] = 0;
      end
      for (int b = 0; b < HOST_B_BUCKETS; b++) begin
        rows_b[w][b] = '0;
        bad_b[w][b] = 0;
      end
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    init_cycles = 0;
    while (!host_init_done) begin
      @(negedge clk);
      init_cycles++;
    end
    if (init_cycles > HOST_A_BUCKETS + 2 || init_cycles > ROOT_SLOTS + 2) begin
      $error("initialization took %0d cycles", init_cycles);
      errors++;
    end
    lookups_on = 1'b1;

    // table A: IPv4 and IPv6 hosts, with keys that differ only in family or VRF
    for (int n = 0; n < 90; n++) begin
      k.vrf = VRF_IDX_W'($urandom);
      k.family = 1'($urandom);
      k.addr = random_address();
      if (!k.family) k.addr[127:32] = '0;
      if (n % 10 == 9) begin
        do begin
          pick = $urandom_range(pool.size() - 1);
          k = pool[pick];
          k.vrf = k.vrf + 1'b1;
        end while (pooled(k));
      end
      hash_of(k);
      pool.push_back(k);
      place(1'b0, HOST_B_KEY_W'(key_a(k.vrf, k.family, k.addr)), k.bucket_a);
      if (!k.family) begin
        probe_key_t other;
        other = k;
        other.family = 1'b1;
        hash_of(other);
        pool.push_back(other);
      end
    end

    // table B: nested long prefixes in a few VRF and /64 pairs
    for (int g = 0; g < 6; g++) begin
      groups.push_back(random_address());
      group_vrf.push_back(VRF_IDX_W'($urandom));
    end
    for (int n = 0; n < 36; n++) begin
      int g;
      int length;
      logic [ADDR_W-1:0] addr;
      logic [HOST_B_KEY_W-1:0] key;
      bit taken;
      do begin
        g = $urandom_range(groups.size() - 1);
        length = $urandom_range(127, 65);
        addr = groups[g];
        addr[63:0] = addr[63:0] ^ (64'($urandom_range(3)) << (128 - length));
        addr = addr & prefix_mask(length);
        key = {group_vrf[g], addr, PLEN_W'(length)};
        taken = 1'b0;
        foreach (long_keys[i]) if (long_keys[i] == key) taken = 1'b1;
      end while (taken);
      long_keys.push_back(key);
      k.vrf = group_vrf[g];
      k.family = 1'b1;
      k.addr = addr;
      hash_of(k);
      place(1'b1, key, k.bucket_b);
      for (int j = 0; j < 3; j++) begin
        k.addr = addr | (random_address() & ~prefix_mask(length));
        if (j == 2) k.addr = groups[g] | (random_address() & ~prefix_mask(64));
        hash_of(k);
        pool.push_back(k);
      end
    end

    // misses
    for (int n = 0; n < 30; n++) begin
      k.vrf = VRF_IDX_W'($urandom);
      k.family = 1'($urandom);
      k.addr = random_address();
      hash_of(k);
      pool.push_back(k);
    end
    repeat (2000) @(negedge clk);

    // churn: halves change, rows read back through the builder port
    for (int n = 0; n < 300; n++) begin
      bit table_b;
      int way;
      table_b = 1'($urandom);
      way = $urandom_range(1);
      if ($urandom_range(3) == 0) begin
        access(table_b, way, 1'b0, table_b ? $urandom_range(HOST_B_BUCKETS - 1) : $urandom_range(HOST_A_BUCKETS - 1), '0);
      end else begin
        churn_row(table_b, way, table_b ? $urandom_range(HOST_B_BUCKETS - 1) : $urandom_range(HOST_A_BUCKETS - 1));
      end
    end

    // single and double errors, read by lookups and the builder, then rewritten
    for (int n = 0; n < 40; n++) begin
      bit table_b;
      int way;
      int bucket;
      way = $urandom_range(1);

      // Three errors in four go to a home row of a probe key. At the full size a random row is
      // seldom read by a lookup, and some seeds then saw no uncorrectable result at all.
      if ($urandom_range(3) != 0) begin
        k = pool[$urandom_range(pool.size() - 1)];
        table_b = k.family && 1'($urandom);
        bucket = table_b ? k.bucket_b[way] : k.bucket_a[way];
      end else begin
        table_b = 1'($urandom);
        bucket = table_b ? $urandom_range(HOST_B_BUCKETS - 1) : $urandom_range(HOST_A_BUCKETS - 1);
      end
      if ((table_b ? bad_b[way][bucket] : bad_a[way][bucket]) != 0) continue;
      inject(table_b, way, bucket, $urandom_range(2, 1));
      repeat (300) @(negedge clk);
      access(table_b, way, 1'b0, bucket, '0);
      repeat (100) @(negedge clk);
      if ($urandom_range(1)) begin
        access(table_b, way, 1'b1, bucket, table_b ? rows_b[way][bucket] : HOST_B_ROW_W'(rows_a[way][bucket]));
      end
    end
    for (int w = 0; w < 2; w++) begin
      for (int b = 0; b < HOST_A_BUCKETS; b++) if (bad_a[w][b] != 0) access(1'b0, w, 1'b1, b, HOST_B_ROW_W'(rows_a[w][b]));
      for (int b = 0; b < HOST_B_BUCKETS; b++) if (bad_b[w][b] != 0) access(1'b1, w, 1'b1, b, rows_b[w][b]);
    end
    repeat (500) @(negedge clk);

    lookups_on = 1'b0;
    repeat (200) @(negedge clk);

    // scrubber on idle tables
    scrub_phase = 1'b1;
    scrub_enable = 1'b1;
    scrub_case(1'b0);
    scrub_case(1'b1);
    scrub_race();
    scrub_enable = 1'b0;
    repeat (100) @(negedge clk);

    if (seen_corrected != expected_corrected || seen_uncorrectable != expected_uncorrectable) begin
      $error("error reports: %0d corrected and %0d uncorrectable, expected %0d and %0d", seen_corrected,
             seen_uncorrectable, expected_corrected, expected_uncorrectable);
      errors++;
    end
    if (hits_a < 500 || hits_b < 200 || uncorrectable_results < 20 || where_checked < 40) begin
      $error("too few cases: %0d table A hits, %0d table B hits, %0d uncorrectable, %0d reports", hits_a, hits_b,
             uncorrectable_results, where_checked);
      errors++;
    end
    $display("%0d lookups, %0d table A hits, %0d table B hits, %0d uncorrectable, %0d corrected reports, %0d reports checked",
             lookups_checked, hits_a, hits_b, uncorrectable_results, seen_corrected, where_checked);
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $error("host test failed");
    end
    $finish;
  end

endmodule
