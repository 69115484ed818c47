module bf_host import bf_pkg::*; import bf_mem_array_pkg::*; (
  input  logic clk,
  input  logic rst_n,
  output logic host_init_done,

  // lookup
  /* verilator lint_off UNUSEDSIGNAL */
  input  token_t key_host_token_c1,
  input  request_t key_host_req_c1,
  /* verilator lint_on UNUSEDSIGNAL */
  output host_result_t host_nh_result_c25,

  // builder rows and hashes
  input  host_a_access_t build_host_a_access,
  output host_a_return_t host_build_a_return,
  input  host_b_access_t build_host_b_access,
  output host_b_return_t host_build_b_return,

  // scrubber
  input  logic csr_host_scrub_enable,
  output logic [1:0] host_passes_begin,

  // memory errors
  output mem_error_t host_csr_corrected,
  output logic [HOST_EVENTS_W-1:0] host_csr_corrected_count,
  output mem_error_t host_csr_uncorrectable,
  output logic [HOST_EVENTS_W-1:0] host_csr_uncorrectable_count
);

  localparam int ENTRY_HALF_W = HOST_DATA_W + 1;
  localparam int ENTRY_A_W = HOST_A_KEY_W + 2 * ENTRY_HALF_W;
  localparam int ENTRY_B_W = HOST_B_KEY_W + 2 * ENTRY_HALF_W;
  localparam int SLOTS = 2 * HOST_ENTRIES;
  localparam int ADDR_LOW_W = ADDR_W / 2;
  localparam logic [HOST_B_KEY_W-1:0] B_HASH_MASK = {{VRF_IDX_W{1'b1}}, {ADDR_LOW_W{1'b1}}, {(ADDR_LOW_W + PLEN_W){1'b0}}};

  typedef struct packed {
    logic valid;
    logic ecmp;
    logic [NH_W-1:0] index;
  } half_t;

  // cycle 2: key register
  logic valid_c2_q;
  logic slot_c2_q;
  logic epoch_c2_q;
  logic family_c2_q;
  logic [VRF_IDX_W-1:0] vrf_c2_q;
  logic [ADDR_W-1:0] addr_c2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2_q <= 1'b0;
      slot_c2_q <= 1'b0;
    end else begin
      valid_c2_q <= key_host_token_c1.valid;
      slot_c2_q <= key_host_token_c1.slot;
    end
  end

  // an IPv4 key keeps the upper 96 address bits at zero, as the records store it
  always_ff @(posedge clk) begin
    if (key_host_token_c1.valid) begin
      epoch_c2_q <= key_host_token_c1.epoch;
      family_c2_q <= key_host_token_c1.family;
      vrf_c2_q <= key_host_token_c1.vrf[VRF_IDX_W-1:0];
      addr_c2_q <= key_host_token_c1.family ? key_host_req_c1.dst_addr :
                                              ADDR_W'(key_host_req_c1.dst_addr[31:0]);
    end
  end

  // cycles 3 to 6: lookup fields beside the hash and the read
  logic [6:3] valid_q;
  logic [4:3] slot_q;
  logic [6:3] epoch_q;
  logic [6:3] family_q;
  logic [VRF_IDX_W-1:0] vrf_q [3:6];
  logic [ADDR_W-1:0] addr_q [3:6];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      slot_q <= '0;
    end else begin
      valid_q <= {valid_q[5:3], valid_c2_q};
      slot_q <= {slot_q[3], slot_c2_q};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c2_q) begin
      epoch_q[3] <= epoch_c2_q;
      family_q[3] <= family_c2_q;
      vrf_q[3] <= vrf_c2_q;
      addr_q[3] <= addr_c2_q;
    end
    for (int c = 4; c <= 6; c++) begin
      if (valid_q[c-1]) begin
        epoch_q[c] <= epoch_q[c-1];
        family_q[c] <= family_q[c-1];
        vrf_q[c] <= vrf_q[c-1];
        addr_q[c] <= addr_q[c-1];
      end
    end
  end

  // hashes, cycles 2 and 3, buckets in cycle 4
  localparam int GROUPS_A = array_groups(((HOST_A_ROW_W + 63) / 64) * 72, HOST_A_BUCKETS);
  localparam int GROUPS_B = array_groups(((HOST_B_ROW_W + 63) / 64) * 72, HOST_B_BUCKETS);

  logic [GROUPS_A-1:0][1:0][HOST_A_BUCKET_W-1:0] bucket_a_c4;
  logic [GROUPS_B-1:0][1:0][HOST_B_BUCKET_W-1:0] bucket_b_c4;

  bf_host_hash #(
    .KEY_W(HOST_A_KEY_W),
    .BUCKETS(HOST_A_BUCKETS),
    .SEED(HOST_A_SEED),
    .COPIES(GROUPS_A)
  ) u_hash_a (
    .clk(clk),
    .enable_hash(valid_c2_q),
    .enable_bucket(valid_q[3]),
    .key({vrf_c2_q, family_c2_q, addr_c2_q}),
    .bucket(bucket_a_c4)
  );

  bf_host_hash #(
    .KEY_W(HOST_B_KEY_W),
    .KEY_MASK(B_HASH_MASK),
    .BUCKETS(HOST_B_BUCKETS),
    .SEED(HOST_B_SEED),
    .COPIES(GROUPS_B)
  ) u_hash_b (
    .clk(clk),
    .enable_hash(valid_c2_q),
    .enable_bucket(valid_q[3]),
    .key({vrf_c2_q, addr_c2_q, PLEN_W'(0)}),
    .bucket(bucket_b_c4)
  );

  // the builder's hashes, two cycles from key to bucket
  bf_host_hash #(
    .KEY_W(HOST_A_KEY_W),
    .BUCKETS(HOST_A_BUCKETS),
    .SEED(HOST_A_SEED)
  ) u_build_hash_a (
    .clk(clk),
    .enable_hash(1'b1),
    .enable_bucket(1'b1),
    .key(build_host_a_access.hash_key),
    .bucket(host_build_a_return.hash_bucket)
  );

  bf_host_hash #(
    .KEY_W(HOST_B_KEY_W),
    .KEY_MASK(B_HASH_MASK),
    .BUCKETS(HOST_B_BUCKETS),
    .SEED(HOST_B_SEED)
  ) u_build_hash_b (
    .clk(clk),
    .enable_hash(1'b1),
    .enable_bucket(1'b1),
    .key(build_host_b_access.hash_key),
    .bucket(host_build_b_return.hash_bucket)
  );

  // tables, read in cycle 4, corrected rows in cycle 6
  logic init_a;
  logic init_b;
  logic [1:0] read_a_c6;
  logic [1:0][HOST_A_ROW_W-1:0] row_a_c6;
  logic [1:0] corrected_a_c6;
  logic [1:0] uncorrectable_a_c6;
  logic [1:0][HOST_A_BUCKET_W-1:0] error_bucket_a_c6;
  logic [1:0] read_b_c6;
  logic [1:0][HOST_B_ROW_W-1:0] row_b_c6;
  logic [1:0] corrected_b_c6;
  logic [1:0] uncorrectable_b_c6;
  logic [1:0][HOST_B_BUCKET_W-1:0] error_bucket_b_c6;

  bf_host_table #(
    .ROW_W(HOST_A_ROW_W),
    .BUCKETS(HOST_A_BUCKETS)
  ) u_table_a (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_a),
    .lookup_read_c4(valid_q[4]),
    .lookup_bucket_c4(bucket_a_c4),
    .slot_c3(slot_q[3]),
    .scrub_enable(csr_host_scrub_enable),
    .scrub_pass_begin(host_passes_begin[0]),
    .access_valid(build_host_a_access.valid),
    .access_write(build_host_a_access.write),
    .access_bucket(build_host_a_access.bucket),
    .access_row(build_host_a_access.row),
    .access_done(host_build_a_return.done),
    .return_valid(host_build_a_return.return_valid),
    .read_c6(read_a_c6),
    .row_c6(row_a_c6),
    .corrected_c6(corrected_a_c6),
    .uncorrectable_c6(uncorrectable_a_c6),
    .bucket_c6(error_bucket_a_c6)
  );

  bf_host_table #(
    .ROW_W(HOST_B_ROW_W),
    .BUCKETS(HOST_B_BUCKETS)
  ) u_table_b (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_b),
    .lookup_read_c4(valid_q[4] && family_q[4]),
    .lookup_bucket_c4(bucket_b_c4),
    .slot_c3(slot_q[3]),
    .scrub_enable(csr_host_scrub_enable),
    .scrub_pass_begin(host_passes_begin[1]),
    .access_valid(build_host_b_access.valid),
    .access_write(build_host_b_access.write),
    .access_bucket(build_host_b_access.bucket),
    .access_row(build_host_b_access.row),
    .access_done(host_build_b_return.done),
    .return_valid(host_build_b_return.return_valid),
    .read_c6(read_b_c6),
    .row_c6(row_b_c6),
    .corrected_c6(corrected_b_c6),
    .uncorrectable_c6(uncorrectable_b_c6),
    .bucket_c6(error_bucket_b_c6)
  );

  assign host_init_done = init_a && init_b;
  assign host_build_a_return.row = row_a_c6;
  assign host_build_a_return.uncorrectable = uncorrectable_a_c6;
  assign host_build_b_return.row = row_b_c6;
  assign host_build_b_return.uncorrectable = uncorrectable_b_c6;

  // cycle 6: compare every entry of both ways
  logic [HOST_A_KEY_W-1:0] key_a_c6;
  logic [SLOTS-1:0] hit_a_c6;
  logic [SLOTS-1:0] hit_b_c6;
  half_t [SLOTS-1:0] half_a_c6;
  half_t [SLOTS-1:0] half_b_c6;
  logic [SLOTS-1:0][PLEN_W-1:0] length_b_c6;

  assign key_a_c6 = {vrf_q[6], family_q[6], addr_q[6]};

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      for (int e = 0; e < HOST_ENTRIES; e++) begin
        logic [ENTRY_A_W-1:0] entry_a;
        logic [ENTRY_B_W-1:0] entry_b;
        logic [ADDR_W-1:0] stored;
        logic [ADDR_LOW_W-1:0] care;
        int s;
        s = w * HOST_ENTRIES + e;

        entry_a = row_a_c6[w][e*ENTRY_A_W+:ENTRY_A_W];
        half_a_c6[s] = half_t'(entry_a[HOST_A_KEY_W+(epoch_q[6] ? ENTRY_HALF_W : 0)+:ENTRY_HALF_W]);
        hit_a_c6[s] = entry_a[HOST_A_KEY_W-1:0] == key_a_c6 && half_a_c6[s].valid;

        // a long entry compares the address bits its length covers
        entry_b = row_b_c6[w][e*ENTRY_B_W+:ENTRY_B_W];
        half_b_c6[s] = half_t'(entry_b[HOST_B_KEY_W+(epoch_q[6] ? ENTRY_HALF_W : 0)+:ENTRY_HALF_W]);
        length_b_c6[s] = entry_b[PLEN_W-1:0];
        stored = entry_b[PLEN_W+:ADDR_W];
        for (int i = 0; i < ADDR_LOW_W; i++) begin
          care[i] = 8'(i) + 8'(length_b_c6[s]) >= 8'(ADDR_W);
        end
        hit_b_c6[s] = family_q[6] && half_b_c6[s].valid &&
                      entry_b[HOST_B_KEY_W-1-:VRF_IDX_W] == vrf_q[6] &&
                      stored[ADDR_W-1:ADDR_LOW_W] == addr_q[6][ADDR_W-1:ADDR_LOW_W] &&
                      ((stored[ADDR_LOW_W-1:0] ^ addr_q[6][ADDR_LOW_W-1:0]) & care) == '0;
      end
    end
  end

  // cycle 7: hits and their halves
  logic valid_c7_q;
  logic family_c7_q;
  logic uncorrectable_c7_q;
  logic [SLOTS-1:0] hit_a_c7_q;
  logic [SLOTS-1:0] hit_b_c7_q;
  half_t [SLOTS-1:0] half_a_c7_q;
  half_t [SLOTS-1:0] half_b_c7_q;
  logic [SLOTS-1:0][PLEN_W-1:0] length_b_c7_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c7_q <= 1'b0;
    end else begin
      valid_c7_q <= valid_q[6];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      family_c7_q <= family_q[6];
      uncorrectable_c7_q <= |(uncorrectable_a_c6 & read_a_c6) || |(uncorrectable_b_c6 & read_b_c6);
      hit_a_c7_q <= hit_a_c6;
      hit_b_c7_q <= hit_b_c6;
      half_a_c7_q <= half_a_c6;
      half_b_c7_q <= half_b_c6;
      length_b_c7_q <= length_b_c6;
    end
  end

  // cycle 7: the first hit of table A, the longest hit of table B
  logic [HOST_DATA_W-1:0] pick_a_c7;
  logic [HOST_DATA_W-1:0] pick_b_c7;
  logic [PLEN_W-1:0] pick_length_c7;
  logic [SLOTS-1:0] longest_b;

  always_comb begin
    pick_a_c7 = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (hit_a_c7_q[s]) begin
        pick_a_c7 = {half_a_c7_q[s].ecmp, half_a_c7_q[s].index};
      end
    end

    for (int s = 0; s < SLOTS; s++) begin
      longest_b[s] = hit_b_c7_q[s];
      for (int t = 0; t < SLOTS; t++) begin
        if (t != s && hit_b_c7_q[t] &&
            (length_b_c7_q[t] > length_b_c7_q[s] || (length_b_c7_q[t] == length_b_c7_q[s] && t < s))) begin
          longest_b[s] = 1'b0;
        end
      end
    end

    pick_b_c7 = '0;
    pick_length_c7 = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (longest_b[s]) begin
        pick_b_c7 = pick_b_c7 | {half_b_c7_q[s].ecmp, half_b_c7_q[s].index};
        pick_length_c7 = pick_length_c7 | length_b_c7_q[s];
      end
    end
  end

  // cycle 8: table A beats table B
  logic valid_c8_q;
  logic family_c8_q;
  logic uncorrectable_c8_q;
  logic hit_a_c8_q;
  logic hit_b_c8_q;
  logic [HOST_DATA_W-1:0] data_a_c8_q;
  logic [HOST_DATA_W-1:0] data_b_c8_q;
  logic [PLEN_W-1:0] length_b_c8_q;
  host_result_t result_c8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c8_q <= 1'b0;
    end else begin
      valid_c8_q <= valid_c7_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c7_q) begin
      family_c8_q <= family_c7_q;
      uncorrectable_c8_q <= uncorrectable_c7_q;
      hit_a_c8_q <= hit_a_c7_q != '0;
      hit_b_c8_q <= hit_b_c7_q != '0;
      data_a_c8_q <= pick_a_c7;
      data_b_c8_q <= pick_b_c7;
      length_b_c8_q <= pick_length_c7;
    end
  end

  always_comb begin
    result_c8 = '0;
    if (valid_c8_q && uncorrectable_c8_q) begin
      result_c8.uncorrectable = 1'b1;
    end else if (valid_c8_q && hit_a_c8_q) begin
      result_c8.hit = 1'b1;
      result_c8.source = SRC_HOST_A;
      result_c8.length = family_c8_q ? 8'd128 : 8'd32;
      {result_c8.ecmp, result_c8.index} = data_a_c8_q;
    end else if (valid_c8_q && hit_b_c8_q) begin
      result_c8.hit = 1'b1;
      result_c8.source = SRC_HOST_B;
      result_c8.length = 8'(length_b_c8_q);
      {result_c8.ecmp, result_c8.index} = data_b_c8_q;
    end
  end

  // cycles 9 to 25
  host_result_t result_q [9:25];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 9; c <= 25; c++) begin
        result_q[c] <= '0;
      end
    end else begin
      result_q[9] <= result_c8;
      for (int c = 10; c <= 25; c++) begin
        result_q[c] <= result_q[c-1];
      end
    end
  end

  assign host_nh_result_c25 = result_q[25];

  // error reports
  bf_host_errors u_errors (
    .clk(clk),
    .rst_n(rst_n),
    .corrected({corrected_b_c6, corrected_a_c6}),
    .uncorrectable({uncorrectable_b_c6, uncorrectable_a_c6}),
    .addr({28'({1'b1, 16'(error_bucket_b_c6[1])}), 28'(error_bucket_b_c6[0]),
           28'({1'b1, 16'(error_bucket_a_c6[1])}), 28'(error_bucket_a_c6[0])}),
    .host_csr_corrected(host_csr_corrected),
    .host_csr_corrected_count(host_csr_corrected_count),
    .host_csr_uncorrectable(host_csr_uncorrectable),
    .host_csr_uncorrectable_count(host_csr_uncorrectable_count)
  );

endmodule
