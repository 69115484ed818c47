module bf_acl_group
  import bf_pkg::*;
  import bf_acl_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // builder and scrubber in the slot
    input  logic           [GROUP_TUPLES-1:0][ACL_WAYS-1:0]       build_take_c4,
    /* verilator lint_off UNUSEDSIGNAL */
    input  acl_access_t    [ACL_WAYS-1:0]                         build_acl_access,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [ACL_WAYS-1:0][ACL_ROW_CODE_W-1:0]     access_code,
    input  logic           [GROUP_TUPLES-1:0][ACL_WAYS-1:0]       scrub_take,
    input  logic                                                  scrub_write,
    input  logic           [ACL_BUCKET_W-1:0]                     scrub_bucket,
    input  logic           [ACL_ROW_CODE_W-1:0]                   scrub_code_q,
    // lookups
    input  logic                                                  valid_c4,
    input  logic           [GROUP_TUPLES-1:0]                     possible_c4,
    input  logic           [GROUP_TUPLES-1:0][ACL_WAYS-1:0][ACL_HASH_W-1:0] hash_c4,
    input  acl_key_t                                              raw_c5,
    input  logic                                                  epoch_c5,
    input  logic           [GROUP_TUPLES-1:0][2*ACL_LABEL_W-1:0]  labels_c5,
    input  acl_tuple_t     [1:0][GROUP_TUPLES-1:0]                tuples,
    // bank ports and compare inputs of the tuples
    output logic           [GROUP_TUPLES-1:0][ACL_WAYS-1:0]       ram_enable,
    output logic           [GROUP_TUPLES-1:0][ACL_WAYS-1:0]       ram_write,
    output logic           [GROUP_TUPLES-1:0][ACL_WAYS-1:0][ACL_BUCKET_W-1:0] ram_addr,
    output logic           [GROUP_TUPLES-1:0][ACL_WAYS-1:0][ACL_ROW_CODE_W-1:0] ram_wdata,
    output logic           [GROUP_TUPLES-1:0]                     lookup_c6,
    output logic                                                  epoch_c6,
    output acl_key_t       [GROUP_TUPLES-1:0]                     key_c6,
    output logic           [GROUP_TUPLES-1:0][ACL_WAYS-1:0]       slot_read_c6,
    // tuple results
    input  logic           [GROUP_TUPLES-1:0][ACL_WAYS-1:0]       read_c6,
    input  logic           [GROUP_TUPLES-1:0][ACL_WAYS-1:0][ACL_BUCKET_W-1:0] addr_c6,
    input  logic           [GROUP_TUPLES-1:0][ACL_WAYS-1:0]       row_corrected_c6,
    input  logic           [GROUP_TUPLES-1:0][ACL_WAYS-1:0]       row_uncorrectable_c6,
    input  acl_row_t       [GROUP_TUPLES-1:0][ACL_WAYS-1:0]       slot_row_c6,
    input  logic           [GROUP_TUPLES-1:0]                     hit_c7,
    input  acl_half_t      [GROUP_TUPLES-1:0]                     half_c7,
    // group partials
    output acl_row_t       [ACL_WAYS-1:0]                         way_row_c6,
    output logic           [ACL_WAYS-1:0]                         way_corrected_c6,
    output logic           [ACL_WAYS-1:0]                         way_uncorrectable_c6,
    output acl_candidate_t                                        candidate_c8,
    output logic                                                  uncorrectable_c7,
    output acl_error_place_t                                      corrected_c7,
    output acl_error_place_t                                      uncorrectable_place_c7,
    output logic           [GROUP_EVENTS_W-1:0]                   corrected_count_c7,
    output logic           [GROUP_EVENTS_W-1:0]                   uncorrectable_count_c7
);

  // Every group keeps its own copies of the registers that reach its banks and compares, so no
  // register drives the macros of two groups. The keep stops synthesis from merging the copies
  // of the groups again.
  (* keep *) logic [ACL_BUCKET_W-1:0] clear_index_q;
  (* keep *) logic init_done_q;
  (* keep *) logic [ACL_WAYS-1:0][ACL_ROW_CODE_W-1:0] write_code_q;
  (* keep *) logic valid_c5;
  (* keep *) logic valid_c6;
  (* keep *) logic valid_c7;
  (* keep *) logic epoch_q;
  (* keep *) acl_key_t raw_c6;

  logic [GROUP_TUPLES-1:0][ACL_WAYS-1:0] slot_enable_q;
  logic [GROUP_TUPLES-1:0][ACL_WAYS-1:0] slot_write_q;
  logic [GROUP_TUPLES-1:0][ACL_WAYS-1:0][ACL_BUCKET_W-1:0] slot_addr_q;
  logic [GROUP_TUPLES-1:0] lookup_c5;
  logic [GROUP_TUPLES-1:0][ACL_WAYS-1:0][ACL_BUCKET_W-1:0] bucket_c5;
  logic [GROUP_TUPLES-1:0][2*ACL_LABEL_W-1:0] labels_c6;
  logic sweep_next;

  // reset sweep copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_index_q <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      clear_index_q <= clear_index_q + 1'b1;
      if (clear_index_q == ACL_BUCKET_W'(ACL_BUCKETS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // The sweep goes through the slot registers a row ahead, so the banks see no init flag. They
  // come out of reset set to write row 0.
  assign sweep_next = !init_done_q && clear_index_q != ACL_BUCKET_W'(ACL_BUCKETS - 1);

  // slot registers, one set per bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_enable_q <= '1;
      slot_write_q <= '1;
      slot_addr_q <= '0;
    end else begin
      for (int t = 0; t < GROUP_TUPLES; t++) begin
        for (int w = 0; w < ACL_WAYS; w++) begin
          logic build_here;
          logic scrub_here;
          build_here = build_take_c4[t][w];
          scrub_here = scrub_take[t][w];
          slot_enable_q[t][w] <= sweep_next || build_here || scrub_here;
          slot_write_q[t][w] <= sweep_next || (build_here ? build_acl_access[w].write : scrub_here && scrub_write);
          if (sweep_next) begin
            slot_addr_q[t][w] <= clear_index_q + 1'b1;
          end else if (build_here) begin
            slot_addr_q[t][w] <= build_acl_access[w].bucket;
          end else if (scrub_here) begin
            slot_addr_q[t][w] <= scrub_bucket;
          end
        end
      end
    end
  end

  // The slot reads at most one bank of a way, because the scrubber leaves a way alone in a slot that
  // the builder takes. Each tuple passes only the row that the slot read, so the rows of a way are
  // joined by an OR here and in the stage, with no bank choice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_read_c6 <= '0;
    end else begin
      slot_read_c6 <= slot_enable_q & ~slot_write_q;
    end
  end

  always_comb begin
    way_row_c6 = '0;
    way_corrected_c6 = '0;
    way_uncorrectable_c6 = '0;
    for (int t = 0; t < GROUP_TUPLES; t++) begin
      for (int w = 0; w < ACL_WAYS; w++) begin
        way_row_c6[w] |= slot_row_c6[t][w];
        way_corrected_c6[w] |= slot_read_c6[t][w] && row_corrected_c6[t][w];
        way_uncorrectable_c6[w] |= slot_read_c6[t][w] && row_uncorrectable_c6[t][w];
      end
    end
  end

  // The write code of a way is registered every cycle. A builder that offers an access owns
  // the way's slot, and the scrubber writes only a way that the builder leaves free, so the
  // builder's valid alone chooses between the two codes. The code is reset because the sweep
  // writes it from the first cycle out of reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_code_q <= '0;
    end else begin
      for (int w = 0; w < ACL_WAYS; w++) begin
        if (!init_done_q) begin
          write_code_q[w] <= '0;
        end else if (build_acl_access[w].valid) begin
          write_code_q[w] <= access_code[w];
        end else begin
          write_code_q[w] <= scrub_code_q;
        end
      end
    end
  end

  // lookup pipeline copies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c5 <= 1'b0;
      valid_c6 <= 1'b0;
      valid_c7 <= 1'b0;
      lookup_c5 <= '0;
      lookup_c6 <= '0;
    end else begin
      valid_c5 <= valid_c4;
      valid_c6 <= valid_c5;
      valid_c7 <= valid_c6;
      lookup_c5 <= valid_c4 ? possible_c4 : '0;
      lookup_c6 <= lookup_c5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c4) begin
      for (int t = 0; t < GROUP_TUPLES; t++) begin
        for (int w = 0; w < ACL_WAYS; w++) begin
          bucket_c5[t][w] <= bucket_index(hash_c4[t][w]);
        end
      end
    end
    if (valid_c5) begin
      raw_c6 <= raw_c5;
      epoch_q <= epoch_c5;
      labels_c6 <= labels_c5;
    end
  end

  // cycle 5: bank ports, the reset sweep or the slot, else lookups
  always_comb begin
    for (int t = 0; t < GROUP_TUPLES; t++) begin
      for (int w = 0; w < ACL_WAYS; w++) begin
        ram_enable[t][w] = slot_enable_q[t][w] || lookup_c5[t];
        ram_write[t][w] = slot_write_q[t][w];
        ram_addr[t][w] = slot_enable_q[t][w] ? slot_addr_q[t][w] : bucket_c5[t][w];
        ram_wdata[t][w] = write_code_q[w];
      end
    end
  end

  // cycle 6: masked keys again for the compare, from the same descriptors
  assign epoch_c6 = epoch_q;

  always_comb begin
    for (int t = 0; t < GROUP_TUPLES; t++) begin
      key_c6[t] = masked_key(raw_c6, tuples[epoch_q][t], labels_c6[t][ACL_LABEL_W-1:0],
                             labels_c6[t][2*ACL_LABEL_W-1:ACL_LABEL_W]);
    end
  end

  // cycle 6: row errors of the group, the lowest tuple and way named
  logic [GROUP_TUPLES-1:0][ACL_WAYS-1:0] corrected_c6;
  logic [GROUP_TUPLES-1:0][ACL_WAYS-1:0] uncorrectable_c6;
  acl_error_place_t corrected_d;
  acl_error_place_t uncorrectable_d;
  logic [GROUP_EVENTS_W-1:0] corrected_count_d;
  logic [GROUP_EVENTS_W-1:0] uncorrectable_count_d;

  assign uncorrectable_c6 = read_c6 & row_uncorrectable_c6;
  assign corrected_c6 = read_c6 & row_corrected_c6 & ~row_uncorrectable_c6;

  always_comb begin
    corrected_d = '0;
    uncorrectable_d = '0;
    corrected_count_d = '0;
    uncorrectable_count_d = '0;
    for (int t = GROUP_TUPLES - 1; t >= 0; t--) begin
      for (int w = ACL_WAYS - 1; w >= 0; w--) begin
        if (corrected_c6[t][w]) begin
          corrected_d = {1'b1, GROUP_TUPLE_W'(t), 1'(w), addr_c6[t][w]};
        end
        if (uncorrectable_c6[t][w]) begin
          uncorrectable_d = {1'b1, GROUP_TUPLE_W'(t), 1'(w), addr_c6[t][w]};
        end
        corrected_count_d += GROUP_EVENTS_W'(corrected_c6[t][w]);
        uncorrectable_count_d += GROUP_EVENTS_W'(uncorrectable_c6[t][w]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uncorrectable_c7 <= 1'b0;
      corrected_c7 <= '0;
      uncorrectable_place_c7 <= '0;
      corrected_count_c7 <= '0;
      uncorrectable_count_c7 <= '0;
    end else begin
      uncorrectable_c7 <= |uncorrectable_c6;
      corrected_c7 <= corrected_d;
      uncorrectable_place_c7 <= uncorrectable_d;
      corrected_count_c7 <= corrected_count_d;
      uncorrectable_count_c7 <= uncorrectable_count_d;
    end
  end

  // cycle 7: the group's tuples down to one candidate
  acl_candidate_t [GROUP_TUPLES-1:0] tuple_c7;
  acl_candidate_t [GROUP_TUPLES/2-1:0] pair_c7;

  always_comb begin
    for (int t = 0; t < GROUP_TUPLES; t++) begin
      tuple_c7[t].hit = hit_c7[t];
      tuple_c7[t].rule_priority = half_c7[t].rule_priority;
      tuple_c7[t].action = half_c7[t].action;
    end
    for (int p = 0; p < GROUP_TUPLES / 2; p++) begin
      pair_c7[p] = better(tuple_c7[2*p], tuple_c7[2*p+1]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c7) begin
      candidate_c8 <= better(pair_c7[0], pair_c7[1]);
    end
  end

endmodule
