module bf_nh
  import bf_pkg::*;
  import bf_mem_array_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  tree_result_t             tree_nh_result_c25,
    input  host_result_t             host_nh_result_c25,
    input  acl_result_t              acl_nh_result_c25,
    input  nh_access_t               build_nh_access,
    output logic                     nh_build_access_done,
    output nh_return_t               nh_build_return,
    output logic                     m_res_tvalid,
    output logic         [RES_W-1:0] m_res_tdata,
    output logic                     nh_mem_exit,
    output logic                     nh_mem_exit_epoch,
    output mem_error_t               nh_csr_corrected,
    output logic [NH_EVENTS_W-1:0]   nh_csr_corrected_count,
    output mem_error_t               nh_csr_uncorrectable
);

  localparam int GROUP_ADDR_W = GROUP_IDX_W + 1;
  localparam int NH_ADDR_W = NH_IDX_W + 1;
  localparam int SIZE_W = 7;
  localparam int PRODUCT_W = HASH_W + SIZE_W;
  localparam int ERROR_ADDR_W = $bits(nh_csr_corrected.addr);
  localparam logic [3:0] TABLE_GROUP = 4'd6;
  localparam logic [3:0] TABLE_NH = 4'd7;
  localparam int NH_GROUPS = array_groups(NH_CODE_W, 2 * NH_ENTRIES);
  localparam int NH_ROW_GROUPS = row_groups(NH_CODE_W, 2 * NH_ENTRIES);

  // Two check bits are inverted on a poisoned write. The word then decodes uncorrectable
  // and keeps its data bits.
  localparam logic [SIZE_CODE_W-1:0] SIZE_POISON = SIZE_CODE_W'(3'b110);
  localparam logic [NH_CODE_W-1:0] NH_POISON = NH_CODE_W'(3'b110);

  typedef struct packed {
    logic epoch;
    logic [TAG_W-1:0] tag;
    logic [HASH_W-1:0] hash;
    logic hit;
    logic uncorrectable;
    route_source_e source;
    logic [7:0] length;
    logic ecmp;
    logic [NH_W-1:0] index;
    logic acl_hit;
    acl_action_e acl_action;
    logic [ACL_COUNT_W-1:0] acl_count;
  } lookup_t;

  typedef struct packed {
    nh_op_e op;
    logic epoch;
    logic [NH_W-1:0] index;
    logic [NH_DATA_W-1:0] data;
    logic poison;
  } access_t;

  typedef struct packed {
    logic [NH_W-1:0] nh_index;
    logic [MEMBER_IDX_W-1:0] member;
    logic group_corrected;
    logic group_uncorrectable;
  } choice_t;

  typedef struct packed {
    logic [3:0] table_id;
    logic [ERROR_ADDR_W-1:0] addr;
  } event_t;

  // 3:2 compressor on whole rows
  function automatic logic [2*PRODUCT_W-1:0] compress(
      input logic [PRODUCT_W-1:0] a, input logic [PRODUCT_W-1:0] b, input logic [PRODUCT_W-1:0] c);
    logic [PRODUCT_W-1:0] sum;
    logic [PRODUCT_W-1:0] carry;
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return {carry, sum};
  endfunction

  // pipeline control, indexed by cycle
  logic [29:26] valid_q;
  logic [29:26] probe_q;
  logic [29:26] access_valid_q;
  lookup_t lookup_q[26:29];
  access_t access_q[26:29];

  // cycle 25: merge and member-word address
  lookup_t lookup_c25;
  logic slot_access_c25;
  logic slot_group_op_c25;
  logic group_read_c25;
  logic [GROUP_ADDR_W-1:0] group_addr_c25;
  logic [GROUP_WORD_W-1:0] group_code_c25;
  logic [GROUP_WORD_W-1:0] group_wdata_c25;
  logic [GROUP_WORD_W-1:0] group_rdata_c26;

  always_comb begin
    lookup_c25 = '0;
    lookup_c25.epoch = tree_nh_result_c25.epoch;
    lookup_c25.tag = tree_nh_result_c25.tag;
    lookup_c25.hash = tree_nh_result_c25.hash;
    lookup_c25.acl_hit = acl_nh_result_c25.hit;
    lookup_c25.acl_action = acl_nh_result_c25.action;
    lookup_c25.acl_count = acl_nh_result_c25.count;

    if (host_nh_result_c25.hit) begin
      lookup_c25.hit = 1'b1;
      lookup_c25.source = host_nh_result_c25.source;
      lookup_c25.length = host_nh_result_c25.length;
      lookup_c25.ecmp = host_nh_result_c25.ecmp;
      lookup_c25.index = host_nh_result_c25.index;
    end else if (tree_nh_result_c25.route.valid) begin
      lookup_c25.hit = 1'b1;
      lookup_c25.source = SRC_TREE;
      lookup_c25.length = 8'(tree_nh_result_c25.route.length);
      lookup_c25.ecmp = tree_nh_result_c25.route.ecmp;
      lookup_c25.index = tree_nh_result_c25.route.index;
    end

    // a redirect, from a rule or the default action, is forwarded even without a route, and
    // keeps the route's source and length
    if (acl_nh_result_c25.action == ACL_REDIRECT) begin
      lookup_c25.hit   = 1'b1;
      lookup_c25.ecmp  = acl_nh_result_c25.redirect_ecmp;
      lookup_c25.index = acl_nh_result_c25.redirect_index;
    end

    if (tree_nh_result_c25.uncorrectable || host_nh_result_c25.uncorrectable ||
        acl_nh_result_c25.uncorrectable) begin
      lookup_c25.uncorrectable = 1'b1;
      lookup_c25.hit = 1'b0;
      lookup_c25.source = SRC_NONE;
      lookup_c25.length = '0;
      lookup_c25.ecmp = 1'b0;
      lookup_c25.index = '0;
    end
  end

  assign slot_access_c25 = tree_nh_result_c25.slot && build_nh_access.valid;
  assign slot_group_op_c25 = slot_access_c25 &&
      (build_nh_access.op == NH_OP_READ_GROUP || build_nh_access.op == NH_OP_WRITE_GROUP);
  assign group_read_c25 = tree_nh_result_c25.valid && lookup_c25.hit && lookup_c25.ecmp;

  always_comb begin
    if (slot_group_op_c25) begin
      group_addr_c25 = {build_nh_access.epoch, build_nh_access.index[GROUP_IDX_W-1:0]};
    end else begin
      group_addr_c25 = {tree_nh_result_c25.epoch, lookup_c25.index[GROUP_IDX_W-1:0]};
    end
  end

  // group word encode
  bf_secded_enc #(
      .DATA_W(SIZE_DATA_W)
  ) u_size_enc (
      .data({1'b0, build_nh_access.size}),
      .code(group_code_c25[SIZE_CODE_W-1:0])
  );

  for (genvar m = 0; m < MEMBERS; m++) begin : g_member_enc
    bf_secded_enc #(
        .DATA_W(MEMBER_DATA_W)
    ) u_enc (
        .data(build_nh_access.members[m]),
        .code(group_code_c25[SIZE_CODE_W+MEMBER_CODE_W*m+:MEMBER_CODE_W])
    );
  end

  // a poisoned group fails every lookup through its size word
  assign group_wdata_c25 = group_code_c25 ^
      GROUP_WORD_W'(build_nh_access.poison ? SIZE_POISON : '0);

  bf_ram_sp #(
      .WIDTH(GROUP_WORD_W),
      .DEPTH(2 * GROUP_ENTRIES)
  ) u_group_ram (
      .clk(clk),
      .enable(group_read_c25 || slot_group_op_c25),
      .write(slot_group_op_c25 && build_nh_access.op == NH_OP_WRITE_GROUP),
      .addr(group_addr_c25),
      .wdata(group_wdata_c25),
      .rdata(group_rdata_c26)
  );

  // stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      probe_q <= '0;
      access_valid_q <= '0;
    end else begin
      valid_q <= {valid_q[28:26], tree_nh_result_c25.valid};
      probe_q <= {probe_q[28:26], tree_nh_result_c25.probe};
      access_valid_q <= {access_valid_q[28:26], slot_access_c25};
    end
  end

  always_ff @(posedge clk) begin
    if (tree_nh_result_c25.valid || tree_nh_result_c25.probe) begin
      lookup_q[26] <= lookup_c25;
    end
    if (slot_access_c25) begin
      access_q[26].op <= build_nh_access.op;
      access_q[26].epoch <= build_nh_access.epoch;
      access_q[26].index <= build_nh_access.index;
      access_q[26].data <= build_nh_access.data;
      access_q[26].poison <= build_nh_access.poison;
    end
    for (int c = 27; c <= 29; c++) begin
      if (valid_q[c-1] || probe_q[c-1]) begin
        lookup_q[c] <= lookup_q[c-1];
      end
      if (access_valid_q[c-1]) begin
        access_q[c] <= access_q[c-1];
      end
    end
  end

  // cycle 26: member-word read
  logic group_use_c26;
  logic group_use_c27;
  logic group_read_op_c26;
  logic group_read_op_c27;
  logic [GROUP_WORD_W-1:0] group_word_c27;

  assign group_read_op_c26 = access_valid_q[26] && access_q[26].op == NH_OP_READ_GROUP;
  assign group_use_c26 = (valid_q[26] && lookup_q[26].hit && lookup_q[26].ecmp) || group_read_op_c26;

  always_ff @(posedge clk) begin
    if (group_use_c26) begin
      group_word_c27 <= group_rdata_c26;
    end
  end

  assign group_read_op_c27 = access_valid_q[27] && access_q[27].op == NH_OP_READ_GROUP;
  assign group_use_c27 = (valid_q[27] && lookup_q[27].hit && lookup_q[27].ecmp) || group_read_op_c27;

  // cycle 27: correct size and members, carry-save multiply
  logic [SIZE_DATA_W-1:0] size_data_c27;
  logic size_corrected_c27;
  logic size_uncorrectable_c27;
  logic [MEMBERS-1:0][MEMBER_DATA_W-1:0] member_data_c27;
  logic [MEMBERS-1:0] member_corrected_c27;
  logic [MEMBERS-1:0] member_uncorrectable_c27;
  logic [PRODUCT_W-1:0] product_sum_c27;
  logic [PRODUCT_W-1:0] product_carry_c27;

  bf_secded_dec #(
      .DATA_W(SIZE_DATA_W)
  ) u_size_dec (
      .code(group_word_c27[SIZE_CODE_W-1:0]),
      .data(size_data_c27),
      .corrected(size_corrected_c27),
      .uncorrectable(size_uncorrectable_c27)
  );

  for (genvar m = 0; m < MEMBERS; m++) begin : g_member_dec
    bf_secded_dec #(
        .DATA_W(MEMBER_DATA_W)
    ) u_dec (
        .code(group_word_c27[SIZE_CODE_W+MEMBER_CODE_W*m+:MEMBER_CODE_W]),
        .data(member_data_c27[m]),
        .corrected(member_corrected_c27[m]),
        .uncorrectable(member_uncorrectable_c27[m])
    );
  end

  always_comb begin
    logic [SIZE_W-1:0][PRODUCT_W-1:0] partial;
    logic [2*PRODUCT_W-1:0] level_a;
    logic [2*PRODUCT_W-1:0] level_b;
    logic [2*PRODUCT_W-1:0] level_c;
    logic [2*PRODUCT_W-1:0] level_d;
    logic [2*PRODUCT_W-1:0] level_e;
    for (int i = 0; i < SIZE_W; i++) begin
      partial[i] = size_data_c27[i] ? (PRODUCT_W'(lookup_q[27].hash) << i) : '0;
    end
    level_a = compress(partial[0], partial[1], partial[2]);
    level_b = compress(partial[3], partial[4], partial[5]);
    level_c =
        compress(level_a[PRODUCT_W-1:0], level_a[2*PRODUCT_W-1:PRODUCT_W], level_b[PRODUCT_W-1:0]);
    level_d = compress(level_c[PRODUCT_W-1:0], level_c[2*PRODUCT_W-1:PRODUCT_W],
                       level_b[2*PRODUCT_W-1:PRODUCT_W]);
    level_e = compress(level_d[PRODUCT_W-1:0], level_d[2*PRODUCT_W-1:PRODUCT_W], partial[6]);
    product_sum_c27 = level_e[PRODUCT_W-1:0];
    product_carry_c27 = level_e[2*PRODUCT_W-1:PRODUCT_W];
  end

  logic [MEMBERS-1:0][MEMBER_DATA_W-1:0] member_data_c28;
  logic [MEMBERS-1:0] member_corrected_c28;
  logic [MEMBERS-1:0] member_uncorrectable_c28;
  logic [SIZE_W-1:0] size_c28;
  logic size_corrected_c28;
  logic size_uncorrectable_c28;
  logic word_uncorrectable_c28;
  // the top product bit only matters for sizes above 64
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product_sum_c28;
  logic [PRODUCT_W-1:0] product_carry_c28;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (group_use_c27) begin
      member_data_c28 <= member_data_c27;
      member_corrected_c28 <= member_corrected_c27;
      member_uncorrectable_c28 <= member_uncorrectable_c27;
      size_c28 <= size_data_c27[SIZE_W-1:0];
      size_corrected_c28 <= size_corrected_c27;
      size_uncorrectable_c28 <= size_uncorrectable_c27;
      word_uncorrectable_c28 <= size_uncorrectable_c27 || (|member_uncorrectable_c27);
      product_sum_c28 <= product_sum_c27;
      product_carry_c28 <= product_carry_c27;
    end
  end

  // cycle 28: final add, member select, next-hop address
  logic [HASH_W:0] product_low_c28;
  logic [MEMBER_IDX_W-1:0] member_base_c28;
  logic [MEMBER_IDX_W-1:0] member_next_c28;
  logic [MEMBER_IDX_W-1:0] member_c28;
  logic [MEMBER_DATA_W+1:0] pick_base_c28;
  logic [MEMBER_DATA_W+1:0] pick_next_c28;
  logic [MEMBER_DATA_W+1:0] pick_c28;
  choice_t choice_c28;
  choice_t choice_q;
  logic nh_read_c28;
  logic [NH_ADDR_W-1:0] lookup_addr_c28;
  logic [NH_GROUPS-1:0] nh_enable_c28;
  logic [NH_GROUPS-1:0][NH_ADDR_W-1:0] nh_addr_c28;
  logic [NH_CODE_W-1:0] nh_rdata_c29;

  // the member select runs beside the low add for both possible carries, and the carry out of
  // bit 31 picks one at the end, so the 64:1 select does not wait for the whole add; sizes above
  // 64 are never written, so the member index keeps only its low six bits
  assign product_low_c28 = {1'b0, product_sum_c28[HASH_W-1:0]} + {1'b0, product_carry_c28[HASH_W-1:0]};
  assign member_base_c28 = product_sum_c28[HASH_W+:MEMBER_IDX_W] + product_carry_c28[HASH_W+:MEMBER_IDX_W];
  assign member_next_c28 = member_base_c28 + 1'b1;
  assign pick_base_c28 = {
    member_corrected_c28[member_base_c28],
    member_uncorrectable_c28[member_base_c28],
    member_data_c28[member_base_c28]
  };
  assign pick_next_c28 = {
    member_corrected_c28[member_next_c28],
    member_uncorrectable_c28[member_next_c28],
    member_data_c28[member_next_c28]
  };
  assign member_c28 = product_low_c28[HASH_W] ? member_next_c28 : member_base_c28;
  assign pick_c28 = product_low_c28[HASH_W] ? pick_next_c28 : pick_base_c28;

  always_comb begin
    choice_c28 = '0;
    if (lookup_q[28].ecmp) begin
      choice_c28.nh_index = pick_c28[MEMBER_DATA_W-1:0];
      choice_c28.member = member_c28;
      choice_c28.group_corrected = size_corrected_c28 || pick_c28[MEMBER_DATA_W+1];
      choice_c28.group_uncorrectable = size_uncorrectable_c28 || pick_c28[MEMBER_DATA_W];
    end else begin
      choice_c28.nh_index = lookup_q[28].index;
    end
  end

  // builder access to the next-hop RAM, encoded in cycle 27
  // Every group of next-hop macros takes its own copy of the access, loaded together with
  // access_q[28], because one register cannot drive the pins of all of them in a cycle. The keep
  // stops synthesis from joining the copies again.
  logic [NH_CODE_W-1:0] nh_wdata_c27;
  (* keep *) logic [NH_GROUPS-1:0] nh_access_q;
  (* keep *) logic [NH_GROUPS-1:0] nh_write_q;
  (* keep *) logic [NH_GROUPS-1:0][NH_ADDR_W-1:0] nh_access_addr_q;
  (* keep *) logic [NH_ROW_GROUPS-1:0][NH_CODE_W-1:0] nh_wdata_q;

  bf_secded_enc #(
      .DATA_W(NH_DATA_W)
  ) u_nh_enc (
      .data(access_q[27].data),
      .code(nh_wdata_c27)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nh_access_q <= '0;
      nh_write_q <= '0;
    end else begin
      nh_access_q <= {NH_GROUPS{access_valid_q[27] &&
          (access_q[27].op == NH_OP_READ_NH || access_q[27].op == NH_OP_WRITE_NH)}};
      nh_write_q <= {NH_GROUPS{access_valid_q[27] && access_q[27].op == NH_OP_WRITE_NH}};
    end
  end

  // The copies load every cycle, so no hold mux hangs on their outputs, and are read only in
  // the cycle after access_valid_q[27].
  always_ff @(posedge clk) begin
    nh_access_addr_q <= {NH_GROUPS{access_q[27].epoch, access_q[27].index[NH_IDX_W-1:0]}};
    nh_wdata_q <= {NH_ROW_GROUPS{nh_wdata_c27 ^ (access_q[27].poison ? NH_POISON : '0)}};
  end

  assign nh_read_c28 = valid_q[28] && lookup_q[28].hit;
  assign lookup_addr_c28 = {lookup_q[28].epoch, choice_c28.nh_index[NH_IDX_W-1:0]};

  for (genvar g = 0; g < NH_GROUPS; g++) begin : g_nh_group
    assign nh_enable_c28[g] = nh_read_c28 || nh_access_q[g];
    assign nh_addr_c28[g] = nh_access_q[g] ? nh_access_addr_q[g] : lookup_addr_c28;
  end

  bf_mem_array #(
      .WIDTH(NH_CODE_W),
      .DEPTH(2 * NH_ENTRIES)
  ) u_nh_ram (
      .clk(clk),
      .rst_n(rst_n),
      .enable(nh_enable_c28),
      .write(nh_write_q),
      .addr(nh_addr_c28),
      .wdata(nh_wdata_q),
      .rdata(nh_rdata_c29)
  );

  always_ff @(posedge clk) begin
    if (valid_q[28]) begin
      choice_q <= choice_c28;
    end
  end

  // cycle 29: next-hop correct and result
  logic [NH_DATA_W-1:0] nh_data_c29;
  logic nh_corrected_c29;
  logic nh_uncorrectable_c29;
  logic group_used_c29;
  logic nh_used_c29;
  logic uncorrectable_c29;
  logic route_hit_c29;
  result_t result_c29;
  result_t result_q;
  logic result_valid_q;
  logic exit_q;
  logic exit_epoch_q;

  bf_secded_dec #(
      .DATA_W(NH_DATA_W)
  ) u_nh_dec (
      .code(nh_rdata_c29),
      .data(nh_data_c29),
      .corrected(nh_corrected_c29),
      .uncorrectable(nh_uncorrectable_c29)
  );

  assign group_used_c29 = valid_q[29] && lookup_q[29].hit && lookup_q[29].ecmp;
  assign nh_used_c29 = valid_q[29] && lookup_q[29].hit && !(lookup_q[29].ecmp && choice_q.group_uncorrectable);
  assign uncorrectable_c29 = lookup_q[29].uncorrectable || (group_used_c29 && choice_q.group_uncorrectable) ||
      (nh_used_c29 && nh_uncorrectable_c29);
  assign route_hit_c29 = lookup_q[29].hit && !uncorrectable_c29;

  always_comb begin
    result_c29 = '0;
    result_c29.tag = lookup_q[29].tag;
    result_c29.epoch = lookup_q[29].epoch;
    result_c29.acl_hit = lookup_q[29].acl_hit;
    result_c29.acl_action = lookup_q[29].acl_action;
    result_c29.acl_count = lookup_q[29].acl_count;
    result_c29.uncorrectable = uncorrectable_c29;
    result_c29.route_hit = route_hit_c29;
    if (route_hit_c29) begin
      result_c29.source = lookup_q[29].source;
      result_c29.prefix_len = lookup_q[29].length;
      result_c29.ecmp = lookup_q[29].ecmp;
      result_c29.member = choice_q.member;
      result_c29.nh_index = choice_q.nh_index;
      result_c29.nh_data = nh_data_c29;
    end else begin
      result_c29.source = SRC_NONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      exit_q <= 1'b0;
    end else begin
      result_valid_q <= valid_q[29];
      exit_q <= valid_q[29] || probe_q[29];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[29]) begin
      result_q <= result_c29;
    end
    if (valid_q[29] || probe_q[29]) begin
      exit_epoch_q <= lookup_q[29].epoch;
    end
  end

  assign m_res_tvalid = result_valid_q;
  assign m_res_tdata = result_q;
  assign nh_mem_exit = exit_q;
  assign nh_mem_exit_epoch = exit_epoch_q;

  // builder access return
  // done and read data come 3 cycles after the slot token is on tree_nh_result_c25 for a group
  // access (its cycle 28, read data straight from the member registers) and 5 cycles after for a
  // next-hop access (its cycle 30); read data is valid in the done cycle only
  logic group_done_c28;
  logic nh_done_q;
  logic nh_read_done_q;
  logic nh_return_uncorrectable_q;
  logic [NH_DATA_W-1:0] nh_return_data_q;
  logic slot_nh_op_c29;

  assign group_done_c28 = access_valid_q[28] &&
      (access_q[28].op == NH_OP_READ_GROUP || access_q[28].op == NH_OP_WRITE_GROUP);
  assign slot_nh_op_c29 = access_valid_q[29] &&
      (access_q[29].op == NH_OP_READ_NH || access_q[29].op == NH_OP_WRITE_NH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nh_done_q <= 1'b0;
      nh_read_done_q <= 1'b0;
    end else begin
      nh_done_q <= slot_nh_op_c29;
      nh_read_done_q <= slot_nh_op_c29 && access_q[29].op == NH_OP_READ_NH;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_nh_op_c29) begin
      nh_return_data_q <= nh_data_c29;
      nh_return_uncorrectable_q <= nh_uncorrectable_c29;
    end
  end

  assign nh_build_access_done = group_done_c28 || nh_done_q;

  always_comb begin
    nh_build_return.valid = (group_done_c28 && access_q[28].op == NH_OP_READ_GROUP) || nh_read_done_q;
    nh_build_return.uncorrectable = group_done_c28 ? word_uncorrectable_c28 : nh_return_uncorrectable_q;
    nh_build_return.data = nh_return_data_q;
    nh_build_return.size = size_c28;
    nh_build_return.members = member_data_c28;
  end

  // error events
  // Only lookups count. A builder read copies the active entry for the replay, and an entry
  // never written since power-up holds random bits, so counting it would report false errors.
  // A lookup can correct its member word and its next-hop word in the same cycle. Both are
  // counted at once, and the report names the next-hop word.
  logic group_corrected_c29;
  logic group_uncorrectable_c29;
  logic nh_event_corrected_c29;
  logic nh_event_uncorrectable_c29;
  event_t group_event_c29;
  event_t nh_event_c29;
  mem_error_t corrected_d;
  mem_error_t corrected_q;
  logic [NH_EVENTS_W-1:0] corrected_count_q;
  mem_error_t uncorrectable_d;
  mem_error_t uncorrectable_q;

  assign group_uncorrectable_c29 = group_used_c29 && choice_q.group_uncorrectable;
  assign group_corrected_c29 = group_used_c29 && choice_q.group_corrected && !choice_q.group_uncorrectable;
  assign nh_event_uncorrectable_c29 = nh_used_c29 && nh_uncorrectable_c29;
  assign nh_event_corrected_c29 = nh_used_c29 && nh_corrected_c29;

  always_comb begin
    group_event_c29.table_id = TABLE_GROUP;
    group_event_c29.addr = ERROR_ADDR_W'({lookup_q[29].epoch, lookup_q[29].index[GROUP_IDX_W-1:0]});
    nh_event_c29.table_id = TABLE_NH;
    nh_event_c29.addr = ERROR_ADDR_W'({lookup_q[29].epoch, choice_q.nh_index[NH_IDX_W-1:0]});
  end

  always_comb begin
    corrected_d = '0;
    if (nh_event_corrected_c29) begin
      corrected_d = {1'b1, nh_event_c29};
    end else if (group_corrected_c29) begin
      corrected_d = {1'b1, group_event_c29};
    end

    // at most one uncorrectable word per lookup, because a bad member word skips the next hop
    uncorrectable_d = '0;
    if (group_uncorrectable_c29) begin
      uncorrectable_d = {1'b1, group_event_c29};
    end else if (nh_event_uncorrectable_c29) begin
      uncorrectable_d = {1'b1, nh_event_c29};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q <= '0;
      corrected_count_q <= '0;
      uncorrectable_q <= '0;
    end else begin
      corrected_q <= corrected_d;
      corrected_count_q <= NH_EVENTS_W'(nh_event_corrected_c29) + NH_EVENTS_W'(group_corrected_c29);
      uncorrectable_q <= uncorrectable_d;
    end
  end

  assign nh_csr_corrected = corrected_q;
  assign nh_csr_corrected_count = corrected_count_q;
  assign nh_csr_uncorrectable = uncorrectable_q;

endmodule
