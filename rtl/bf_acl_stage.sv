module bf_acl_stage
  import bf_pkg::*;
  import bf_acl_pkg::*;
#(
    localparam int GROUPS = ACL_TUPLES / GROUP_TUPLES
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // the stage reads the token's valid, slot and epoch, and the request's key fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  token_t                                                 key_tree_token_c1,
    input  request_t                                               key_req_c1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [ACL_RANGES-1:0]                        key_acl_src_match_c2,
    input  logic           [ACL_RANGES-1:0]                        key_acl_dst_match_c2,
    input  acl_reg_write_t                                         build_acl_reg_write,
    output acl_tuple_t     [1:0][ACL_TUPLES-1:0]                   acl_build_tuples,
    input  acl_access_t    [ACL_WAYS-1:0]                          build_acl_access,
    output logic           [ACL_WAYS-1:0]                          acl_build_access_done,
    output acl_return_t    [ACL_WAYS-1:0]                          acl_build_return,
    output acl_result_t                                            acl_nh_result_c25,
    output logic                                                   acl_init_done,
    input  logic                                                   csr_acl_scrub_enable,
    output logic                                                   acl_passes_begin,
    output mem_error_t                                             acl_csr_corrected,
    output logic           [ACL_EVENTS_W-1:0]                      acl_csr_corrected_count,
    output mem_error_t                                             acl_csr_uncorrectable,
    output logic           [ACL_EVENTS_W-1:0]                      acl_csr_uncorrectable_count,
    // slot owner of every bank and the codes to write
    output logic           [ACL_TUPLES-1:0][ACL_WAYS-1:0]          build_take_c4,
    output logic           [ACL_TUPLES-1:0][ACL_WAYS-1:0]          scrub_take,
    output logic                                                   scrub_write,
    output logic           [ACL_BUCKET_W-1:0]                      scrub_bucket,
    output logic           [ACL_WAYS-1:0][ACL_ROW_CODE_W-1:0]      access_code,
    output logic           [ACL_ROW_CODE_W-1:0]                    scrub_code_q,
    // lookups to the groups
    output logic                                                   valid_c4,
    output logic           [ACL_TUPLES-1:0]                        possible_c4,
    output logic           [ACL_TUPLES-1:0][ACL_WAYS-1:0][ACL_HASH_W-1:0] hash_c4,
    output acl_key_t                                               raw_c5,
    output logic                                                   epoch_c5,
    output logic           [ACL_TUPLES-1:0][2*ACL_LABEL_W-1:0]     labels_c5,
    // rows that the slot read, per group and way
    input  acl_row_t       [GROUPS-1:0][ACL_WAYS-1:0]              way_row_c6,
    input  logic           [GROUPS-1:0][ACL_WAYS-1:0]              way_corrected_c6,
    input  logic           [GROUPS-1:0][ACL_WAYS-1:0]              way_uncorrectable_c6,
    // group partials
    input  acl_candidate_t [GROUPS-1:0]                            group_c8,
    input  logic           [GROUPS-1:0]                            group_uncorrectable_c7,
    input  acl_error_place_t [GROUPS-1:0]                          group_corrected_c7,
    input  acl_error_place_t [GROUPS-1:0]                          group_uncorrectable_place_c7,
    input  logic           [GROUPS-1:0][GROUP_EVENTS_W-1:0]        group_corrected_count_c7,
    input  logic           [GROUPS-1:0][GROUP_EVENTS_W-1:0]        group_uncorrectable_count_c7
);

  localparam logic [3:0] TABLE_ACL = 4'd10;
  localparam int ERROR_ADDR_W = $bits(acl_csr_corrected.addr);
  localparam int BANKS = ACL_TUPLES * ACL_WAYS;
  localparam int ERROR_BUCKET_W = 8;

  typedef logic [ACL_LABEL_W:0] label_t;

  // descriptors and default actions, one copy per epoch
  acl_tuple_t [1:0][ACL_TUPLES-1:0] tuple_q;
  acl_action_t [1:0] default_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tuple_q <= '0;
      default_q <= '0;
    end else if (build_acl_reg_write.copy) begin
      tuple_q[build_acl_reg_write.epoch] <= tuple_q[!build_acl_reg_write.epoch];
      default_q[build_acl_reg_write.epoch] <= default_q[!build_acl_reg_write.epoch];
    end else begin
      if (build_acl_reg_write.tuple_valid) begin
        tuple_q[build_acl_reg_write.epoch][build_acl_reg_write.tuple] <= build_acl_reg_write.descriptor;
      end
      if (build_acl_reg_write.default_valid) begin
        default_q[build_acl_reg_write.epoch] <= build_acl_reg_write.default_action;
      end
    end
  end

  assign acl_build_tuples = tuple_q;

  // reset sweep, every bank in every cycle
  logic [ACL_BUCKET_W-1:0] clear_index_q;
  logic init_done_q;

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

  assign acl_init_done = init_done_q;

  // token bits down to cycle 7
  logic [7:2] valid_q;
  logic [5:2] slot_q;
  logic epoch_c2;
  logic family_c2;
  acl_key_t raw_c2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      slot_q  <= '0;
    end else begin
      valid_q <= {valid_q[6:2], key_tree_token_c1.valid};
      slot_q  <= {slot_q[4:2], key_tree_token_c1.slot};
    end
  end

  always_ff @(posedge clk) begin
    if (key_tree_token_c1.valid) begin
      epoch_c2 <= key_tree_token_c1.epoch;
      family_c2 <= key_req_c1.family;
      raw_c2.vrf <= key_req_c1.vrf;
      raw_c2.src_addr <= key_req_c1.src_addr;
      raw_c2.dst_addr <= key_req_c1.dst_addr;
      raw_c2.protocol <= key_req_c1.protocol;
      raw_c2.src_port <= key_req_c1.src_port;
      raw_c2.dst_port <= key_req_c1.dst_port;
    end
  end

  // cycle 2: port labels and masked keys per tuple
  label_t [ACL_TUPLES-1:0] src_label_c2;
  label_t [ACL_TUPLES-1:0] dst_label_c2;
  logic [ACL_TUPLES-1:0] possible_c2;
  logic [ACL_TUPLES-1:0][HASH_IN_W-1:0] hash_in_c2;

  always_comb begin
    for (int t = 0; t < ACL_TUPLES; t++) begin
      acl_tuple_t tuple;
      tuple = tuple_q[epoch_c2][t];
      src_label_c2[t] = port_label(key_acl_src_match_c2, tuple.src_ranges);
      dst_label_c2[t] = port_label(key_acl_dst_match_c2, tuple.dst_ranges);
      possible_c2[t] = tuple.family == family_c2 &&
          (tuple.src_port_mode != PORT_RANGE || src_label_c2[t][ACL_LABEL_W]) &&
          (tuple.dst_port_mode != PORT_RANGE || dst_label_c2[t][ACL_LABEL_W]);
      hash_in_c2[t] = hash_input(masked_key(raw_c2, tuple, src_label_c2[t][ACL_LABEL_W-1:0],
                                            dst_label_c2[t][ACL_LABEL_W-1:0]));
    end
  end

  // cycles 3 to 5: the request and labels ride along, to the groups' own copies at cycle 6
  acl_key_t raw_q[3:5];
  logic [6:3] epoch_q;
  logic [ACL_TUPLES-1:0] possible_q[3:4];
  logic [ACL_TUPLES-1:0][2*ACL_LABEL_W-1:0] labels_q[3:5];
  logic [ACL_TUPLES-1:0][HASH_IN_W-1:0] hash_in_c3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      raw_q[3] <= raw_c2;
      epoch_q[3] <= epoch_c2;
      possible_q[3] <= possible_c2;
      hash_in_c3 <= hash_in_c2;
      for (int t = 0; t < ACL_TUPLES; t++) begin
        labels_q[3][t] <= {dst_label_c2[t][ACL_LABEL_W-1:0], src_label_c2[t][ACL_LABEL_W-1:0]};
      end
    end
    if (valid_q[3]) begin
      possible_q[4] <= possible_q[3];
    end
    for (int c = 4; c <= 5; c++) begin
      if (valid_q[c-1]) begin
        raw_q[c] <= raw_q[c-1];
        labels_q[c] <= labels_q[c-1];
      end
    end
    for (int c = 4; c <= 6; c++) begin
      if (valid_q[c-1]) begin
        epoch_q[c] <= epoch_q[c-1];
      end
    end

    // cycle 3: hashes, the groups take the bucket indices in cycle 4
    if (valid_q[3]) begin
      for (int t = 0; t < ACL_TUPLES; t++) begin
        hash_c4[t][0] <= crc(hash_in_c3[t], 1'b0);
        hash_c4[t][1] <= crc(hash_in_c3[t], 1'b1);
      end
    end
  end

  assign valid_c4 = valid_q[4];
  assign possible_c4 = possible_q[4];
  assign raw_c5 = raw_q[5];
  assign epoch_c5 = epoch_q[5];
  assign labels_c5 = labels_q[5];

  // cycle 4: the slot's choice between builder and scrubber
  // Every bank input of the slot is chosen here and registered in each group, a cycle before the
  // banks, so neither the builder's valid nor the scrubber's choice reaches the wide write buses. The
  // builder holds an access until done, so one offered now is still offered in the slot.
  logic access_c4;
  logic [ACL_WAYS-1:0] access_take_c4;
  logic [ACL_WAYS-1:0] access_take_c5;

  assign access_c4 = slot_q[4] && init_done_q;

  always_comb begin
    for (int w = 0; w < ACL_WAYS; w++) begin
      access_take_c4[w] = access_c4 && build_acl_access[w].valid && !acl_build_access_done[w];
    end
  end

  for (genvar w = 0; w < ACL_WAYS; w++) begin : g_encode
    for (genvar g = 0; g < ACL_GRANULES; g++) begin : g_granule
      bf_secded_enc #(
          .DATA_W(GRANULE_DATA_W)
      ) u_enc (
          .data(build_acl_access[w].row[g*GRANULE_DATA_W+:GRANULE_DATA_W]),
          .code(access_code[w][g*GRANULE_CODE_W+:GRANULE_CODE_W])
      );
    end
  end

  // scrubber over banks t * 2 + w (way w of tuple t)
  logic [BANKS-1:0] scrub_busy;
  logic [BANKS-1:0] scrub_build_write;
  logic [BANKS-1:0][ACL_BUCKET_W-1:0] scrub_build_bucket;
  logic scrub_read;
  logic [$clog2(BANKS)-1:0] scrub_bank;
  logic scrub_pass_begin_c4;
  logic scrub_read_c5;
  logic scrub_read_c6;
  logic scrub_encode_q;
  acl_row_t [ACL_WAYS-1:0] slot_row_c6;
  logic [ACL_WAYS-1:0] slot_corrected_c6;
  logic [ACL_WAYS-1:0] slot_uncorrectable_c6;
  logic scrub_way_q;
  acl_row_t scrub_row_q;
  logic [ACL_ROW_CODE_W-1:0] scrub_code;

  // The tuple and bank compares of the slot are decoded here, once for every group, so the
  // groups are alike and one layout serves all four.
  always_comb begin
    for (int t = 0; t < ACL_TUPLES; t++) begin
      for (int w = 0; w < ACL_WAYS; w++) begin
        build_take_c4[t][w] = access_take_c4[w] && build_acl_access[w].tuple == ACL_TUPLE_W'(t);
        scrub_take[t][w] = (scrub_read || scrub_write) && int'(scrub_bank) == t * ACL_WAYS + w;
        scrub_busy[t*ACL_WAYS+w] = access_take_c4[w];
        scrub_build_write[t*ACL_WAYS+w] = build_take_c4[t][w] && build_acl_access[w].write;
        scrub_build_bucket[t*ACL_WAYS+w] = build_acl_access[w].bucket;
      end
    end
  end

  // The slot reads at most one bank of each way, so the groups' rows of a way are joined by an OR.
  always_comb begin
    slot_row_c6 = '0;
    slot_corrected_c6 = '0;
    slot_uncorrectable_c6 = '0;
    for (int g = 0; g < GROUPS; g++) begin
      slot_row_c6 |= way_row_c6[g];
      slot_corrected_c6 |= way_corrected_c6[g];
      slot_uncorrectable_c6 |= way_uncorrectable_c6[g];
    end
  end

  bf_row_scrub #(
      .BANKS(BANKS),
      .BUCKETS(ACL_BUCKETS)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .enable(csr_acl_scrub_enable && init_done_q),
      .slot(access_c4),
      .bank_busy(scrub_busy),
      .build_write(scrub_build_write),
      .build_write_bucket(scrub_build_bucket),
      .return_valid(scrub_read_c6),
      .return_corrected(slot_corrected_c6[scrub_way_q] && !slot_uncorrectable_c6[scrub_way_q]),
      .scrub_read(scrub_read),
      .scrub_write(scrub_write),
      .scrub_bank(scrub_bank),
      .scrub_bucket(scrub_bucket),
      .scrub_pass_begin(scrub_pass_begin_c4)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_take_c5 <= '0;
      scrub_read_c5 <= 1'b0;
      scrub_read_c6 <= 1'b0;
      scrub_encode_q <= 1'b0;
      acl_passes_begin <= 1'b0;
    end else begin
      access_take_c5 <= access_take_c4;
      scrub_read_c5 <= scrub_read;
      scrub_read_c6 <= scrub_read_c5;
      scrub_encode_q <= scrub_read_c6;
      acl_passes_begin <= scrub_pass_begin_c4;
    end
  end

  // Every scrub read loads its corrected row, and the code follows a cycle later. A held
  // write-back is never replaced, because the scrubber reads no row while one is pending.
  always_ff @(posedge clk) begin
    if (scrub_read) begin
      scrub_way_q <= scrub_bank[0];
    end
    if (scrub_read_c6) begin
      scrub_row_q <= slot_row_c6[scrub_way_q];
    end
    if (scrub_encode_q) begin
      scrub_code_q <= scrub_code;
    end
  end

  for (genvar g = 0; g < ACL_GRANULES; g++) begin : g_scrub_encode
    bf_secded_enc #(
        .DATA_W(GRANULE_DATA_W)
    ) u_enc (
        .data(scrub_row_q[g*GRANULE_DATA_W+:GRANULE_DATA_W]),
        .code(scrub_code[g*GRANULE_CODE_W+:GRANULE_CODE_W])
    );
  end

  // builder access: done and read rows two cycles after the slot reaches the banks
  logic [ACL_WAYS-1:0] access_read_c5;
  logic [ACL_WAYS-1:0] access_c6;
  logic [ACL_WAYS-1:0] access_c7;
  logic [ACL_WAYS-1:0] return_valid_c6;
  logic [ACL_WAYS-1:0] return_valid_q;
  logic [ACL_WAYS-1:0] return_uncorrectable_q;
  acl_row_t [ACL_WAYS-1:0] return_row_q;

  always_comb begin
    for (int w = 0; w < ACL_WAYS; w++) begin
      access_read_c5[w] = access_take_c5[w] && !build_acl_access[w].write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_c6 <= '0;
      access_c7 <= '0;
      return_valid_c6 <= '0;
      return_valid_q <= '0;
    end else begin
      for (int w = 0; w < ACL_WAYS; w++) begin
        access_c6[w] <= access_take_c5[w];
      end
      access_c7 <= access_c6;
      return_valid_c6 <= access_read_c5;
      return_valid_q <= return_valid_c6;
    end
  end

  // the access is held until done, so the row that the slot read is the one it names
  always_ff @(posedge clk) begin
    for (int w = 0; w < ACL_WAYS; w++) begin
      if (return_valid_c6[w]) begin
        return_row_q[w] <= slot_row_c6[w];
        return_uncorrectable_q[w] <= slot_uncorrectable_c6[w];
      end
    end
  end

  assign acl_build_access_done = access_c7;
  always_comb begin
    for (int w = 0; w < ACL_WAYS; w++) begin
      acl_build_return[w].valid = return_valid_q[w];
      acl_build_return[w].uncorrectable = return_uncorrectable_q[w];
      acl_build_return[w].row = return_row_q[w];
    end
  end

  // cycle 7: every row read with an error counts once, and the report names the lowest tuple
  // and way, from the groups' partials
  mem_error_t corrected_d;
  mem_error_t uncorrectable_d;
  logic [ACL_EVENTS_W-1:0] corrected_count_d;
  logic [ACL_EVENTS_W-1:0] uncorrectable_count_d;

  function automatic mem_error_t error_report(input int group, input acl_error_place_t place);
    logic [3:0] tuple;
    tuple = 4'(group * GROUP_TUPLES + int'(place.tuple));
    return {place.valid, TABLE_ACL, ERROR_ADDR_W'({tuple, place.way, ERROR_BUCKET_W'(place.bucket)})};
  endfunction

  always_comb begin
    corrected_d = '0;
    uncorrectable_d = '0;
    corrected_count_d = '0;
    uncorrectable_count_d = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_corrected_c7[g].valid) begin
        corrected_d = error_report(g, group_corrected_c7[g]);
      end
      if (group_uncorrectable_place_c7[g].valid) begin
        uncorrectable_d = error_report(g, group_uncorrectable_place_c7[g]);
      end
      corrected_count_d += ACL_EVENTS_W'(group_corrected_count_c7[g]);
      uncorrectable_count_d += ACL_EVENTS_W'(group_uncorrectable_count_c7[g]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_csr_corrected <= '0;
      acl_csr_uncorrectable <= '0;
      acl_csr_corrected_count <= '0;
      acl_csr_uncorrectable_count <= '0;
    end else begin
      acl_csr_corrected <= corrected_d;
      acl_csr_uncorrectable <= uncorrectable_d;
      acl_csr_corrected_count <= corrected_count_d;
      acl_csr_uncorrectable_count <= uncorrectable_count_d;
    end
  end

  // cycles 7 to 25: reduction, default action and delay
  logic epoch_c7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      epoch_c7 <= epoch_q[6];
    end
  end

  bf_acl_reduce #(
      .GROUPS(GROUPS)
  ) u_reduce (
      .clk(clk),
      .rst_n(rst_n),
      .valid_c7(valid_q[7]),
      .epoch_c7(epoch_c7),
      .uncorrectable_c7(|group_uncorrectable_c7),
      .group_c8(group_c8),
      .default_action(default_q),
      .acl_nh_result_c25(acl_nh_result_c25)
  );

endmodule
