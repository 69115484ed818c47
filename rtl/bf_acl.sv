module bf_acl
  import bf_pkg::*;
  import bf_acl_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  token_t                                          key_tree_token_c1,
    input  request_t                                        key_req_c1,
    input  logic           [ACL_RANGES-1:0]                 key_acl_src_match_c2,
    input  logic           [ACL_RANGES-1:0]                 key_acl_dst_match_c2,
    input  acl_reg_write_t                                  build_acl_reg_write,
    output acl_tuple_t     [1:0][ACL_TUPLES-1:0]            acl_build_tuples,
    input  acl_access_t    [ACL_WAYS-1:0]                   build_acl_access,
    output logic           [ACL_WAYS-1:0]                   acl_build_access_done,
    output acl_return_t    [ACL_WAYS-1:0]                   acl_build_return,
    output acl_result_t                                     acl_nh_result_c25,
    output logic                                            acl_init_done,
    input  logic                                            csr_acl_scrub_enable,
    output logic                                            acl_passes_begin,
    output mem_error_t                                      acl_csr_corrected,
    output logic           [ACL_EVENTS_W-1:0]               acl_csr_corrected_count,
    output mem_error_t                                      acl_csr_uncorrectable,
    output logic           [ACL_EVENTS_W-1:0]               acl_csr_uncorrectable_count
);

  localparam int GROUPS = ACL_TUPLES / GROUP_TUPLES;

  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0] build_take_c4;
  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0] scrub_take;
  logic scrub_write;
  logic [ACL_BUCKET_W-1:0] scrub_bucket;
  logic [ACL_WAYS-1:0][ACL_ROW_CODE_W-1:0] access_code;
  logic [ACL_ROW_CODE_W-1:0] scrub_code_q;
  logic valid_c4;
  logic [ACL_TUPLES-1:0] possible_c4;
  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0][ACL_HASH_W-1:0] hash_c4;
  acl_key_t raw_c5;
  logic epoch_c5;
  logic [ACL_TUPLES-1:0][2*ACL_LABEL_W-1:0] labels_c5;
  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0] ram_enable;
  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0] ram_write;
  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0][ACL_BUCKET_W-1:0] ram_addr;
  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0][ACL_ROW_CODE_W-1:0] ram_wdata;
  logic [ACL_TUPLES-1:0] lookup_c6;
  logic [GROUPS-1:0] epoch_c6;
  acl_key_t [ACL_TUPLES-1:0] key_c6;
  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0] slot_read_c6;
  acl_row_t [ACL_TUPLES-1:0][ACL_WAYS-1:0] slot_row_c6;
  acl_row_t [GROUPS-1:0][ACL_WAYS-1:0] way_row_c6;
  logic [GROUPS-1:0][ACL_WAYS-1:0] way_corrected_c6;
  logic [GROUPS-1:0][ACL_WAYS-1:0] way_uncorrectable_c6;
  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0] row_corrected_c6;
  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0] row_uncorrectable_c6;
  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0] read_c6;
  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0][ACL_BUCKET_W-1:0] addr_c6;
  logic [ACL_TUPLES-1:0] hit_c7;
  acl_half_t [ACL_TUPLES-1:0] half_c7;
  acl_candidate_t [GROUPS-1:0] group_c8;
  logic [GROUPS-1:0] group_uncorrectable_c7;
  acl_error_place_t [GROUPS-1:0] group_corrected_c7;
  acl_error_place_t [GROUPS-1:0] group_uncorrectable_place_c7;
  logic [GROUPS-1:0][GROUP_EVENTS_W-1:0] group_corrected_count_c7;
  logic [GROUPS-1:0][GROUP_EVENTS_W-1:0] group_uncorrectable_count_c7;

  // descriptors, hashes, slot, scrubber, builder returns, error counts and reduction
  bf_acl_stage u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .key_tree_token_c1(key_tree_token_c1),
      .key_req_c1(key_req_c1),
      .key_acl_src_match_c2(key_acl_src_match_c2),
      .key_acl_dst_match_c2(key_acl_dst_match_c2),
      .build_acl_reg_write(build_acl_reg_write),
      .acl_build_tuples(acl_build_tuples),
      .build_acl_access(build_acl_access),
      .acl_build_access_done(acl_build_access_done),
      .acl_build_return(acl_build_return),
      .acl_nh_result_c25(acl_nh_result_c25),
      .acl_init_done(acl_init_done),
      .csr_acl_scrub_enable(csr_acl_scrub_enable),
      .acl_passes_begin(acl_passes_begin),
      .acl_csr_corrected(acl_csr_corrected),
      .acl_csr_corrected_count(acl_csr_corrected_count),
      .acl_csr_uncorrectable(acl_csr_uncorrectable),
      .acl_csr_uncorrectable_count(acl_csr_uncorrectable_count),
      .build_take_c4(build_take_c4),
      .scrub_take(scrub_take),
      .scrub_write(scrub_write),
      .scrub_bucket(scrub_bucket),
      .access_code(access_code),
      .scrub_code_q(scrub_code_q),
      .valid_c4(valid_c4),
      .possible_c4(possible_c4),
      .hash_c4(hash_c4),
      .raw_c5(raw_c5),
      .epoch_c5(epoch_c5),
      .labels_c5(labels_c5),
      .way_row_c6(way_row_c6),
      .way_corrected_c6(way_corrected_c6),
      .way_uncorrectable_c6(way_uncorrectable_c6),
      .group_c8(group_c8),
      .group_uncorrectable_c7(group_uncorrectable_c7),
      .group_corrected_c7(group_corrected_c7),
      .group_uncorrectable_place_c7(group_uncorrectable_place_c7),
      .group_corrected_count_c7(group_corrected_count_c7),
      .group_uncorrectable_count_c7(group_uncorrectable_count_c7)
  );

  // tuple groups and their tables
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int FIRST = g * GROUP_TUPLES;

    bf_acl_group u_group (
        .clk(clk),
        .rst_n(rst_n),
        .build_take_c4(build_take_c4[FIRST+:GROUP_TUPLES]),
        .build_acl_access(build_acl_access),
        .access_code(access_code),
        .scrub_take(scrub_take[FIRST+:GROUP_TUPLES]),
        .scrub_write(scrub_write),
        .scrub_bucket(scrub_bucket),
        .scrub_code_q(scrub_code_q),
        .valid_c4(valid_c4),
        .possible_c4(possible_c4[FIRST+:GROUP_TUPLES]),
        .hash_c4(hash_c4[FIRST+:GROUP_TUPLES]),
        .raw_c5(raw_c5),
        .epoch_c5(epoch_c5),
        .labels_c5(labels_c5[FIRST+:GROUP_TUPLES]),
        .tuples({acl_build_tuples[1][FIRST+:GROUP_TUPLES], acl_build_tuples[0][FIRST+:GROUP_TUPLES]}),
        .ram_enable(ram_enable[FIRST+:GROUP_TUPLES]),
        .ram_write(ram_write[FIRST+:GROUP_TUPLES]),
        .ram_addr(ram_addr[FIRST+:GROUP_TUPLES]),
        .ram_wdata(ram_wdata[FIRST+:GROUP_TUPLES]),
        .lookup_c6(lookup_c6[FIRST+:GROUP_TUPLES]),
        .epoch_c6(epoch_c6[g]),
        .key_c6(key_c6[FIRST+:GROUP_TUPLES]),
        .slot_read_c6(slot_read_c6[FIRST+:GROUP_TUPLES]),
        .read_c6(read_c6[FIRST+:GROUP_TUPLES]),
        .addr_c6(addr_c6[FIRST+:GROUP_TUPLES]),
        .row_corrected_c6(row_corrected_c6[FIRST+:GROUP_TUPLES]),
        .row_uncorrectable_c6(row_uncorrectable_c6[FIRST+:GROUP_TUPLES]),
        .slot_row_c6(slot_row_c6[FIRST+:GROUP_TUPLES]),
        .hit_c7(hit_c7[FIRST+:GROUP_TUPLES]),
        .half_c7(half_c7[FIRST+:GROUP_TUPLES]),
        .way_row_c6(way_row_c6[g]),
        .way_corrected_c6(way_corrected_c6[g]),
        .way_uncorrectable_c6(way_uncorrectable_c6[g]),
        .candidate_c8(group_c8[g]),
        .uncorrectable_c7(group_uncorrectable_c7[g]),
        .corrected_c7(group_corrected_c7[g]),
        .uncorrectable_place_c7(group_uncorrectable_place_c7[g]),
        .corrected_count_c7(group_corrected_count_c7[g]),
        .uncorrectable_count_c7(group_uncorrectable_count_c7[g])
    );
  end

  for (genvar t = 0; t < ACL_TUPLES; t++) begin : g_tuple
    bf_acl_tuple u_tuple (
        .clk(clk),
        .rst_n(rst_n),
        .ram_enable(ram_enable[t]),
        .ram_write(ram_write[t]),
        .ram_addr(ram_addr[t]),
        .ram_wdata(ram_wdata[t]),
        .lookup_c6(lookup_c6[t]),
        .epoch_c6(epoch_c6[t/GROUP_TUPLES]),
        .key_c6(key_c6[t]),
        .slot_read_c6(slot_read_c6[t]),
        .slot_row_c6(slot_row_c6[t]),
        .row_corrected_c6(row_corrected_c6[t]),
        .row_uncorrectable_c6(row_uncorrectable_c6[t]),
        .read_c6(read_c6[t]),
        .addr_c6(addr_c6[t]),
        .hit_c7(hit_c7[t]),
        .half_c7(half_c7[t])
    );
  end

endmodule
