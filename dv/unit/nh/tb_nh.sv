module tb_nh;
  import bf_pkg::*;

  localparam int CYCLES = 30000;
  localparam int GROUP_DEPTH = 2 * GROUP_ENTRIES;
  localparam int NH_DEPTH = 2 * NH_ENTRIES;
  localparam int GROUP_MASK = GROUP_ENTRIES - 1;
  localparam int NH_MASK = NH_ENTRIES - 1;

  logic clk;
  logic rst_n;
  tree_result_t tree_nh_result_c25;
  host_result_t host_nh_result_c25;
  acl_result_t acl_nh_result_c25;
  nh_access_t build_nh_access;
  logic nh_build_access_done;
  nh_return_t nh_build_return;
  logic m_res_tvalid;
  logic [RES_W-1:0] m_res_tdata;
  logic nh_mem_exit;
  logic nh_mem_exit_epoch;
  mem_error_t nh_csr_corrected;
  logic [NH_EVENTS_W-1:0] nh_csr_corrected_count;
  mem_error_t nh_csr_uncorrectable;

  bf_nh dut (
      .clk(clk),
      .rst_n(rst_n),
      .tree_nh_result_c25(tree_nh_result_c25),
      .host_nh_result_c25(host_nh_result_c25),
      .acl_nh_result_c25(acl_nh_result_c25),
      .build_nh_access(build_nh_access),
      .nh_build_access_done(nh_build_access_done),
      .nh_build_return(nh_build_return),
      .m_res_tvalid(m_res_tvalid),
      .m_res_tdata(m_res_tdata),
      .nh_mem_exit(nh_mem_exit),
      .nh_mem_exit_epoch(nh_mem_exit_epoch),
      .nh_csr_corrected(nh_csr_corrected),
      .nh_csr_corrected_count(nh_csr_corrected_count),
      .nh_csr_uncorrectable(nh_csr_uncorrectable)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // the full-size fill writes and reads every word through the builder port, one access a frame
  localparam int CAPACITY_CYCLES = 6000000;
  bit capacity_mode;

  // watchdog
  initial begin
    capacity_mode = $test$plusargs("capacity");
    #(4 * (capacity_mode ? CAPACITY_CYCLES : CYCLES) + 400);
    $error("watchdog");
    $finish;
  end

  // extended hamming code, written from the code's definition
  function automatic int check_bits(input int data_w);
    int r;
    r = 0;
    while ((1 << r) < data_w + r + 1) begin
      r++;
    end
    return r;
  endfunction

  function automatic logic [71:0] encode(input logic [63:0] data, input int data_w);
    logic [71:0] code;
    int r;
    int d;
    r = check_bits(data_w);
    code = '0;
    d = 0;
    for (int p = 1; p <= data_w + r; p++) begin
      if ((p & (p - 1)) != 0) begin
        code[p] = data[d];
        d++;
      end
    end
    for (int j = 0; j < r; j++) begin
      for (int p = 1; p <= data_w + r; p++) begin
        if ((p & (p - 1)) != 0 && ((p >> j) & 1) == 1) begin
          code[1<<j] ^= code[p];
        end
      end
    end
    for (int p = 1; p <= data_w + r; p++) begin
      code[0] ^= code[p];
    end
    return code;
  endfunction

  // table model: clean data and the error mask stored over it
  logic [6:0] size_model[GROUP_DEPTH];
  logic [15:0] member_model[GROUP_DEPTH][MEMBERS];
  logic [SIZE_CODE_W-1:0] size_mask[GROUP_DEPTH];
  logic [MEMBER_CODE_W-1:0] member_mask[GROUP_DEPTH][MEMBERS];
  logic [31:0] nh_model[NH_DEPTH];
  logic [NH_CODE_W-1:0] nh_mask[NH_DEPTH];

  // A poisoned write inverts two bits of the size or next-hop codeword. The model does not
  // know which, so it stands for them with a two-bit mask and checks the stored word by count.
  localparam logic [71:0] POISON_MASK = 72'b11;
  bit size_poisoned[GROUP_DEPTH];
  bit nh_poisoned[NH_DEPTH];

  function automatic logic [GROUP_WORD_W-1:0] group_codeword(input int address);
    logic [GROUP_WORD_W-1:0] word;
    logic [71:0] code;
    code = encode(64'({1'b0, size_model[address]}), SIZE_DATA_W);
    word[SIZE_CODE_W-1:0] = code[SIZE_CODE_W-1:0] ^ size_mask[address];
    for (int m = 0; m < MEMBERS; m++) begin
      code = encode(64'(member_model[address][m]), MEMBER_DATA_W);
      word[SIZE_CODE_W+MEMBER_CODE_W*m+:MEMBER_CODE_W] = code[MEMBER_CODE_W-1:0] ^ member_mask[address][m];
    end
    return word;
  endfunction

  function automatic logic [NH_CODE_W-1:0] nh_codeword(input int address);
    logic [71:0] code;
    code = encode(64'(nh_model[address]), NH_DATA_W);
    return code[NH_CODE_W-1:0] ^ nh_mask[address];
  endfunction

  function automatic logic [71:0] random_mask(input int code_w, input int flips);
    logic [71:0] mask;
    int first;
    int second;
    mask = '0;
    first = $urandom_range(0, code_w - 1);
    mask[first] = 1'b1;
    if (flips == 2) begin
      do begin
        second = $urandom_range(0, code_w - 1);
      end while (second == first);
      mask[second] = 1'b1;
    end
    return mask;
  endfunction

  function automatic int error_flips(input int flips_rate_single, input int flips_rate_double);
    int draw;
    draw = $urandom_range(0, 999);
    if (draw < flips_rate_double) begin
      return 2;
    end
    if (draw < flips_rate_double + flips_rate_single) begin
      return 1;
    end
    return 0;
  endfunction

  // expected results and events, by the cycle they leave
  typedef struct {
    logic valid;
    logic exit;
    logic exit_epoch;
    result_t result;
    logic done;
    logic read;
    logic return_uncorrectable;
    logic return_group;
    logic [31:0] return_data;
    logic [6:0] return_size;
    logic [15:0] return_members[MEMBERS];
    mem_error_t uncorrectable;
    int corrected_count;
    mem_error_t corrected;
  } expect_t;

  typedef struct {
    logic valid;
    logic probe;
    logic epoch;
    logic [TAG_W-1:0] tag;
    logic hit;
    logic uncorrectable;
    route_source_e source;
    logic [7:0] length;
    logic ecmp;
    logic [NH_W-1:0] index;
    logic acl_hit;
    acl_action_e acl_action;
    logic [ACL_COUNT_W-1:0] acl_count;
    logic group_uncorrectable;
    logic group_corrected;
    logic [MEMBER_IDX_W-1:0] member;
    logic [NH_W-1:0] nh_index;
    logic access;
    nh_access_t op;
  } stage_t;

  expect_t expect_at[int];
  stage_t stage28_at[int];
  int expect_corrected = 0;

  int errors = 0;
  int cycle = 0;
  int results = 0;
  int ecmp_hits = 0;
  int uncorrectable_results = 0;
  int corrected_events = 0;
  int group_reads = 0;
  int nh_reads = 0;
  int writes = 0;
  int redirects = 0;
  int acl_errors = 0;
  int host_hits = 0;
  int both_corrected = 0;
  int corrected_reads = 0;
  int uncorrectable_reads = 0;
  int poisoned_writes = 0;
  logic access_seen_done;
  logic quiet = 1'b0;
  logic directed = 1'b0;

  task automatic check(input logic condition, input string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic expect_t empty_expect();
    expect_t e;
    e.valid = 1'b0;
    e.exit = 1'b0;
    e.exit_epoch = 1'b0;
    e.result = '0;
    e.done = 1'b0;
    e.read = 1'b0;
    e.return_uncorrectable = 1'b0;
    e.return_group = 1'b0;
    e.return_data = '0;
    e.return_size = '0;
    for (int m = 0; m < MEMBERS; m++) begin
      e.return_members[m] = '0;
    end
    e.uncorrectable = '0;
    e.corrected_count = 0;
    e.corrected = '0;
    return e;
  endfunction

  function automatic void ensure(input int at);
    if (!expect_at.exists(at)) begin
      expect_at[at] = empty_expect();
    end
  endfunction

  // a corrected word counted in a cycle; the next-hop word is added after the group word of
  // the same lookup, so the last one added names the cycle
  function automatic expect_t add_corrected(input expect_t e, input logic [3:0] table_id, input int address);
    e.corrected_count++;
    e.corrected = '{valid: 1'b1, table_id: table_id, addr: 28'(address)};
    expect_corrected++;
    return e;
  endfunction

  function automatic int popcount(input logic [71:0] mask);
    return $countones(mask);
  endfunction

  // cycle 25 of the model: merge and member choice
  task automatic model_c25();
    stage_t s;
    int group_address;
    s.valid = tree_nh_result_c25.valid;
    s.probe = tree_nh_result_c25.probe;
    s.epoch = tree_nh_result_c25.epoch;
    s.tag = tree_nh_result_c25.tag;
    s.acl_hit = acl_nh_result_c25.hit;
    s.acl_action = acl_nh_result_c25.action;
    s.acl_count = acl_nh_result_c25.count;
    s.hit = 1'b0;
    s.source = SRC_NONE;
    s.length = '0;
    s.ecmp = 1'b0;
    s.index = '0;
    s.uncorrectable = tree_nh_result_c25.uncorrectable || host_nh_result_c25.uncorrectable ||
        acl_nh_result_c25.uncorrectable;
    s.group_uncorrectable = 1'b0;
    s.group_corrected = 1'b0;
    s.member = '0;
    s.nh_index = '0;
    s.access = tree_nh_result_c25.slot && build_nh_access.valid;
    s.op = build_nh_access;

    if (!s.uncorrectable) begin
      if (host_nh_result_c25.hit) begin
        s.hit = 1'b1;
        s.source = host_nh_result_c25.source;
        s.length = host_nh_result_c25.length;
        s.ecmp = host_nh_result_c25.ecmp;
        s.index = host_nh_result_c25.index;
      end else if (tree_nh_result_c25.route.valid) begin
        s.hit = 1'b1;
        s.source = SRC_TREE;
        s.length = {1'b0, tree_nh_result_c25.route.length};
        s.ecmp = tree_nh_result_c25.route.ecmp;
        s.index = tree_nh_result_c25.route.index;
      end
      if (acl_nh_result_c25.action == ACL_REDIRECT) begin
        s.hit   = 1'b1;
        s.ecmp  = acl_nh_result_c25.redirect_ecmp;
        s.index = acl_nh_result_c25.redirect_index;
      end
    end

    if (s.valid && s.hit && s.ecmp) begin
      longint unsigned product;
      int size_flips;
      int member_flips;
      group_address = s.epoch * GROUP_ENTRIES + (int'(s.index) & GROUP_MASK);
      size_flips = popcount(72'(size_mask[group_address]));
      product = longint'(tree_nh_result_c25.hash) * longint'(size_model[group_address]);
      s.member = MEMBER_IDX_W'(product >> 32);
      member_flips = popcount(72'(member_mask[group_address][s.member]));
      s.nh_index = member_model[group_address][s.member];
      s.group_uncorrectable = size_flips == 2 || member_flips == 2;
      s.group_corrected = !s.group_uncorrectable && (size_flips == 1 || member_flips == 1);
      if (s.group_uncorrectable) begin
        ensure(cycle + 5);
        expect_at[cycle+5].uncorrectable = '{
            valid: 1'b1,
            table_id: 4'd6,
            addr: 28'(group_address)
        };
      end else if (s.group_corrected) begin
        ensure(cycle + 5);
        expect_at[cycle+5] = add_corrected(expect_at[cycle+5], 4'd6, group_address);
      end
    end else begin
      s.nh_index = s.index;
    end

    // builder access to the group table happens in this cycle
    if (s.access && s.op.op inside {NH_OP_READ_GROUP, NH_OP_WRITE_GROUP}) begin
      group_address = s.op.epoch * GROUP_ENTRIES + (int'(s.op.index) & GROUP_MASK);
      ensure(cycle + 3);
      expect_at[cycle+3].done = 1'b1;
      if (s.op.op == NH_OP_READ_GROUP) begin
        logic any_corrected;
        logic any_uncorrectable;
        group_reads++;
        any_corrected = size_mask[group_address] != '0 &&
            popcount(72'(size_mask[group_address])) == 1;
        any_uncorrectable = popcount(72'(size_mask[group_address])) == 2;
        for (int m = 0; m < MEMBERS; m++) begin
          any_corrected |= popcount(72'(member_mask[group_address][m])) == 1;
          any_uncorrectable |= popcount(72'(member_mask[group_address][m])) == 2;
        end
        // a builder read counts no error
        expect_at[cycle+3].read = 1'b1;
        expect_at[cycle+3].return_group = 1'b1;
        expect_at[cycle+3].return_uncorrectable = any_uncorrectable;
        expect_at[cycle+3].return_size = size_model[group_address];
        for (int m = 0; m < MEMBERS; m++) begin
          expect_at[cycle+3].return_members[m] = member_model[group_address][m];
        end
        if (any_uncorrectable) begin
          uncorrectable_reads++;
        end else if (any_corrected) begin
          corrected_reads++;
        end
      end else begin
        writes++;
        size_model[group_address] = s.op.size;
        size_mask[group_address]  = s.op.poison ? SIZE_CODE_W'(POISON_MASK) : '0;
        size_poisoned[group_address] = s.op.poison;
        poisoned_writes += int'(s.op.poison);
        for (int m = 0; m < MEMBERS; m++) begin
          member_model[group_address][m] = s.op.members[m];
          member_mask[group_address][m]  = '0;
        end
      end
    end

    stage28_at[cycle+3] = s;
  endtask

  // cycle 28 of the model: next-hop read, result
  task automatic model_c28();
    stage_t s;
    expect_t e;
    int nh_address;
    int nh_flips;
    logic uncorrectable;
    if (!stage28_at.exists(cycle)) begin
      return;
    end
    s = stage28_at[cycle];
    stage28_at.delete(cycle);
    ensure(cycle + 2);
    e = expect_at[cycle+2];

    e.valid = s.valid;
    e.exit = s.valid || s.probe;
    e.exit_epoch = s.epoch;
    if (s.valid) begin
      results++;
      nh_address = s.epoch * NH_ENTRIES + (int'(s.nh_index) & NH_MASK);
      nh_flips = popcount(72'(nh_mask[nh_address]));
      uncorrectable = s.uncorrectable || (s.hit && s.ecmp && s.group_uncorrectable);
      if (s.hit && !(s.ecmp && s.group_uncorrectable)) begin
        if (nh_flips == 2) begin
          uncorrectable   = 1'b1;
          e.uncorrectable = '{valid: 1'b1, table_id: 4'd7, addr: 28'(nh_address)};
        end else if (nh_flips == 1) begin
          e = add_corrected(e, 4'd7, nh_address);
          if (s.hit && s.ecmp && s.group_corrected) begin
            both_corrected++;
          end
        end
      end
      e.result = '0;
      e.result.tag = s.tag;
      e.result.epoch = s.epoch;
      e.result.acl_hit = s.acl_hit;
      e.result.acl_action = s.acl_action;
      e.result.acl_count = s.acl_count;
      e.result.uncorrectable = uncorrectable;
      if (uncorrectable) begin
        uncorrectable_results++;
      end
      if (s.hit && !uncorrectable) begin
        if (s.ecmp) begin
          ecmp_hits++;
        end
        e.result.route_hit = 1'b1;
        e.result.source = s.source;
        e.result.prefix_len = s.length;
        e.result.ecmp = s.ecmp;
        e.result.member = s.ecmp ? s.member : '0;
        e.result.nh_index = s.nh_index;
        e.result.nh_data = nh_model[nh_address];
      end
    end

    // builder access to the next-hop table happens in this cycle
    if (s.access && s.op.op inside {NH_OP_READ_NH, NH_OP_WRITE_NH}) begin
      nh_address = s.op.epoch * NH_ENTRIES + (int'(s.op.index) & NH_MASK);
      e.done = 1'b1;
      if (s.op.op == NH_OP_READ_NH) begin
        nh_reads++;
        nh_flips = popcount(72'(nh_mask[nh_address]));
        e.read = 1'b1;
        e.return_data = nh_model[nh_address];
        e.return_uncorrectable = nh_flips == 2;
        if (nh_flips == 2) begin
          uncorrectable_reads++;
        end else if (nh_flips == 1) begin
          corrected_reads++;
        end
      end else begin
        writes++;
        nh_model[nh_address] = s.op.data;
        nh_mask[nh_address]  = s.op.poison ? NH_CODE_W'(POISON_MASK) : '0;
        nh_poisoned[nh_address] = s.op.poison;
        poisoned_writes += int'(s.op.poison);
      end
    end
    expect_at[cycle+2] = e;
  endtask

  // outputs of the cycle that ends at this edge
  task automatic check_outputs();
    expect_t e;
    result_t result;
    ensure(cycle);
    e = expect_at[cycle];
    expect_at.delete(cycle);
    result = result_t'(m_res_tdata);

    check(m_res_tvalid == e.valid, "result valid");
    if (e.valid && m_res_tvalid) begin
      if (result != e.result) begin
        errors++;
        $error("cycle %0d: result %h, expected %h", cycle, result, e.result);
      end
    end
    check(nh_mem_exit == e.exit, "exit");
    if (e.exit) begin
      check(nh_mem_exit_epoch == e.exit_epoch, "exit epoch");
    end
    check(nh_build_access_done == e.done, "access done");
    check(nh_build_return.valid == e.read, "return valid");
    if (e.read && nh_build_return.valid) begin
      check(nh_build_return.uncorrectable == e.return_uncorrectable, "return uncorrectable");
      if (e.return_group && !e.return_uncorrectable) begin
        check(nh_build_return.size == e.return_size, "return size");
        for (int m = 0; m < MEMBERS; m++) begin
          check(nh_build_return.members[m] == e.return_members[m], $sformatf("return member %0d", m
                ));
        end
      end
      if (!e.return_group && !e.return_uncorrectable) begin
        check(nh_build_return.data == e.return_data, "return data");
      end
    end
    check(nh_csr_uncorrectable == e.uncorrectable, $sformatf(
          "uncorrectable event %h, expected %h", nh_csr_uncorrectable, e.uncorrectable));
    if (nh_csr_corrected != e.corrected || int'(nh_csr_corrected_count) != e.corrected_count) begin
      errors++;
      $error("cycle %0d: %0d corrected words named %h, expected %0d named %h", cycle, nh_csr_corrected_count,
             nh_csr_corrected, e.corrected_count, e.corrected);
    end
    corrected_events += int'(nh_csr_corrected_count);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (!directed) begin
        check_outputs();
        model_c28();
        model_c25();
      end
      access_seen_done = nh_build_access_done;
      cycle++;
    end
  end

  // full-size fill: builder accesses in order, and lookups of one route each
  typedef struct {
    logic epoch;
    logic ecmp;
    logic [NH_W-1:0] index;
    logic [HASH_W-1:0] hash;
  } lookup_t;

  nh_access_t fill_ops[$];
  lookup_t fill_lookups[$];
  int fill_tag = 0;

  function automatic tree_result_t fill_lookup(input logic slot);
    tree_result_t tree;
    lookup_t lookup;
    tree = '0;
    tree.slot = slot;
    if (slot || fill_lookups.size() == 0) return tree;
    lookup = fill_lookups.pop_front();
    tree.valid = 1'b1;
    tree.epoch = lookup.epoch;
    tree.tag = TAG_W'(fill_tag);
    tree.hash = lookup.hash;
    tree.route.valid = 1'b1;
    tree.route.ecmp = lookup.ecmp;
    tree.route.index = lookup.index;
    tree.route.length = 7'($urandom_range(1, 64));
    fill_tag++;
    return tree;
  endfunction

  // stimulus
  function automatic nh_access_t random_access();
    nh_access_t access;
    access.valid = 1'b1;
    access.op = nh_op_e'($urandom_range(0, 3));
    access.epoch = 1'($urandom());
    access.index = 16'($urandom());
    access.data = $urandom();
    access.size = 7'($urandom_range(1, 64));
    for (int m = 0; m < MEMBERS; m++) begin
      access.members[m] = 16'($urandom());
    end
    access.poison = access.op inside {NH_OP_WRITE_NH, NH_OP_WRITE_GROUP} && $urandom_range(0, 3) == 0;
    return access;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      tree_result_t tree;
      host_result_t host;
      acl_result_t acl;
      logic slot;
      slot = (cycle % FRAME_CYCLES) == 3;
      tree = '0;
      tree.slot = slot;
      tree.probe = slot && $urandom_range(0, 1) == 0;
      tree.valid = !slot && $urandom_range(0, 9) < 9;
      tree.epoch = 1'($urandom());
      tree.tag = 16'($urandom());
      tree.hash = $urandom();
      tree.route.valid = $urandom_range(0, 9) < 8;
      tree.route.ecmp = 1'($urandom());
      tree.route.index = 16'($urandom());
      tree.route.length = 7'($urandom());
      tree.uncorrectable = $urandom_range(0, 49) == 0;
      host = '0;
      if ($urandom_range(0, 9) == 0) begin
        host.hit = 1'b1;
        host.source = ($urandom_range(0, 1) == 0) ? SRC_HOST_A : SRC_HOST_B;
        host.length = 8'($urandom_range(65, 128));
        host.ecmp = 1'($urandom());
        host.index = 16'($urandom());
        host_hits++;
      end else if ($urandom_range(0, 49) == 0) begin
        host.uncorrectable = 1'b1;
      end
      acl = '0;
      if ($urandom_range(0, 4) < 2) begin
        // a miss carries the default action, which can redirect too
        acl.hit = 1'($urandom());
        acl.action = acl_action_e'($urandom_range(0, 2));
        acl.count = 14'($urandom());
        acl.redirect_ecmp = 1'($urandom());
        acl.redirect_index = 16'($urandom());
        if (acl.action == ACL_REDIRECT) begin
          redirects++;
        end
      end else if ($urandom_range(0, 49) == 0) begin
        acl.uncorrectable = 1'b1;
        acl.action = ACL_DENY;
        acl_errors++;
      end
      if (quiet) begin
        tree = '0;
        tree.slot = slot;
        host = '0;
        acl  = '0;
      end
      if (capacity_mode || directed) begin
        tree = fill_lookup(slot);
        host = '0;
        acl  = '0;
      end
      tree_nh_result_c25 <= tree;
      host_nh_result_c25 <= host;
      acl_nh_result_c25  <= acl;

      // builder access, held until done
      if (build_nh_access.valid && access_seen_done) begin
        build_nh_access <= '0;
      end else if ((capacity_mode || directed) && !build_nh_access.valid && fill_ops.size() > 0) begin
        build_nh_access <= fill_ops.pop_front();
      end else if (!capacity_mode && !quiet && !build_nh_access.valid && $urandom_range(0, 3) == 0) begin
        build_nh_access <= random_access();
      end

      // errors injected over time, only into clean words
      if (!capacity_mode && !quiet && $urandom_range(0, 99) == 0) begin
        int address;
        int flips;
        flips = $urandom_range(1, 2);
        if ($urandom_range(0, 1) == 0) begin
          address = $urandom_range(0, NH_DEPTH - 1);
          if (nh_mask[address] == '0) begin
            nh_mask[address] = NH_CODE_W'(random_mask(NH_CODE_W, flips));
            dut.u_nh_ram.mem_q[address] = dut.u_nh_ram.mem_q[address] ^ nh_mask[address];
          end
        end else begin
          int member;
          address = $urandom_range(0, GROUP_DEPTH - 1);
          member  = int'($urandom_range(0, MEMBERS)) - 1;
          if (member < 0 && size_mask[address] == '0) begin
            size_mask[address] = SIZE_CODE_W'(random_mask(SIZE_CODE_W, flips));
            dut.u_group_ram.mem_q[address][SIZE_CODE_W-1:0] =
                dut.u_group_ram.mem_q[address][SIZE_CODE_W-1:0] ^ size_mask[address];
          end else if (member >= 0 && member_mask[address][member] == '0) begin
            member_mask[address][member] = MEMBER_CODE_W'(random_mask(MEMBER_CODE_W, flips));
            dut.u_group_ram.mem_q[address][SIZE_CODE_W+MEMBER_CODE_W*member+:MEMBER_CODE_W] =
                dut.u_group_ram.mem_q[address][SIZE_CODE_W+MEMBER_CODE_W*member+:MEMBER_CODE_W] ^
                member_mask[address][member];
          end
        end
      end
    end
  end

  task automatic wait_fill(input int limit);
    int waited;
    waited = 0;
    while ((fill_ops.size() > 0 || fill_lookups.size() > 0 || build_nh_access.valid) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("fill accesses still queued after %0d cycles", limit));
  endtask

  // every word of both epochs written, then read back through the port while lookups use every next hop and every
  // member of every group
  task automatic fill_tables();
    int size[GROUP_DEPTH];
    for (int e = 0; e < 2; e++) begin
      for (int g = 0; g < GROUP_ENTRIES; g++) begin
        nh_access_t op;
        op = '0;
        op.valid = 1'b1;
        op.op = NH_OP_WRITE_GROUP;
        op.epoch = e[0];
        op.index = NH_W'(g);
        op.size = 7'($urandom_range(1, 64));
        size[e*GROUP_ENTRIES+g] = int'(op.size);
        for (int m = 0; m < MEMBERS; m++) op.members[m] = 16'($urandom());
        fill_ops.push_back(op);
      end
      for (int n = 0; n < NH_ENTRIES; n++) begin
        nh_access_t op;
        op = '0;
        op.valid = 1'b1;
        op.op = NH_OP_WRITE_NH;
        op.epoch = e[0];
        op.index = NH_W'(n);
        op.data = $urandom();
        fill_ops.push_back(op);
      end
    end
    wait_fill(2 * FRAME_CYCLES * (GROUP_DEPTH + NH_DEPTH));
    $display("capacity: %0d words written at cycle %0d", writes, cycle);

    for (int e = 0; e < 2; e++) begin
      for (int g = 0; g < GROUP_ENTRIES; g++) begin
        nh_access_t op;
        op = '0;
        op.valid = 1'b1;
        op.op = NH_OP_READ_GROUP;
        op.epoch = e[0];
        op.index = NH_W'(g);
        fill_ops.push_back(op);
        for (int m = 0; m < size[e*GROUP_ENTRIES+g]; m++) begin
          longint unsigned hash;
          hash = ((longint'(m) << 32) + longint'(size[e*GROUP_ENTRIES+g]) - 1) / longint'(size[e*GROUP_ENTRIES+g]);
          fill_lookups.push_back('{epoch: e[0], ecmp: 1'b1, index: NH_W'(g), hash: HASH_W'(hash)});
        end
      end
      for (int n = 0; n < NH_ENTRIES; n++) begin
        nh_access_t op;
        op = '0;
        op.valid = 1'b1;
        op.op = NH_OP_READ_NH;
        op.epoch = e[0];
        op.index = NH_W'(n);
        fill_ops.push_back(op);
        fill_lookups.push_back('{epoch: e[0], ecmp: 1'b0, index: NH_W'(n), hash: HASH_W'($urandom())});
      end
    end
    wait_fill(2 * FRAME_CYCLES * (GROUP_DEPTH + NH_DEPTH));
  endtask

  // directed copies: events, returns and results seen in each step
  int directed_events;
  int directed_corrected_count;
  mem_error_t directed_uncorrectable;
  nh_return_t directed_returns[$];
  result_t directed_results[$];

  always @(posedge clk) begin
    if (rst_n && directed) begin
      directed_events += int'(nh_csr_corrected.valid) + int'(nh_csr_uncorrectable.valid);
      directed_corrected_count += int'(nh_csr_corrected_count);
      if (nh_csr_uncorrectable.valid) begin
        directed_uncorrectable = nh_csr_uncorrectable;
      end
      if (nh_build_return.valid) begin
        directed_returns.push_back(nh_build_return);
      end
      if (m_res_tvalid) begin
        directed_results.push_back(result_t'(m_res_tdata));
      end
    end
  end

  task automatic directed_step(input nh_access_t ops[$], input lookup_t lookups[$]);
    directed_events = 0;
    directed_corrected_count = 0;
    directed_uncorrectable = '0;
    directed_returns.delete();
    directed_results.delete();
    foreach (ops[i]) fill_ops.push_back(ops[i]);
    foreach (lookups[i]) fill_lookups.push_back(lookups[i]);
    wait_fill(2 * FRAME_CYCLES * (ops.size() + lookups.size() + 2));
    repeat (2 * FRAME_CYCLES) @(negedge clk);
  endtask

  function automatic nh_access_t table_op(input nh_op_e kind, input logic epoch, input int index);
    nh_access_t op;
    op = '0;
    op.valid = 1'b1;
    op.op = kind;
    op.epoch = epoch;
    op.index = NH_W'(index);
    return op;
  endfunction

  task automatic check_no_events(input string what);
    check(directed_events == 0 && directed_corrected_count == 0,
          $sformatf("%s: %0d error events, %0d corrected words counted", what, directed_events,
                    directed_corrected_count));
  endtask

  // The replay reads the active copy and writes the shadow copy with what it read, poisoned
  // when the read was uncorrectable.
  task automatic check_copies();
    nh_access_t ops[$];
    lookup_t lookups[$];
    nh_access_t op;
    nh_return_t got;
    logic [71:0] code;
    logic [GROUP_WORD_W-1:0] group_word;
    logic [NH_CODE_W-1:0] nh_word;
    int group_index;
    int nh_index;
    int bad_member;
    int address;
    int uncorrectable_returns;
    directed = 1'b1;

    // group with a double-bit error in one member
    group_index = $urandom_range(0, GROUP_ENTRIES - 1);
    size_model[group_index] = 7'($urandom_range(1, 64));
    size_mask[group_index] = '0;
    bad_member = $urandom_range(0, MEMBERS - 1);
    for (int m = 0; m < MEMBERS; m++) begin
      member_model[group_index][m] = 16'($urandom());
      member_mask[group_index][m] = (m == bad_member) ? MEMBER_CODE_W'(random_mask(MEMBER_CODE_W, 2)) : '0;
    end
    dut.u_group_ram.mem_q[group_index] = group_codeword(group_index);
    ops.delete();
    lookups.delete();
    ops.push_back(table_op(NH_OP_READ_GROUP, 1'b0, group_index));
    directed_step(ops, lookups);
    check(directed_returns.size() == 1, "group copy read: no return");
    check_no_events("group copy read of a double-bit error");
    got = (directed_returns.size() > 0) ? directed_returns[0] : '0;
    check(got.uncorrectable, "group copy read of a double-bit error not returned uncorrectable");

    op = table_op(NH_OP_WRITE_GROUP, 1'b1, group_index);
    op.size = got.size;
    op.members = got.members;
    op.poison = got.uncorrectable;
    ops.delete();
    ops.push_back(op);
    directed_step(ops, lookups);
    check_no_events("group copy write");
    code = encode(64'({1'b0, got.size}), SIZE_DATA_W);
    group_word = dut.u_group_ram.mem_q[GROUP_ENTRIES+group_index];
    check($countones(group_word[SIZE_CODE_W-1:0] ^ code[SIZE_CODE_W-1:0]) == 2,
          "poisoned group copy: size codeword not two bits off its code");

    ops.delete();
    lookups.push_back('{epoch: 1'b1, ecmp: 1'b1, index: NH_W'(group_index), hash: HASH_W'($urandom())});
    directed_step(ops, lookups);
    check(directed_results.size() == 1 && directed_results[0].uncorrectable && !directed_results[0].route_hit,
          "lookup through a poisoned group copy not uncorrectable");
    check(directed_events == 1 && directed_uncorrectable ==
          mem_error_t'{valid: 1'b1, table_id: 4'd6, addr: 28'(GROUP_ENTRIES + group_index)},
          $sformatf("lookup through a poisoned group copy: %0d events, uncorrectable %h", directed_events,
                    directed_uncorrectable));

    // next hop with a double-bit error
    nh_index = $urandom_range(0, NH_ENTRIES - 1);
    nh_model[nh_index] = $urandom();
    nh_mask[nh_index] = NH_CODE_W'(random_mask(NH_CODE_W, 2));
    dut.u_nh_ram.mem_q[nh_index] = nh_codeword(nh_index);
    ops.delete();
    lookups.delete();
    ops.push_back(table_op(NH_OP_READ_NH, 1'b0, nh_index));
    directed_step(ops, lookups);
    check(directed_returns.size() == 1, "next-hop copy read: no return");
    check_no_events("next-hop copy read of a double-bit error");
    got = (directed_returns.size() > 0) ? directed_returns[0] : '0;
    check(got.uncorrectable, "next-hop copy read of a double-bit error not returned uncorrectable");

    op = table_op(NH_OP_WRITE_NH, 1'b1, nh_index);
    op.data = got.data;
    op.poison = got.uncorrectable;
    ops.delete();
    ops.push_back(op);
    directed_step(ops, lookups);
    check_no_events("next-hop copy write");
    code = encode(64'(got.data), NH_DATA_W);
    nh_word = dut.u_nh_ram.mem_q[NH_ENTRIES+nh_index];
    check($countones(nh_word ^ code[NH_CODE_W-1:0]) == 2, "poisoned next-hop copy: codeword not two bits off its code");

    ops.delete();
    lookups.push_back('{epoch: 1'b1, ecmp: 1'b0, index: NH_W'(nh_index), hash: HASH_W'($urandom())});
    directed_step(ops, lookups);
    check(directed_results.size() == 1 && directed_results[0].uncorrectable && !directed_results[0].route_hit,
          "lookup through a poisoned next-hop copy not uncorrectable");
    check(directed_events == 1 && directed_uncorrectable ==
          mem_error_t'{valid: 1'b1, table_id: 4'd7, addr: 28'(NH_ENTRIES + nh_index)},
          $sformatf("lookup through a poisoned next-hop copy: %0d events, uncorrectable %h", directed_events,
                    directed_uncorrectable));

    // corrected words are copied as corrected data with a fresh code
    group_index = $urandom_range(0, GROUP_ENTRIES - 1);
    size_model[group_index] = 7'($urandom_range(1, 64));
    size_mask[group_index] = SIZE_CODE_W'(random_mask(SIZE_CODE_W, 1));
    for (int m = 0; m < MEMBERS; m++) begin
      member_model[group_index][m] = 16'($urandom());
      member_mask[group_index][m] = MEMBER_CODE_W'(random_mask(MEMBER_CODE_W, 1));
    end
    dut.u_group_ram.mem_q[group_index] = group_codeword(group_index);
    nh_index = $urandom_range(0, NH_ENTRIES - 1);
    nh_model[nh_index] = $urandom();
    nh_mask[nh_index] = NH_CODE_W'(random_mask(NH_CODE_W, 1));
    dut.u_nh_ram.mem_q[nh_index] = nh_codeword(nh_index);
    ops.delete();
    lookups.delete();
    ops.push_back(table_op(NH_OP_READ_GROUP, 1'b0, group_index));
    ops.push_back(table_op(NH_OP_READ_NH, 1'b0, nh_index));
    directed_step(ops, lookups);
    check(directed_returns.size() == 2, "corrected copy reads: returns missing");
    check_no_events("copy reads of single-bit errors");
    if (directed_returns.size() == 2) begin
      check(!directed_returns[0].uncorrectable && directed_returns[0].size == size_model[group_index],
            "corrected group copy read");
      for (int m = 0; m < MEMBERS; m++) begin
        check(directed_returns[0].members[m] == member_model[group_index][m],
              $sformatf("corrected group copy read, member %0d", m));
      end
      check(!directed_returns[1].uncorrectable && directed_returns[1].data == nh_model[nh_index],
            "corrected next-hop copy read");
      ops.delete();
      op = table_op(NH_OP_WRITE_GROUP, 1'b1, group_index);
      op.size = directed_returns[0].size;
      op.members = directed_returns[0].members;
      op.poison = directed_returns[0].uncorrectable;
      ops.push_back(op);
      op = table_op(NH_OP_WRITE_NH, 1'b1, nh_index);
      op.data = directed_returns[1].data;
      op.poison = directed_returns[1].uncorrectable;
      ops.push_back(op);
      directed_step(ops, lookups);
      check_no_events("copy writes of corrected words");
      size_mask[group_index] = '0;
      for (int m = 0; m < MEMBERS; m++) begin
        member_mask[group_index][m] = '0;
      end
      nh_mask[nh_index] = '0;
      check(dut.u_group_ram.mem_q[GROUP_ENTRIES+group_index] == group_codeword(group_index),
            "corrected group copy not stored with a fresh code");
      check(dut.u_nh_ram.mem_q[NH_ENTRIES+nh_index] == nh_codeword(nh_index),
            "corrected next-hop copy not stored with a fresh code");
    end

    // builder reads of words holding random bits, as after power-up
    ops.delete();
    lookups.delete();
    for (int k = 0; k < 64; k++) begin
      address = $urandom_range(0, GROUP_DEPTH - 1);
      for (int b = 0; b < GROUP_WORD_W; b++) begin
        group_word[b] = 1'($urandom());
      end
      dut.u_group_ram.mem_q[address] = group_word;
      ops.push_back(table_op(NH_OP_READ_GROUP, 1'(address / GROUP_ENTRIES), address % GROUP_ENTRIES));
      address = $urandom_range(0, NH_DEPTH - 1);
      for (int b = 0; b < NH_CODE_W; b++) begin
        nh_word[b] = 1'($urandom());
      end
      dut.u_nh_ram.mem_q[address] = nh_word;
      ops.push_back(table_op(NH_OP_READ_NH, 1'(address / NH_ENTRIES), address % NH_ENTRIES));
    end
    directed_step(ops, lookups);
    uncorrectable_returns = 0;
    foreach (directed_returns[i]) begin
      uncorrectable_returns += int'(directed_returns[i].uncorrectable);
    end
    check(directed_returns.size() == ops.size(), $sformatf("%0d returns of %0d random-word reads",
                                                           directed_returns.size(), ops.size()));
    check_no_events("builder reads of random words");
    check(uncorrectable_returns > 0, "no random word read as uncorrectable");
    $display("random-word reads %0d, %0d returned uncorrectable", ops.size(), uncorrectable_returns);
    directed = 1'b0;
  endtask

  initial begin
    int flips;
    rst_n = 1'b0;
    tree_nh_result_c25 = '0;
    host_nh_result_c25 = '0;
    acl_nh_result_c25 = '0;
    build_nh_access = '0;
    access_seen_done = 1'b0;

    // tables loaded by backdoor, with a few errors
    #1;
    for (int a = 0; a < GROUP_DEPTH; a++) begin
      size_model[a] = 7'($urandom_range(1, 64));
      flips = capacity_mode ? 0 : error_flips(100, 10);
      size_mask[a] = (flips == 0) ? '0 : SIZE_CODE_W'(random_mask(SIZE_CODE_W, flips));
      for (int m = 0; m < MEMBERS; m++) begin
        member_model[a][m] = 16'($urandom());
        flips = capacity_mode ? 0 : error_flips(100, 10);
        member_mask[a][m] = (flips == 0) ? '0 : MEMBER_CODE_W'(random_mask(MEMBER_CODE_W, flips));
      end
      dut.u_group_ram.mem_q[a] = group_codeword(a);
    end
    for (int a = 0; a < NH_DEPTH; a++) begin
      nh_model[a] = $urandom();
      flips = capacity_mode ? 0 : error_flips(100, 10);
      nh_mask[a] = (flips == 0) ? '0 : NH_CODE_W'(random_mask(NH_CODE_W, flips));
      dut.u_nh_ram.mem_q[a] = nh_codeword(a);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (capacity_mode) begin
      fill_tables();
    end else begin
      while (cycle < CYCLES) begin
        @(negedge clk);
      end
    end

    // quiet tail so the last lookups leave
    quiet = 1'b1;
    repeat (60) @(negedge clk);
    check(corrected_events == expect_corrected, $sformatf("%0d corrected words counted, expected %0d",
                                                           corrected_events, expect_corrected));

    // stored words equal the model, so builder writes were encoded right, and a poisoned word is
    // two bits off its code in the size or next-hop codeword
    for (int a = 0; a < GROUP_DEPTH; a++) begin
      if (size_poisoned[a]) begin
        logic [GROUP_WORD_W-1:0] difference;
        size_mask[a] = '0;
        difference = dut.u_group_ram.mem_q[a] ^ group_codeword(a);
        size_mask[a] = SIZE_CODE_W'(POISON_MASK);
        check(difference[GROUP_WORD_W-1:SIZE_CODE_W] == '0 && $countones(difference[SIZE_CODE_W-1:0]) == 2,
              $sformatf("poisoned group word %0d", a));
      end else begin
        check(dut.u_group_ram.mem_q[a] == group_codeword(a), $sformatf("group word %0d", a));
      end
    end
    for (int a = 0; a < NH_DEPTH; a++) begin
      if (nh_poisoned[a]) begin
        nh_mask[a] = '0;
        check($countones(dut.u_nh_ram.mem_q[a] ^ nh_codeword(a)) == 2, $sformatf("poisoned next-hop word %0d", a));
        nh_mask[a] = NH_CODE_W'(POISON_MASK);
      end else begin
        check(dut.u_nh_ram.mem_q[a] == nh_codeword(a), $sformatf("next-hop word %0d", a));
      end
    end

    $display("results %0d, ECMP hits %0d, uncorrectable %0d, corrected events %0d", results,
             ecmp_hits, uncorrectable_results, corrected_events);
    $display("builder group reads %0d, next-hop reads %0d, writes %0d", group_reads, nh_reads,
             writes);
    $display("lookups with two corrected words %0d", both_corrected);
    $display("builder reads of corrected words %0d, of uncorrectable words %0d, poisoned writes %0d",
             corrected_reads, uncorrectable_reads, poisoned_writes);
    if (capacity_mode) begin
      check(writes == GROUP_DEPTH + NH_DEPTH, $sformatf("%0d writes, %0d words", writes, GROUP_DEPTH + NH_DEPTH));
      check(group_reads == GROUP_DEPTH && nh_reads == NH_DEPTH, "not every word read back");
      check(results == fill_tag, $sformatf("%0d results of %0d lookups", results, fill_tag));
      $display("MEASURE capacity nh: %0d next hops and %0d groups of %0d members in each epoch written, read back and looked up, %0d lookups (%0d ECMP), %0d errors",
               NH_ENTRIES, GROUP_ENTRIES, MEMBERS, results, ecmp_hits, errors);
      if (errors == 0) $display("RESULT: PASS tb_nh capacity");
      else $display("RESULT: FAIL tb_nh capacity (%0d errors)", errors);
      $finish;
    end
    check(ecmp_hits > 1000, "too few ECMP hits");
    check(uncorrectable_results > 100, "too few uncorrectable results");
    check(corrected_events > 100, "too few corrected events");
    check(group_reads > 50 && nh_reads > 50 && writes > 100, "too few builder accesses");
    check(redirects > 100 && host_hits > 100 && acl_errors > 50, "too few redirects, host hits or acl errors");
    check(both_corrected > 2, "too few lookups with two corrected words");
    check(corrected_reads > 10 && uncorrectable_reads > 10 && poisoned_writes > 50,
          "too few builder reads of bad words or poisoned writes");
    check_copies();
    if (errors == 0) begin
      $display("RESULT: PASS tb_nh");
    end else begin
      $display("RESULT: FAIL tb_nh (%0d errors)", errors);
    end
    $finish;
  end

endmodule
