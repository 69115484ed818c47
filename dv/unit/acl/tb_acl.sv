module tb_acl;
  import bf_pkg::*;

  localparam int LOOKUPS = 6000;
  localparam int BODY_W = 32 * (ACL_ADD_WORDS - 1);
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;

  // key stage
  logic acl_init_done;
  logic tpc_key_epoch;
  logic s_req_tvalid;
  logic s_req_tready;
  logic [REQ_W-1:0] s_req_tdata;
  logic key_build_probe_taken;
  range_write_t build_key_range_write;
  logic [4:0] build_key_overlap_index;
  logic [ACL_RANGES-1:0] key_build_overlap_src;
  logic [ACL_RANGES-1:0] key_build_overlap_dst;
  token_t key_tree_token_c1;
  request_t key_req_c1;
  logic [ACL_RANGES-1:0] key_acl_src_match_c2;
  logic [ACL_RANGES-1:0] key_acl_dst_match_c2;
  logic key_mem_enter;
  logic key_mem_enter_epoch;

  // record unit
  logic record_valid;
  record_head_t record_head;
  logic [BODY_W-1:0] record_body;
  logic record_done;
  logic record_malformed;
  logic check_start;
  logic build_busy;
  logic build_fail;
  fail_reason_e build_fail_reason;
  logic replay_start;
  logic replay_busy;
  acl_access_t [ACL_WAYS-1:0] record_access;
  logic [ACL_WAYS-1:0] record_access_done;
  acl_return_t [ACL_WAYS-1:0] record_return;
  acl_reg_write_t build_acl_reg_write;
  acl_tuple_t [1:0][ACL_TUPLES-1:0] acl_build_tuples;
  logic [ACL_TUPLES-1:0][ACL_ENTRY_COUNT_W-1:0] build_csr_acl_entries;

  // acl stage
  acl_access_t [ACL_WAYS-1:0] build_acl_access;
  acl_access_t [ACL_WAYS-1:0] tb_access;
  logic tb_owns_rows;
  logic [ACL_WAYS-1:0] acl_build_access_done;
  acl_return_t [ACL_WAYS-1:0] acl_build_return;
  acl_result_t acl_nh_result_c25;
  mem_error_t acl_csr_corrected;
  logic [ACL_EVENTS_W-1:0] acl_csr_corrected_count;
  mem_error_t acl_csr_uncorrectable;
  logic [ACL_EVENTS_W-1:0] acl_csr_uncorrectable_count;
  logic scrub_enable;
  logic acl_passes_begin;

  bf_key u_key (
      .clk(clk),
      .rst_n(rst_n),
      .mem_key_init_done(acl_init_done),
      .tpc_key_epoch(tpc_key_epoch),
      .s_req_tvalid(s_req_tvalid),
      .s_req_tready(s_req_tready),
      .s_req_tdata(s_req_tdata),
      .build_key_probe('0),
      .key_build_probe_taken(key_build_probe_taken),
      .build_key_range_write(build_key_range_write),
      .build_key_overlap_index(build_key_overlap_index),
      .key_build_overlap_src(key_build_overlap_src),
      .key_build_overlap_dst(key_build_overlap_dst),
      .key_tree_token_c1(key_tree_token_c1),
      .key_req_c1(key_req_c1),
      .key_acl_src_match_c2(key_acl_src_match_c2),
      .key_acl_dst_match_c2(key_acl_dst_match_c2),
      .key_mem_enter(key_mem_enter),
      .key_mem_enter_epoch(key_mem_enter_epoch)
  );

  bf_build_acl u_records (
      .clk(clk),
      .rst_n(rst_n),
      .record_valid(record_valid),
      .record_head(record_head),
      .record_body(record_body),
      .record_done(record_done),
      .record_malformed(record_malformed),
      .shadow_epoch(!tpc_key_epoch),
      .check_start(check_start),
      .busy(build_busy),
      .fail(build_fail),
      .fail_reason(build_fail_reason),
      .replay_start(replay_start),
      .replay_busy(replay_busy),
      .build_key_range_write(build_key_range_write),
      .build_key_overlap_index(build_key_overlap_index),
      .key_build_overlap_src(key_build_overlap_src),
      .key_build_overlap_dst(key_build_overlap_dst),
      .build_acl_reg_write(build_acl_reg_write),
      .acl_build_tuples(acl_build_tuples),
      .build_csr_acl_entries(build_csr_acl_entries),
      .build_acl_access(record_access),
      .acl_build_access_done(record_access_done),
      .acl_build_return(record_return)
  );

  // the testbench writes rows itself in the first part of the test, and the installer does later
  assign build_acl_access = tb_owns_rows ? tb_access : record_access;
  assign record_access_done = tb_owns_rows ? '0 : acl_build_access_done;
  always_comb begin
    record_return = acl_build_return;
    if (tb_owns_rows) begin
      for (int w = 0; w < ACL_WAYS; w++) record_return[w].valid = 1'b0;
    end
  end

  bf_acl dut (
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
      .csr_acl_scrub_enable(scrub_enable),
      .acl_passes_begin(acl_passes_begin),
      .acl_csr_corrected(acl_csr_corrected),
      .acl_csr_corrected_count(acl_csr_corrected_count),
      .acl_csr_uncorrectable(acl_csr_uncorrectable),
      .acl_csr_uncorrectable_count(acl_csr_uncorrectable_count)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  initial begin
    #(2 * WATCHDOG_CYCLES * ($test$plusargs("capacity_only") ? 10 : 1));
    $error("watchdog");
    $finish;
  end

  int errors = 0;
  int cycle = 0;

  task automatic check(input logic condition, input string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // reference state: ranges, descriptors and default per epoch, and the bucket image whose
  // entries are the rule lists of both epochs
  typedef struct {
    logic [15:0] low;
    logic [15:0] high;
  } range_s;

  range_s ranges[2][2][ACL_RANGES];
  acl_tuple_t tuples[2][ACL_TUPLES];
  acl_action_t defaults[2];
  typedef struct {
    acl_key_t key;
    acl_half_t half;
  } rule_s;

  acl_row_t image[ACL_TUPLES][ACL_WAYS][ACL_BUCKETS];
  rule_s rules[2][ACL_TUPLES][$];
  int flips[ACL_TUPLES][ACL_WAYS][ACL_BUCKETS][ACL_GRANULES];

  // coverage counts
  int tuple_hits[ACL_TUPLES];
  int default_results = 0;
  int ties = 0;
  int edge_low = 0;
  int edge_high = 0;
  int edge_outside = 0;
  int redirects = 0;
  int flagged = 0;
  int corrected_seen = 0;
  int uncorrectable_seen = 0;
  int results_checked = 0;

  // error reports due per cycle: rows read with an error and the first such row by tuple and way
  typedef struct {
    int corrected;
    int uncorrectable;
    mem_error_t corrected_where;
    mem_error_t uncorrectable_where;
  } reports_s;

  reports_s reports_due[int];
  int reports_checked = 0;
  int multi_row_reports = 0;
  int rows_counted = 0;
  bit scrub_phase = 1'b0;
  int scrub_corrected = 0;
  int scrub_uncorrectable = 0;

  function automatic int row_state(input int t, input int w, input int b);
    int state;
    state = 0;
    for (int g = 0; g < ACL_GRANULES; g++) begin
      if (flips[t][w][b][g] >= 2) return 2;
      if (flips[t][w][b][g] == 1) state = 1;
    end
    return state;
  endfunction

  // an ACL row's address: tuple in bits 12:9, way in bit 8, bucket in bits 7:0
  function automatic mem_error_t row_report(input int t, input int w, input int b);
    mem_error_t report;
    report.valid = 1'b1;
    report.table_id = 4'd10;
    report.addr = (28'(t) << 9) | (28'(w) << 8) | 28'(b);
    return report;
  endfunction

  function automatic void note_row(input int due, input int t, input int w, input int b);
    int state;
    reports_s r;
    state = row_state(t, w, b);
    if (state == 0) return;
    if (reports_due.exists(due)) r = reports_due[due];
    else r = '{0, 0, '0, '0};
    if (state == 1) begin
      if (r.corrected == 0) r.corrected_where = row_report(t, w, b);
      r.corrected++;
    end else begin
      if (r.uncorrectable == 0) r.uncorrectable_where = row_report(t, w, b);
      r.uncorrectable++;
    end
    reports_due[due] = r;
  endfunction

  function automatic int state_named(input mem_error_t report);
    int t;
    int w;
    int b;
    t = int'(report.addr[12:9]);
    w = int'(report.addr[8]);
    b = int'(report.addr[7:0]);
    if (report.table_id != 4'd10 || report.addr[27:13] != '0 || b >= ACL_BUCKETS) return -1;
    return row_state(t, w, b);
  endfunction

  // range label, written from the rule: the lowest enabled range holding the port
  function automatic int label_of(input logic epoch, input int port_dst, input logic [15:0] port,
                                  input logic [ACL_RANGES-1:0] enable);
    for (int i = 0; i < ACL_RANGES; i++) begin
      if (enable[i] && ranges[epoch][port_dst][i].low <= port && port <= ranges[epoch][port_dst][i].high) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic logic [127:0] keep_bits(input logic family, input int length);
    logic [127:0] mask;
    mask = '0;
    if (family) begin
      for (int p = 127; p > 127 - length; p--) mask[p] = 1'b1;
    end else begin
      for (int p = 31; p > 31 - length; p--) mask[p] = 1'b1;
    end
    return mask;
  endfunction

  // the request's key in a tuple, or 0 when the tuple cannot hold it
  function automatic logic tuple_key(input request_t request, input logic epoch, input int t,
                                     output acl_key_t key);
    acl_tuple_t d;
    int src_label;
    int dst_label;
    d = tuples[epoch][t];
    key = '0;
    if (d.family != request.family) return 1'b0;
    src_label = label_of(epoch, 0, request.src_port, d.src_ranges);
    dst_label = label_of(epoch, 1, request.dst_port, d.dst_ranges);
    if (d.src_port_mode == PORT_RANGE && src_label < 0) return 1'b0;
    if (d.dst_port_mode == PORT_RANGE && dst_label < 0) return 1'b0;
    if (d.vrf_exact) key.vrf = request.vrf;
    key.src_addr = request.src_addr & keep_bits(d.family, d.src_length);
    key.dst_addr = request.dst_addr & keep_bits(d.family, d.dst_length);
    if (d.protocol_exact) key.protocol = request.protocol;
    if (d.src_port_mode == PORT_EXACT) key.src_port = request.src_port;
    if (d.src_port_mode == PORT_RANGE) key.src_port = 16'(src_label);
    if (d.dst_port_mode == PORT_EXACT) key.dst_port = request.dst_port;
    if (d.dst_port_mode == PORT_RANGE) key.dst_port = 16'(dst_label);
    return 1'b1;
  endfunction

  // bucket index: crc of the folded key, then multiply-shift
  function automatic int bucket_of(input acl_key_t key, input int way);
    logic [115:0] data;
    logic [15:0] value;
    logic [15:0] poly;
    logic [31:0] src_fold;
    logic [31:0] dst_fold;
    src_fold = 0;
    dst_fold = 0;
    for (int i = 0; i < 4; i++) begin
      src_fold ^= key.src_addr[32*i+:32];
      dst_fold ^= key.dst_addr[32*i+:32];
    end
    data = {key.vrf, key.protocol, key.src_port, key.dst_port, src_fold, dst_fold};
    poly = (way == 0) ? 16'h8BB7 : 16'hC867;
    value = 0;
    for (int i = 115; i >= 0; i--) begin
      if (value[15] ^ data[i]) value = (value << 1) ^ poly;
      else value = value << 1;
    end
    return int'((longint'(value) * ACL_BUCKETS) >> 16);
  endfunction

  // plain model: every entry valid in the epoch is a rule, searched in full
  function automatic acl_result_t expected(input request_t request, input logic epoch, output int best_tuple,
                                           output int tie_count);
    acl_result_t result;
    int best_priority;
    acl_action_t best_action;
    logic uncorrectable;
    best_tuple = -1;
    best_priority = -1;
    tie_count = 0;
    uncorrectable = 1'b0;
    for (int t = 0; t < ACL_TUPLES; t++) begin
      acl_key_t key;
      if (!tuple_key(request, epoch, t, key)) continue;
      for (int w = 0; w < ACL_WAYS; w++) begin
        int b;
        b = bucket_of(key, w);
        for (int g = 0; g < ACL_GRANULES; g++) begin
          if (flips[t][w][b][g] >= 2) uncorrectable = 1'b1;
        end
      end
      foreach (rules[epoch][t][i]) begin
        rule_s r;
        r = rules[epoch][t][i];
        if (r.key == key) begin
          if (int'(r.half.rule_priority) > best_priority) begin
            best_priority = int'(r.half.rule_priority);
            best_tuple = t;
            best_action = r.half.action;
            tie_count = 0;
          end else if (int'(r.half.rule_priority) == best_priority && t != best_tuple) begin
            tie_count++;
          end
        end
      end
    end
    result = '0;
    if (uncorrectable) begin
      result.uncorrectable = 1'b1;
      result.action = ACL_DENY;
    end else if (best_tuple >= 0) begin
      result.hit = 1'b1;
      result.action = best_action.action;
      result.count = best_action.count;
      result.redirect_ecmp = best_action.redirect_ecmp;
      result.redirect_index = best_action.redirect_index;
    end else begin
      result.action = defaults[epoch].action;
      result.count = defaults[epoch].count;
      result.redirect_ecmp = defaults[epoch].redirect_ecmp;
      result.redirect_index = defaults[epoch].redirect_index;
    end
    return result;
  endfunction

  // result scoreboard
  typedef struct {
    int due;
    acl_result_t result;
    request_t request;
    logic epoch;
  } pending_s;

  pending_s pending[$];
  logic request_taken;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_req_tvalid && s_req_tready) begin
        pending_s p;
        int best_tuple;
        int tie_count;
        p.request = request_t'(s_req_tdata);
        p.epoch = tpc_key_epoch;
        p.result = expected(p.request, p.epoch, best_tuple, tie_count);
        p.due = cycle + 25;
        pending.push_back(p);
        if (p.result.uncorrectable) flagged++;
        else if (best_tuple >= 0) tuple_hits[best_tuple]++;
        else default_results++;
        if (!p.result.uncorrectable && tie_count > 0) ties++;
        if (p.result.action == ACL_REDIRECT) redirects++;
        for (int t = 0; t < ACL_TUPLES; t++) begin
          acl_key_t key;
          if (!tuple_key(p.request, p.epoch, t, key)) continue;
          for (int w = 0; w < ACL_WAYS; w++) note_row(cycle + 8, t, w, bucket_of(key, w));
        end
      end
      for (int w = 0; w < ACL_WAYS; w++) begin
        if (acl_build_access_done[w] && !build_acl_access[w].write) begin
          note_row(cycle + 1, int'(build_acl_access[w].tuple), w, int'(build_acl_access[w].bucket));
        end
      end
      if (!scrub_phase) begin
        reports_s want;
        want = reports_due.exists(cycle) ? reports_due[cycle] : '{0, 0, '0, '0};
        if (int'(acl_csr_corrected_count) != want.corrected || acl_csr_corrected != want.corrected_where ||
            int'(acl_csr_uncorrectable_count) != want.uncorrectable ||
            acl_csr_uncorrectable != want.uncorrectable_where) begin
          errors++;
          $error("cycle %0d: reports %0d %p and %0d %p, expected %0d %p and %0d %p", cycle, acl_csr_corrected_count,
                 acl_csr_corrected, acl_csr_uncorrectable_count, acl_csr_uncorrectable, want.corrected,
                 want.corrected_where, want.uncorrectable, want.uncorrectable_where);
        end
        if (want.corrected + want.uncorrectable > 0) reports_checked++;
        if (want.corrected + want.uncorrectable > 2) multi_row_reports++;
        rows_counted += want.corrected + want.uncorrectable;
      end else begin
        scrub_corrected += int'(acl_csr_corrected_count);
        scrub_uncorrectable += int'(acl_csr_uncorrectable_count);
        if (acl_csr_corrected.valid && state_named(acl_csr_corrected) != 1) begin
          errors++;
          $error("cycle %0d: scrub report %p names a row without a single error", cycle, acl_csr_corrected);
        end
        if (acl_csr_uncorrectable.valid && state_named(acl_csr_uncorrectable) != 2) begin
          errors++;
          $error("cycle %0d: scrub report %p names a row without a double error", cycle, acl_csr_uncorrectable);
        end
      end
      reports_due.delete(cycle);
      if (pending.size() > 0 && pending[0].due == cycle) begin
        pending_s p;
        p = pending.pop_front();
        results_checked++;
        if (acl_nh_result_c25 !== p.result) begin
          errors++;
          $error("cycle %0d: epoch %0d vrf %0d family %0d ports %0d/%0d protocol %0d: result %p, expected %p", cycle,
                 p.epoch, p.request.vrf, p.request.family, p.request.src_port, p.request.dst_port,
                 p.request.protocol, acl_nh_result_c25, p.result);
        end
      end
      for (int w = 0; w < ACL_WAYS; w++) begin
        if (!tb_owns_rows && acl_build_access_done[w] && build_acl_access[w].write) row_writes++;
      end
      if (acl_csr_corrected.valid) corrected_seen++;
      if (acl_csr_uncorrectable.valid) uncorrectable_seen++;
      request_taken = s_req_tvalid && s_req_tready;
      cycle++;
    end
  end

  // builder side: records
  // a record is held until done, and a failure seen meanwhile is returned
  task automatic record(input record_kind_e kind, input int words, input logic [21:0] body_head,
                        input logic [BODY_W-1:0] body, input logic expect_malformed, input string what,
                        output fail_reason_e reason);
    int waited;
    @(negedge clk);
    record_valid = 1'b1;
    record_head.kind = kind;
    record_head.words = 6'(words);
    record_head.body = body_head;
    record_body = body;
    reason = FAIL_NONE;
    waited = 0;
    do begin
      @(posedge clk);
      if (build_fail) reason = build_fail_reason;
      waited++;
    end while (!record_done && waited < 20000);
    check(record_done, {what, ": record not done"});
    check(record_malformed == expect_malformed, $sformatf("%s: malformed %0d", what, record_malformed));
    @(negedge clk);
    record_valid = 1'b0;
  endtask

  task automatic send_record(input record_kind_e kind, input int words, input logic [21:0] body_head,
                             input logic [BODY_W-1:0] body, input logic expect_malformed,
                             input string what);
    fail_reason_e reason;
    record(kind, words, body_head, body, expect_malformed, what, reason);
    check(reason == FAIL_NONE, {what, ": failure raised"});
  endtask

  task automatic set_range(input int port_dst, input int index, input logic [15:0] low, input logic [15:0] high);
    send_record(REC_RANGE_SET, RANGE_SET_WORDS, 22'({port_dst[0], 5'(index)}), BODY_W'({high, low}), 1'b0,
                "range set");
    ranges[!tpc_key_epoch][port_dst][index].low = low;
    ranges[!tpc_key_epoch][port_dst][index].high = high;
  endtask

  function automatic logic [BODY_W-1:0] tuple_words(input acl_tuple_t d);
    logic [BODY_W-1:0] body;
    body = '0;
    body[0] = d.family;
    body[1] = d.vrf_exact;
    body[2] = d.protocol_exact;
    body[5:4] = d.src_port_mode;
    body[7:6] = d.dst_port_mode;
    body[15:8] = d.src_length;
    body[23:16] = d.dst_length;
    body[63:32] = d.src_ranges;
    body[95:64] = d.dst_ranges;
    return body;
  endfunction

  task automatic set_tuple(input int t, input acl_tuple_t d, input logic expect_malformed);
    send_record(REC_TUPLE_SET, TUPLE_SET_WORDS, 22'(t), tuple_words(d), expect_malformed, "tuple set");
    if (!expect_malformed) tuples[!tpc_key_epoch][t] = d;
  endtask

  task automatic set_default(input acl_action_t a, input logic expect_malformed);
    send_record(REC_DEFAULT_SET, DEFAULT_SET_WORDS, 22'({a.redirect_ecmp, a.action, 4'd0}),
                BODY_W'({2'b0, a.count, a.redirect_index}), expect_malformed, "default set");
    if (!expect_malformed) defaults[!tpc_key_epoch] = a;
  endtask

  // batch-end rule on the model: one shadow descriptor enables two ranges of a port that share a port
  function automatic logic shadow_overlap();
    logic epoch;
    epoch = !tpc_key_epoch;
    for (int t = 0; t < ACL_TUPLES; t++) begin
      for (int port_dst = 0; port_dst < 2; port_dst++) begin
        logic [ACL_RANGES-1:0] enable;
        enable = port_dst ? tuples[epoch][t].dst_ranges : tuples[epoch][t].src_ranges;
        for (int i = 0; i < ACL_RANGES; i++) begin
          for (int j = i + 1; j < ACL_RANGES; j++) begin
            range_s a;
            range_s b;
            if (!enable[i] || !enable[j]) continue;
            a = ranges[epoch][port_dst][i];
            b = ranges[epoch][port_dst][j];
            if (a.low <= a.high && b.low <= b.high && a.low <= b.high && b.low <= a.high) return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // the case states the outcome it is written for, and the model gives the expected one
  task automatic range_check(input logic intended);
    logic failed;
    logic expect_fail;
    expect_fail = shadow_overlap();
    check(expect_fail == intended, $sformatf("range check case written for failure %0d, shadow ranges give %0d",
                                             intended, expect_fail));
    @(negedge clk);
    check_start = 1'b1;
    @(negedge clk);
    check_start = 1'b0;
    failed = 1'b0;
    while (build_busy) begin
      @(posedge clk);
      if (build_fail) begin
        failed = 1'b1;
        check(build_fail_reason == FAIL_MALFORMED, "range check failure reason");
      end
      @(negedge clk);
    end
    check(failed == expect_fail, $sformatf("range check failed %0d, expected %0d", failed, expect_fail));
  endtask

  // activation flips the epoch, and the replay copies the registers and syncs the touched rows
  // into the new shadow; an abort replays without the flip
  task automatic replay(input logic flip);
    @(negedge clk);
    if (flip) tpc_key_epoch = !tpc_key_epoch;
    replay_start = 1'b1;
    @(negedge clk);
    replay_start = 1'b0;
    while (replay_busy) @(negedge clk);
    ranges[!tpc_key_epoch] = ranges[tpc_key_epoch];
    tuples[!tpc_key_epoch] = tuples[tpc_key_epoch];
    defaults[!tpc_key_epoch] = defaults[tpc_key_epoch];
    if (!tb_owns_rows) begin
      for (int t = 0; t < ACL_TUPLES; t++) rules[!tpc_key_epoch][t] = rules[tpc_key_epoch][t];
    end
  endtask

  task automatic activate();
    replay(1'b1);
  endtask

  // entries in use: keys valid in either epoch
  function automatic int in_use(input int t);
    bit seen[logic [$bits(acl_key_t)-1:0]];
    foreach (rules[0][t][i]) seen[rules[0][t][i].key] = 1'b1;
    foreach (rules[1][t][i]) seen[rules[1][t][i].key] = 1'b1;
    return seen.num();
  endfunction

  // the shadow copy of each register after the replay
  task automatic check_registers(input logic counts);
    for (int t = 0; t < ACL_TUPLES; t++) begin
      check(acl_build_tuples[0][t] == tuples[0][t], $sformatf("tuple %0d epoch 0 descriptor", t));
      check(acl_build_tuples[1][t] == tuples[1][t], $sformatf("tuple %0d epoch 1 descriptor", t));
      if (counts) check(int'(build_csr_acl_entries[t]) == in_use(t), $sformatf("tuple %0d entry count %0d, expected %0d", t,
                                                                 build_csr_acl_entries[t], in_use(t)));
    end
  endtask

  // builder side: bucket rows in the slot
  task automatic row_access(input int t, input int w, input int b, input logic write, input acl_row_t row,
                            output acl_return_t result);
    @(negedge clk);
    tb_access[w].valid = 1'b1;
    tb_access[w].write = write;
    tb_access[w].tuple = 4'(t);
    tb_access[w].bucket = ACL_BUCKET_W'(b);
    tb_access[w].row = row;
    do begin
      @(posedge clk);
    end while (!acl_build_access_done[w]);
    result = acl_build_return[w];
    if (!write) check(result.valid, "read row not returned");
    @(negedge clk);
    tb_access[w] = '0;
  endtask

  task automatic write_row(input int t, input int w, input int b);
    acl_return_t unused;
    row_access(t, w, b, 1'b1, image[t][w][b], unused);
    for (int g = 0; g < ACL_GRANULES; g++) flips[t][w][b][g] = 0;
  endtask

  // backdoor for error injection, one generate branch per bank
  int inject_tuple;
  int inject_way;
  int inject_bucket;
  int inject_bit;
  event inject;

  for (genvar t = 0; t < ACL_TUPLES; t++) begin : g_tuple
    for (genvar w = 0; w < ACL_WAYS; w++) begin : g_way
      always @(inject) begin
        if (inject_tuple == t && inject_way == w) begin
          dut.g_tuple[t].u_tuple.g_way[w].u_ram.mem_q[inject_bucket][inject_bit] =
              !dut.g_tuple[t].u_tuple.g_way[w].u_ram.mem_q[inject_bucket][inject_bit];
        end
      end
    end
  end

  task automatic flip_bit(input int t, input int w, input int b, input int granule, input int bit_index);
    inject_tuple = t;
    inject_way = w;
    inject_bucket = b;
    inject_bit = granule * GRANULE_CODE_W + bit_index;
    ->inject;
    #0;
    flips[t][w][b][granule]++;
  endtask

  task automatic unflip_bit(input int t, input int w, input int b, input int granule, input int bit_index);
    flip_bit(t, w, b, granule, bit_index);
    flips[t][w][b][granule] -= 2;
  endtask

  // rule placement: a key goes to a free slot of either bucket, and a key valid in some epoch
  // joins the rule list
  function automatic logic place(input int t, input acl_key_t key, input acl_half_t half0, input acl_half_t half1,
                                 output int way, output int bucket);
    for (int w = 0; w < ACL_WAYS; w++) begin
      int b;
      b = bucket_of(key, w);
      for (int s = 0; s < ACL_SLOTS; s++) begin
        if (image[t][w][b].entry[s].key == key &&
            (image[t][w][b].entry[s].half[0].valid || image[t][w][b].entry[s].half[1].valid)) begin
          return 1'b0;
        end
      end
    end
    for (int w = 0; w < ACL_WAYS; w++) begin
      int b;
      b = bucket_of(key, w);
      for (int s = 0; s < ACL_SLOTS; s++) begin
        if (!image[t][w][b].entry[s].half[0].valid && !image[t][w][b].entry[s].half[1].valid) begin
          image[t][w][b].entry[s].key = key;
          image[t][w][b].entry[s].half[0] = half0;
          image[t][w][b].entry[s].half[1] = half1;
          if (half0.valid) rules[0][t].push_back('{key, half0});
          if (half1.valid) rules[1][t].push_back('{key, half1});
          way = w;
          bucket = b;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic acl_action_t random_action();
    acl_action_t a;
    a.action = acl_action_e'($urandom_range(0, 2));
    a.count = 14'($urandom());
    a.redirect_ecmp = 1'($urandom());
    a.redirect_index = 16'($urandom());
    return a;
  endfunction

  // a request that a key of the tuple would match, with every masked field random
  function automatic request_t request_for(input int t, input logic epoch, input acl_key_t key, input logic edges);
    acl_tuple_t d;
    request_t q;
    logic [REQ_W-1:0] bits;
    logic [127:0] keep;
    for (int i = 0; i < REQ_W / 32; i++) bits[32*i+:32] = $urandom();
    q = request_t'(bits);
    d = tuples[epoch][t];
    q.family = d.family;
    if (d.vrf_exact) q.vrf = key.vrf;
    keep = keep_bits(d.family, d.src_length);
    q.src_addr = (q.src_addr & ~keep) | key.src_addr;
    keep = keep_bits(d.family, d.dst_length);
    q.dst_addr = (q.dst_addr & ~keep) | key.dst_addr;
    if (d.protocol_exact) q.protocol = key.protocol;
    if (d.src_port_mode == PORT_EXACT) q.src_port = key.src_port;
    if (d.dst_port_mode == PORT_EXACT) q.dst_port = key.dst_port;
    if (d.src_port_mode == PORT_RANGE) begin
      range_s r;
      r = ranges[epoch][0][key.src_port[4:0]];
      q.src_port = 16'($urandom_range(int'(r.low), int'(r.high)));
      // a port of another enabled range that takes the same label, where ranges overlap
      for (int tries = 0; tries < 8; tries++) begin
        logic [15:0] port;
        port = port_in(epoch, 0, d.src_ranges);
        if (label_of(epoch, 0, port, d.src_ranges) == int'(key.src_port)) begin
          q.src_port = port;
          break;
        end
      end
    end
    if (d.dst_port_mode == PORT_RANGE) begin
      range_s r;
      int pick;
      r = ranges[epoch][1][key.dst_port[4:0]];
      pick = edges ? $urandom_range(0, 5) : 5;
      if (pick == 0) begin
        q.dst_port = r.low;
        edge_low++;
      end else if (pick == 1) begin
        q.dst_port = r.high;
        edge_high++;
      end else if (pick == 2 && r.low != 0) begin
        q.dst_port = r.low - 16'd1;
        edge_outside++;
      end else if (pick == 3 && r.high != 16'hffff) begin
        q.dst_port = r.high + 16'd1;
        edge_outside++;
      end else begin
        q.dst_port = 16'($urandom_range(int'(r.low), int'(r.high)));
      end
    end
    return q;
  endfunction

  // a port inside one of the enabled ranges that are not empty
  function automatic logic [15:0] port_in(input logic epoch, input int port_dst, input logic [ACL_RANGES-1:0] enable);
    int choices[$];
    int i;
    for (int r = 0; r < ACL_RANGES; r++) begin
      if (enable[r] && ranges[epoch][port_dst][r].low <= ranges[epoch][port_dst][r].high) choices.push_back(r);
    end
    if (choices.size() == 0) return 16'($urandom());
    i = choices[$urandom_range(0, choices.size() - 1)];
    return 16'($urandom_range(int'(ranges[epoch][port_dst][i].low), int'(ranges[epoch][port_dst][i].high)));
  endfunction

  // a key of the tuple drawn like a request
  function automatic acl_key_t random_key(input int t, input logic epoch);
    acl_tuple_t d;
    request_t q;
    acl_key_t key;
    logic [REQ_W-1:0] bits;
    int tries;
    d = tuples[epoch][t];
    for (tries = 0; tries < 100; tries++) begin
      for (int i = 0; i < REQ_W / 32; i++) bits[32*i+:32] = $urandom();
      q = request_t'(bits);
      q.family = d.family;
      q.vrf = 12'($urandom_range(0, 3));
      q.protocol = ($urandom_range(0, 1) == 0) ? 8'd6 : 8'd17;
      q.src_port = 16'($urandom_range(0, 2000));
      q.dst_port = 16'($urandom_range(0, 2000));
      if (d.src_port_mode == PORT_RANGE) q.src_port = port_in(epoch, 0, d.src_ranges);
      if (d.dst_port_mode == PORT_RANGE) q.dst_port = port_in(epoch, 1, d.dst_ranges);
      if (tuple_key(q, epoch, t, key)) return key;
    end
    return '0;
  endfunction

  // lookups, half of them on the focus request when one is set
  request_t rules_requests[$];
  request_t focus_request;
  logic focus_on = 1'b0;

  // a count below 0 runs until traffic_stop
  logic traffic_stop = 1'b0;

  task automatic lookups(input int count, input logic flip_epoch);
    int sent;
    sent = 0;
    while ((count >= 0) ? (sent < count) : !traffic_stop) begin
      @(negedge clk);
      if (!s_req_tvalid || request_taken) begin
        request_t q;
        int kind;
        int pick;
        if (request_taken) sent++;
        kind = $urandom_range(0, 9);
        if (focus_on && kind < 5) begin
          q = regenerate(focus_request);
        end else if (kind < 7 && rules_requests.size() > 0) begin
          pick = $urandom_range(0, rules_requests.size() - 1);
          q = rules_requests[pick];
          q = regenerate(q);
        end else begin
          logic [REQ_W-1:0] bits;
          for (int i = 0; i < REQ_W / 32; i++) bits[32*i+:32] = $urandom();
          q = request_t'(bits);
          q.src_port = 16'($urandom_range(0, 2000));
          q.dst_port = 16'($urandom_range(0, 2000));
        end
        s_req_tvalid = $urandom_range(0, 9) < 9;
        s_req_tdata = q;
      end
      if (flip_epoch) tpc_key_epoch = 1'($urandom());
    end
    // a request offered is held until taken
    @(negedge clk);
    while (s_req_tvalid && !request_taken) @(negedge clk);
    s_req_tvalid = 1'b0;
    repeat (40) @(negedge clk);
  endtask

  // a stored request names its tuple and epoch in its tag, and the masked fields are drawn again
  function automatic request_t regenerate(input request_t q);
    int t;
    logic epoch;
    acl_key_t key;
    t = int'(q.tag[3:0]);
    epoch = q.tag[4];
    if (!tuple_key(q, epoch, t, key)) return q;
    q = request_for(t, epoch, key, 1'b1);
    q.tag = {11'd0, epoch, 4'(t)};
    return q;
  endfunction

  // rule records
  int rule_ops = 0;
  int row_writes = 0;
  int moved = 0;
  int replaced = 0;
  int deleted = 0;
  int absent = 0;

  function automatic logic [BODY_W-1:0] rule_words(input acl_key_t key, input acl_half_t half);
    logic [BODY_W-1:0] body;
    body = '0;
    body[31:0] = {key.dst_port, key.src_port};
    body[63:32] = {8'd0, key.protocol, 4'd0, key.vrf};
    body[191:64] = key.src_addr;
    body[319:192] = key.dst_addr;
    body[351:320] = {2'd0, half.action.count, half.action.redirect_index};
    return body;
  endfunction

  function automatic int find_rule(input logic epoch, input int t, input acl_key_t key);
    foreach (rules[epoch][t][i]) if (rules[epoch][t][i].key == key) return i;
    return -1;
  endfunction

  task automatic rule_add(input int t, input acl_key_t key, input acl_half_t half, input logic expect_malformed,
                          output fail_reason_e reason);
    int i;
    int writes_before;
    writes_before = row_writes;
    record(REC_ACL_ADD, ACL_ADD_WORDS, {1'b0, half.rule_priority, half.action.redirect_ecmp, half.action.action, 4'(t)},
           rule_words(key, half), expect_malformed, "acl add", reason);
    if (expect_malformed || reason != FAIL_NONE) return;
    rule_ops++;
    // an add that writes more than one row moved entries out of its way
    if (row_writes - writes_before > 1) moved++;
    i = find_rule(!tpc_key_epoch, t, key);
    if (i >= 0) begin
      rules[!tpc_key_epoch][t][i].half = half;
      replaced++;
    end else begin
      rules[!tpc_key_epoch][t].push_back('{key, half});
    end
  endtask

  task automatic rule_delete(input int t, input acl_key_t key, output fail_reason_e reason);
    int i;
    record(REC_ACL_DEL, ACL_DEL_WORDS, 22'(t), rule_words(key, '0), 1'b0, "acl delete", reason);
    if (reason != FAIL_NONE) return;
    rule_ops++;
    i = find_rule(!tpc_key_epoch, t, key);
    if (i >= 0) begin
      rules[!tpc_key_epoch][t].delete(i);
      deleted++;
    end else begin
      absent++;
    end
  endtask

  function automatic acl_half_t random_half();
    acl_half_t half;
    half.valid = 1'b1;
    half.rule_priority = 14'($urandom_range(0, 7));
    half.action = random_action();
    return half;
  endfunction

  // adds, replacements and deletes spread over the tuples, half of them in one tuple filled to
  // about 80 %, with lookups in the active epoch meanwhile
  task automatic rule_batch(input int count, input int heavy, input logic traffic);
    fail_reason_e reason;
    traffic_stop = 1'b0;
    fork
      if (traffic) lookups(-1, 1'b0);
      begin
        for (int n = 0; n < count; n++) begin
          int t;
          int kind;
          logic shadow;
          acl_key_t key;
          int pick;
          shadow = !tpc_key_epoch;
          t = ($urandom_range(0, 1) == 0) ? heavy : $urandom_range(0, 13);
          kind = $urandom_range(0, 19);
          if (kind < 11 && in_use(t) < ACL_WAYS * ACL_BUCKETS * ACL_SLOTS * 8 / 10) begin
            request_t q;
            key = random_key(t, shadow);
            rule_add(t, key, random_half(), 1'b0, reason);
            check(reason == FAIL_NONE, $sformatf("add in tuple %0d failed with %0d", t, reason));
            q = request_for(t, shadow, key, 1'b0);
            q.tag = {11'd0, shadow, 4'(t)};
            rules_requests.push_back(q);
          end else if (kind < 15 && rules[shadow][t].size() > 0) begin
            pick = $urandom_range(0, rules[shadow][t].size() - 1);
            key = rules[shadow][t][pick].key;
            rule_add(t, key, random_half(), 1'b0, reason);
            check(reason == FAIL_NONE, "replacement failed");
          end else if (kind < 18 && rules[shadow][t].size() > 0) begin
            pick = $urandom_range(0, rules[shadow][t].size() - 1);
            key = rules[shadow][t][pick].key;
            rule_delete(t, key, reason);
            check(reason == FAIL_NONE, "delete failed");
          end else if (kind < 19) begin
            key = random_key(t, shadow);
            if (find_rule(shadow, t, key) < 0 && find_rule(!shadow, t, key) < 0) begin
              rule_delete(t, key, reason);
              check(reason == FAIL_NONE, "delete of an absent key failed");
              rule_add(t, key, random_half(), 1'b0, reason);
              check(reason == FAIL_NONE, "add failed");
              rule_delete(t, key, reason);
              check(reason == FAIL_NONE, "delete failed");
            end
          end
        end
        check_registers(1'b1);
        traffic_stop = 1'b1;
      end
    join
    traffic_stop = 1'b0;
  endtask

  // descriptor changes, malformed rules, a kick chain that reaches its bound, and an add that
  // reads a row with a double-bit error
  task automatic rule_limits();
    acl_tuple_t d;
    acl_key_t key;
    acl_key_t keys[$];
    fail_reason_e reason;
    int pair[2];
    int t;
    int g;
    request_t q;

    d = tuples[!tpc_key_epoch][0];
    set_tuple(0, d, 1'b1);
    d = '0;
    d.vrf_exact = 1'b1;
    d.protocol_exact = 1'b1;
    d.src_length = 8'd32;
    d.dst_length = 8'd32;
    d.src_port_mode = PORT_EXACT;
    d.dst_port_mode = PORT_EXACT;
    set_tuple(15, d, 1'b0);
    activate();

    key = random_key(1, !tpc_key_epoch);
    key.vrf = 12'd5;
    rule_add(1, key, random_half(), 1'b1, reason);
    key = random_key(0, !tpc_key_epoch);
    rule_add(0, key, '{1'b1, 14'd1, '{acl_action_e'(2'd3), 14'd0, 1'b0, 16'd0}}, 1'b1, reason);
    key = random_key(4, !tpc_key_epoch);
    key.dst_port = 16'd40;
    rule_add(4, key, random_half(), 1'b1, reason);

    // four keys fill way 0 of a bucket pair, four more of the pair go to way 1, and the ninth
    // must move one of the first four to its other bucket
    t = 15;
    key = random_key(t, !tpc_key_epoch);
    pair[0] = bucket_of(key, 0);
    pair[1] = bucket_of(key, 1);
    for (int tries = 0; tries < 100000 && keys.size() < 9; tries++) begin
      key = random_key(t, !tpc_key_epoch);
      if (bucket_of(key, 0) != pair[0] || key inside {keys}) continue;
      if (keys.size() < 4 ? bucket_of(key, 1) != pair[1] : bucket_of(key, 1) == pair[1]) keys.push_back(key);
    end
    check(keys.size() == 9, "no keys for the move case");
    foreach (keys[i]) begin
      int moved_before;
      moved_before = moved;
      rule_add(t, keys[i], random_half(), 1'b0, reason);
      check(reason == FAIL_NONE, "move case add failed");
      check((moved > moved_before) == (i == 8), $sformatf("move case add %0d moved %0d", i, moved - moved_before));
      q = request_for(t, !tpc_key_epoch, keys[i], 1'b0);
      q.tag = {11'd0, !tpc_key_epoch, 4'(t)};
      rules_requests.push_back(q);
    end
    check_registers(1'b1);
    activate();
    check_registers(1'b1);
    lookups(1000, 1'b1);

    // nine keys of another bucket pair: eight fill it, the ninth finds no free entry
    keys.delete();
    for (int tries = 0; tries < 100000 && keys.size() < 9; tries++) begin
      key = random_key(t, !tpc_key_epoch);
      if (keys.size() == 0) begin
        if (bucket_of(key, 0) != pair[0] && bucket_of(key, 1) != pair[1]) keys.push_back(key);
      end else if (bucket_of(key, 0) == bucket_of(keys[0], 0) && bucket_of(key, 1) == bucket_of(keys[0], 1) &&
                   !(key inside {keys})) begin
        keys.push_back(key);
      end
    end
    check(keys.size() == 9, "no nine keys of one bucket pair");
    for (int i = 0; i < 8; i++) begin
      rule_add(t, keys[i], random_half(), 1'b0, reason);
      check(reason == FAIL_NONE, "bucket pair fill failed");
    end
    check(int'(build_csr_acl_entries[t]) == in_use(t), "entries after the bucket pair fill");
    rule_add(t, keys[8], random_half(), 1'b0, reason);
    check(reason == FAIL_CUCKOO, $sformatf("full bucket pair gave %0d", reason));
    replay(1'b0);
    check_registers(1'b1);

    // a double-bit error in a row the add reads fails it
    key = random_key(t, !tpc_key_epoch);
    g = $urandom_range(0, ACL_GRANULES - 1);
    flip_bit(t, 1, bucket_of(key, 1), g, 3);
    flip_bit(t, 1, bucket_of(key, 1), g, 9);
    rule_add(t, key, random_half(), 1'b0, reason);
    check(reason == FAIL_UNCORRECTABLE, $sformatf("add over a damaged row gave %0d", reason));
    unflip_bit(t, 1, bucket_of(key, 1), g, 3);
    unflip_bit(t, 1, bucket_of(key, 1), g, 9);
    replay(1'b0);
    check_registers(1'b1);
  endtask

  int capacity_lookups = 3000;

  // every tuple emptied through deletes, made an exact 5-tuple, and filled to 80 % of its
  // entries in one batch, 1,024 rules in all at the reduced size
  task automatic capacity();
    fail_reason_e reason;
    acl_tuple_t d;
    int target;
    int placed;
    int moved_before;
    for (int t = 0; t < ACL_TUPLES; t++) begin
      acl_key_t keys[$];
      foreach (rules[!tpc_key_epoch][t][i]) keys.push_back(rules[!tpc_key_epoch][t][i].key);
      foreach (keys[i]) begin
        rule_delete(t, keys[i], reason);
        check(reason == FAIL_NONE, "emptying delete failed");
      end
    end
    activate();
    check_registers(1'b1);
    d = '0;
    d.vrf_exact = 1'b1;
    d.protocol_exact = 1'b1;
    d.src_length = 8'd32;
    d.dst_length = 8'd32;
    d.src_port_mode = PORT_EXACT;
    d.dst_port_mode = PORT_EXACT;
    for (int t = 0; t < ACL_TUPLES; t++) set_tuple(t, d, 1'b0);
    activate();
    rules_requests.delete();
    target = ACL_WAYS * ACL_BUCKETS * ACL_SLOTS * 8 / 10;
    placed = 0;
    moved_before = moved;
    for (int t = 0; t < ACL_TUPLES; t++) begin
      for (int n = 0; n < target; n++) begin
        acl_key_t key;
        request_t q;
        key = random_key(t, !tpc_key_epoch);
        if (find_rule(!tpc_key_epoch, t, key) >= 0) continue;
        rule_add(t, key, random_half(), 1'b0, reason);
        check(reason == FAIL_NONE, $sformatf("capacity add %0d in tuple %0d failed with %0d", n, t, reason));
        if (reason != FAIL_NONE) break;
        placed++;
        q = request_for(t, !tpc_key_epoch, key, 1'b0);
        q.tag = {11'd0, !tpc_key_epoch, 4'(t)};
        rules_requests.push_back(q);
      end
    end
    $display("capacity: %0d rules placed at %0d a tuple, %0d adds moved entries", placed, target, moved - moved_before);
    check(placed == ACL_TUPLES * target, "capacity fill short");
    check_registers(1'b1);
    activate();
    check_registers(1'b1);
    lookups(capacity_lookups, 1'b1);
  endtask

  task automatic clear_rows();
    for (int t = 0; t < ACL_TUPLES; t++) begin
      for (int w = 0; w < ACL_WAYS; w++) begin
        for (int b = 0; b < ACL_BUCKETS; b++) begin
          image[t][w][b] = '0;
          write_row(t, w, b);
        end
      end
      rules[0][t].delete();
      rules[1][t].delete();
    end
  endtask

  // stimulus
  task automatic configure();
    acl_tuple_t d;
    // ranges: source range 0 covers range 1, as in a plain port-class setup
    set_range(0, 0, 16'd1024, 16'd65535);
    set_range(0, 1, 16'd6000, 16'd6063);
    set_range(0, 2, 16'd0, 16'd79);
    set_range(0, 3, 16'd80, 16'd80);
    set_range(0, 4, 16'd81, 16'd599);
    for (int i = 5; i < ACL_RANGES; i++) begin
      int low;
      low = $urandom_range(0, 1900);
      set_range(0, i, 16'(low), 16'(low + $urandom_range(0, 60)));
    end
    for (int i = 0; i < ACL_RANGES; i++) begin
      set_range(1, i, 16'(64 * i), 16'(64 * i + 40));
    end
    set_range(1, 31, 16'd2100, 16'd2000);

    // every field exact, every field any, and mixes of both families
    d = '0;
    d.vrf_exact = 1'b1;
    d.protocol_exact = 1'b1;
    d.src_port_mode = PORT_EXACT;
    d.dst_port_mode = PORT_EXACT;
    d.src_length = 8'd32;
    d.dst_length = 8'd32;
    set_tuple(0, d, 1'b0);
    d = '0;
    set_tuple(1, d, 1'b0);
    d = '0;
    d.family = 1'b1;
    d.vrf_exact = 1'b1;
    d.protocol_exact = 1'b1;
    d.src_port_mode = PORT_EXACT;
    d.dst_port_mode = PORT_EXACT;
    d.src_length = 8'd128;
    d.dst_length = 8'd128;
    set_tuple(2, d, 1'b0);
    d = '0;
    d.family = 1'b1;
    set_tuple(3, d, 1'b0);
    d = '0;
    d.vrf_exact = 1'b1;
    d.src_length = 8'd24;
    d.dst_length = 8'd16;
    d.dst_port_mode = PORT_RANGE;
    d.dst_ranges = 32'h5555_5555;
    set_tuple(4, d, 1'b0);
    d = '0;
    d.protocol_exact = 1'b1;
    d.src_port_mode = PORT_RANGE;
    d.src_ranges = 32'h0000_001d;
    d.dst_length = 8'd1;
    set_tuple(5, d, 1'b0);
    d = '0;
    d.src_port_mode = PORT_RANGE;
    d.src_ranges = 32'h0000_0002;
    d.dst_port_mode = PORT_RANGE;
    d.dst_ranges = 32'hffff_ffff;
    d.src_length = 8'd31;
    set_tuple(6, d, 1'b0);
    d = '0;
    d.family = 1'b1;
    d.vrf_exact = 1'b1;
    d.src_length = 8'd64;
    d.dst_length = 8'd65;
    d.protocol_exact = 1'b1;
    d.dst_port_mode = PORT_RANGE;
    d.dst_ranges = 32'haaaa_aaaa;
    set_tuple(7, d, 1'b0);
    for (int t = 8; t < ACL_TUPLES; t++) begin
      d = '0;
      d.family = 1'($urandom());
      d.vrf_exact = 1'($urandom());
      d.protocol_exact = 1'($urandom());
      d.src_length = 8'($urandom_range(0, d.family ? 128 : 32));
      d.dst_length = 8'($urandom_range(0, d.family ? 128 : 32));
      d.src_port_mode = acl_port_mode_e'($urandom_range(0, 1));
      d.dst_port_mode = acl_port_mode_e'($urandom_range(0, 2));
      d.dst_ranges = 32'h1 << $urandom_range(0, 31);
      set_tuple(t, d, 1'b0);
    end

    // malformed descriptors and default actions change nothing
    d = '0;
    d.src_length = 8'd33;
    set_tuple(9, d, 1'b1);
    d = '0;
    d.family = 1'b1;
    d.dst_length = 8'd129;
    set_tuple(9, d, 1'b1);
    d = '0;
    d.dst_port_mode = acl_port_mode_e'(2'd3);
    set_tuple(9, d, 1'b1);
    set_default(acl_action_t'({2'd3, 14'd5, 1'b0, 16'd9}), 1'b1);
    set_default(acl_action_t'({ACL_DENY, 14'd77, 1'b0, 16'd0}), 1'b0);
  endtask

  task automatic load_rules();
    int placed;
    placed = 0;
    for (int t = 0; t < ACL_TUPLES; t++) begin
      for (int n = 0; n < ACL_BUCKETS * ACL_WAYS * ACL_SLOTS / 2; n++) begin
        acl_key_t key;
        acl_half_t half[2];
        int way;
        int bucket;
        int in_epoch;
        logic epoch;
        in_epoch = $urandom_range(0, 3);
        // the catch-all tuples hold one rule of priority 0 in one epoch, so misses stay common
        if (t == 1) in_epoch = 0;
        if (t == 3) in_epoch = 1;
        epoch = in_epoch == 1;
        key = random_key(t, epoch);
        for (int e = 0; e < 2; e++) begin
          half[e].valid = (in_epoch == 2) || (in_epoch == 3) || (e == in_epoch);
          half[e].rule_priority = 14'($urandom_range(0, 7));
          half[e].action = random_action();
        end
        // same key and result in both epochs for a quarter of the rules
        if (in_epoch == 3) half[1] = half[0];
        if (t == 1 || t == 3) begin
          half[0].rule_priority = '0;
          half[1].rule_priority = '0;
        end
        if (tuples[0][t] != tuples[1][t] && half[0].valid && half[1].valid) half[1].valid = 1'b0;
        if (place(t, key, half[0], half[1], way, bucket)) begin
          request_t q;
          placed++;
          for (int e = 0; e < 2; e++) begin
            if (half[e].valid) begin
              q = request_for(t, 1'(e), key, 1'b0);
              q.tag = {11'd0, 1'(e), 4'(t)};
              rules_requests.push_back(q);
            end
          end
        end
      end
      // an entry valid in neither epoch is never a rule
      begin
        acl_key_t key;
        acl_half_t half;
        int way;
        int bucket;
        key = random_key(t, 1'b0);
        half.valid = 1'b0;
        half.rule_priority = '1;
        half.action = random_action();
        void'(place(t, key, half, half, way, bucket));
      end
    end
    $display("placed %0d rules", placed);
    for (int t = 0; t < ACL_TUPLES; t++) begin
      for (int w = 0; w < ACL_WAYS; w++) begin
        for (int b = 0; b < ACL_BUCKETS; b++) begin
          write_row(t, w, b);
        end
      end
    end
  endtask

  // rows read back through the slot
  task automatic read_back(input int count);
    for (int n = 0; n < count; n++) begin
      acl_return_t result;
      int t;
      int w;
      int b;
      t = $urandom_range(0, ACL_TUPLES - 1);
      w = $urandom_range(0, ACL_WAYS - 1);
      b = $urandom_range(0, ACL_BUCKETS - 1);
      row_access(t, w, b, 1'b0, '0, result);
      check(result.row == image[t][w][b], $sformatf("row %0d/%0d/%0d read back", t, w, b));
      check(!result.uncorrectable, "clean row read as uncorrectable");
    end
  endtask

  // errors: a single flip is corrected, a second in the same granule flags every lookup that
  // reads the row
  task automatic error_case();
    int t;
    int w;
    int b;
    int g;
    int first_bit;
    acl_return_t result;
    int count_before;
    t = 0;
    w = 0;
    b = 0;
    for (int n = 0; n < 200; n++) begin
      request_t q;
      acl_key_t key;
      int pick;
      pick = $urandom_range(0, rules_requests.size() - 1);
      q = rules_requests[pick];
      if (q.tag[4] != tpc_key_epoch) continue;
      t = int'(q.tag[3:0]);
      if (!tuple_key(q, tpc_key_epoch, t, key)) continue;
      w = $urandom_range(0, 1);
      b = bucket_of(key, w);
      focus_request = q;
      focus_on = 1'b1;
      break;
    end
    g = $urandom_range(0, ACL_GRANULES - 1);
    first_bit = $urandom_range(0, GRANULE_CODE_W - 1);
    count_before = corrected_seen;
    flip_bit(t, w, b, g, first_bit);
    lookups(600, 1'b0);
    check(corrected_seen > count_before, "no corrected row reported");
    row_access(t, w, b, 1'b0, '0, result);
    check(result.row == image[t][w][b] && !result.uncorrectable, "single flip not corrected on read back");

    count_before = uncorrectable_seen;
    flip_bit(t, w, b, g, (first_bit + $urandom_range(1, GRANULE_CODE_W - 1)) % GRANULE_CODE_W);
    lookups(1500, 1'b0);
    check(flagged > 0, "no lookup read the damaged row");
    check(uncorrectable_seen > count_before, "no uncorrectable row reported");
    row_access(t, w, b, 1'b0, '0, result);
    check(result.uncorrectable, "double flip not flagged on read back");
    write_row(t, w, b);
    focus_on = 1'b0;
  endtask

  // every row one request reads, one single error each and a double in the last, so one search
  // counts several rows
  task automatic multi_error_case();
    request_t q;
    int rows_t [$];
    int rows_w [$];
    int rows_b [$];
    for (int n = 0; n < 200 && rows_t.size() < 3; n++) begin
      int pick;
      pick = $urandom_range(0, rules_requests.size() - 1);
      q = rules_requests[pick];
      if (q.tag[4] != tpc_key_epoch) continue;
      rows_t.delete();
      rows_w.delete();
      rows_b.delete();
      for (int t = 0; t < ACL_TUPLES; t++) begin
        acl_key_t key;
        if (!tuple_key(q, tpc_key_epoch, t, key)) continue;
        for (int w = 0; w < ACL_WAYS; w++) begin
          rows_t.push_back(t);
          rows_w.push_back(w);
          rows_b.push_back(bucket_of(key, w));
        end
      end
    end
    check(rows_t.size() >= 3, "no request reads three rows");
    foreach (rows_t[i]) begin
      if (row_state(rows_t[i], rows_w[i], rows_b[i]) == 0) flip_bit(rows_t[i], rows_w[i], rows_b[i], 0, $urandom_range(0, GRANULE_CODE_W - 1));
    end
    flip_bit(rows_t[rows_t.size() - 1], rows_w[rows_t.size() - 1], rows_b[rows_t.size() - 1], ACL_GRANULES - 1, 0);
    flip_bit(rows_t[rows_t.size() - 1], rows_w[rows_t.size() - 1], rows_b[rows_t.size() - 1], ACL_GRANULES - 1, 1);
    focus_request = q;
    focus_on = 1'b1;
    lookups(600, 1'b0);
    focus_on = 1'b0;
    check(multi_row_reports > 0, "no lookup counted more than two rows");
    foreach (rows_t[i]) write_row(rows_t[i], rows_w[i], rows_b[i]);
  endtask

  // stored code of one bank row, through the backdoor
  logic [ACL_ROW_CODE_W-1:0] peek_code;
  int peek_tuple;
  int peek_way;
  int peek_bucket;
  event peek;

  for (genvar t = 0; t < ACL_TUPLES; t++) begin : g_peek_tuple
    for (genvar w = 0; w < ACL_WAYS; w++) begin : g_peek_way
      always @(peek) begin
        if (peek_tuple == t && peek_way == w) peek_code = dut.g_tuple[t].u_tuple.g_way[w].u_ram.mem_q[peek_bucket];
      end
    end
  end

  task automatic stored_code(input int t, input int w, input int b, output logic [ACL_ROW_CODE_W-1:0] code);
    peek_tuple = t;
    peek_way = w;
    peek_bucket = b;
    ->peek;
    #0;
    code = peek_code;
  endtask

  task automatic wait_pass();
    @(negedge clk);
    while (!acl_passes_begin) @(negedge clk);
  endtask

  // Errors are placed at the mark of a pass, so the next pass reads every row once. Single
  // errors must then be counted once and gone, double errors counted in every pass and kept.
  task automatic scrub_case();
    int rows_t [$];
    int rows_w [$];
    int rows_b [$];
    int flip_count [$];
    logic [ACL_ROW_CODE_W-1:0] clean [$];
    logic [ACL_ROW_CODE_W-1:0] code;
    while (rows_t.size() < 9) begin
      int t;
      int w;
      int b;
      bit taken;
      t = $urandom_range(0, ACL_TUPLES - 1);
      w = $urandom_range(0, ACL_WAYS - 1);
      b = $urandom_range(0, ACL_BUCKETS - 1);
      taken = t == 0 && w == 0 && b == 0;
      foreach (rows_t[i]) if (rows_t[i] == t && rows_w[i] == w && rows_b[i] == b) taken = 1'b1;
      if (taken) continue;
      rows_t.push_back(t);
      rows_w.push_back(w);
      rows_b.push_back(b);
      flip_count.push_back(rows_t.size() <= 6 ? 1 : 2);
      stored_code(t, w, b, code);
      clean.push_back(code);
    end

    wait_pass();
    foreach (rows_t[i]) begin
      int g;
      int first;
      g = $urandom_range(0, ACL_GRANULES - 1);
      first = $urandom_range(0, GRANULE_CODE_W - 2);
      flip_bit(rows_t[i], rows_w[i], rows_b[i], g, first);
      if (flip_count[i] == 2) flip_bit(rows_t[i], rows_w[i], rows_b[i], g, first + 1);
    end
    scrub_corrected = 0;
    scrub_uncorrectable = 0;
    wait_pass();
    repeat (4) @(negedge clk);
    check(scrub_corrected == 6 && scrub_uncorrectable == 3,
          $sformatf("scrub pass counted %0d corrected and %0d uncorrectable rows, expected 6 and 3", scrub_corrected,
                    scrub_uncorrectable));
    foreach (rows_t[i]) begin
      stored_code(rows_t[i], rows_w[i], rows_b[i], code);
      check((code == clean[i]) == (flip_count[i] == 1),
            $sformatf("row %0d/%0d/%0d with %0d flips: %s after a pass", rows_t[i], rows_w[i], rows_b[i],
                      flip_count[i], flip_count[i] == 1 ? "not written back" : "lost its error"));
      if (flip_count[i] == 1) begin
        for (int g = 0; g < ACL_GRANULES; g++) flips[rows_t[i]][rows_w[i]][rows_b[i]][g] = 0;
      end
    end

    scrub_corrected = 0;
    scrub_uncorrectable = 0;
    wait_pass();
    repeat (4) @(negedge clk);
    check(scrub_corrected == 0 && scrub_uncorrectable == 3,
          $sformatf("second scrub pass counted %0d corrected and %0d uncorrectable rows, expected 0 and 3",
                    scrub_corrected, scrub_uncorrectable));
    foreach (rows_t[i]) if (flip_count[i] == 2) write_row(rows_t[i], rows_w[i], rows_b[i]);
  endtask

  // a builder write between the scrub read and its write-back wins, and the write-back is dropped
  task automatic scrub_race();
    int t;
    int w;
    int b;
    int free_entry;
    acl_row_t saved;
    acl_return_t result;
    free_entry = -1;
    while (free_entry < 0) begin
      t = $urandom_range(0, ACL_TUPLES - 1);
      w = $urandom_range(0, ACL_WAYS - 1);
      b = $urandom_range(1, ACL_BUCKETS - 1);
      for (int e = 0; e < ACL_SLOTS; e++) begin
        if (!image[t][w][b].entry[e].half[0].valid && !image[t][w][b].entry[e].half[1].valid) free_entry = e;
      end
    end
    @(negedge clk);
    while (int'(dut.u_stage.u_scrub.bank_q) != t * ACL_WAYS + w || int'(dut.u_stage.u_scrub.bucket_q) != b) @(negedge clk);
    flip_bit(t, w, b, 0, $urandom_range(0, GRANULE_CODE_W - 1));
    while (!dut.u_stage.u_scrub.pending_q) @(negedge clk);
    saved = image[t][w][b];
    image[t][w][b].entry[free_entry].key.src_port = ~image[t][w][b].entry[free_entry].key.src_port;
    write_row(t, w, b);
    repeat (64) @(negedge clk);
    check(!dut.u_stage.u_scrub.pending_q, "scrub write-back still pending after a builder write to its row");
    row_access(t, w, b, 1'b0, '0, result);
    check(result.row == image[t][w][b] && !result.uncorrectable, "builder write lost to a scrub write-back");
    image[t][w][b] = saved;
    write_row(t, w, b);
  endtask

  initial begin
    rst_n = 1'b0;
    scrub_enable = 1'b0;
    tpc_key_epoch = 1'b0;
    s_req_tvalid = 1'b0;
    s_req_tdata = '0;
    record_valid = 1'b0;
    record_head = '0;
    record_body = '0;
    check_start = 1'b0;
    replay_start = 1'b0;
    tb_access = '0;
    tb_owns_rows = 1'b1;
    request_taken = 1'b0;
    for (int e = 0; e < 2; e++) begin
      for (int d = 0; d < 2; d++) begin
        for (int i = 0; i < ACL_RANGES; i++) begin
          ranges[e][d][i].low = 16'd1;
          ranges[e][d][i].high = 16'd0;
        end
      end
      for (int t = 0; t < ACL_TUPLES; t++) tuples[e][t] = '0;
      defaults[e] = '0;
    end
    foreach (image[t, w, b]) begin
      image[t][w][b] = '0;
      for (int g = 0; g < ACL_GRANULES; g++) flips[t][w][b][g] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (acl_init_done);

    // empty tables after the reset sweep: every lookup takes the reset default
    // the design review's capacity case alone, for a run at the full size
    if ($test$plusargs("capacity_only")) begin
      capacity_lookups = 300;
      tb_owns_rows = 1'b0;
      capacity();
      if (errors == 0) $display("RESULT: PASS tb_acl capacity");
      else $display("RESULT: FAIL tb_acl capacity (%0d errors)", errors);
      $finish;
    end

    read_back(40);
    lookups(300, 1'b1);

    // registers through records, checked before and after activation
    configure();
    range_check(1'b0);
    activate();
    check_registers(1'b1);

    // overlapping enabled ranges in one tuple fail the check, in two tuples they do not
    begin
      acl_tuple_t d;
      d = tuples[!tpc_key_epoch][5];
      d.src_ranges = 32'h3;
      set_tuple(5, d, 1'b0);
      range_check(1'b1);
      d.src_ranges = 32'h1d;
      set_tuple(5, d, 1'b0);
      set_range(1, 31, 16'd2000, 16'd2100);
      d = tuples[!tpc_key_epoch][6];
      d.dst_ranges = 32'h8000_0001;
      set_tuple(6, d, 1'b0);
      range_check(1'b0);
      set_range(1, 30, 16'd2050, 16'd2050);
      range_check(1'b0);
      d.dst_ranges = 32'hc000_0000;
      set_tuple(6, d, 1'b0);
      range_check(1'b1);
      d.dst_ranges = 32'hffff_ffff;
      set_tuple(6, d, 1'b0);
      set_range(1, 31, 16'd2100, 16'd2000);
      set_range(1, 30, 16'd1920, 16'd1960);
      range_check(1'b0);
    end

    // a different default and a different descriptor in the two epochs
    begin
      acl_tuple_t d;
      acl_action_t a;
      a.action = ACL_REDIRECT;
      a.count = 14'd4321;
      a.redirect_ecmp = 1'b1;
      a.redirect_index = 16'h0abc;
      set_default(a, 1'b0);
      d = tuples[!tpc_key_epoch][9];
      d.vrf_exact = !d.vrf_exact;
      set_tuple(9, d, 1'b0);

      // overlapping enabled ranges, which the batch check would refuse, still label from the
      // lowest range
      d = tuples[!tpc_key_epoch][6];
      d.src_ranges = 32'h0000_0003;
      set_tuple(6, d, 1'b0);
    end
    check_registers(1'b1);

    load_rules();
    read_back(60);
    lookups(LOOKUPS, 1'b1);
    error_case();
    multi_error_case();
    lookups(1000, 1'b1);

    // scrubber, without traffic
    scrub_phase = 1'b1;
    scrub_enable = 1'b1;
    scrub_case();
    scrub_race();
    scrub_enable = 1'b0;
    repeat (40) @(negedge clk);
    scrub_phase = 1'b0;

    // activation copies the registers, so both epochs then agree
    activate();
    check_registers(1'b0);
    lookups(500, 1'b1);

    // rule records through the installer, on empty tables
    clear_rows();
    tb_owns_rows = 1'b0;
    rules_requests.delete();
    check_registers(1'b1);

    // enable source range 1 alone in tuple 6 again, because the epoch left by the lookups decides
    // whether the last activation kept its overlapping ranges 0 and 1, and this batch must pass
    begin
      acl_tuple_t d;
      d = tuples[!tpc_key_epoch][6];
      d.src_ranges = 32'h0000_0002;
      set_tuple(6, d, 1'b0);
    end
    rule_batch(240, 0, 1'b1);
    range_check(1'b0);
    activate();
    check_registers(1'b1);
    lookups(2000, 1'b1);

    // a batch under traffic that is aborted, so the shadow halves go back
    rule_batch(120, 2, 1'b1);
    replay(1'b0);
    check_registers(1'b1);
    lookups(1500, 1'b1);

    // and one that commits
    rule_batch(160, 2, 1'b1);
    activate();
    check_registers(1'b1);
    lookups(2000, 1'b1);
    rule_limits();
    lookups(1500, 1'b1);
    capacity();
    $display("rule records %0d, replaced %0d, deleted %0d, absent deletes %0d, adds with moves %0d", rule_ops,
             replaced, deleted, absent, moved);
    check(rule_ops > 300 && replaced > 20 && deleted > 20 && absent > 5 && moved > 0,
          "too few rule records of some kind");

    $display("results %0d, default %0d, ties %0d, redirects %0d, flagged %0d", results_checked, default_results,
             ties, redirects, flagged);
    $display("range edges low %0d high %0d outside %0d, rows corrected %0d uncorrectable %0d", edge_low, edge_high,
             edge_outside, corrected_seen, uncorrectable_seen);
    for (int t = 0; t < ACL_TUPLES; t++) begin
      $display("tuple %0d hits %0d", t, tuple_hits[t]);
      check(tuple_hits[t] > 0, $sformatf("no lookup won in tuple %0d", t));
    end
    check(pending.size() == 0, "results outstanding");
    check(results_checked > LOOKUPS, "too few results");
    check(default_results > 100, "too few default results");
    check(ties > 20, "too few equal-priority ties");
    check(edge_low > 10 && edge_high > 10 && edge_outside > 10, "too few ports at range ends");
    check(redirects > 100, "too few redirects");
    check(reports_checked > 100 && rows_counted > 200, "too few error reports checked");
    $display("error reports checked %0d, rows counted %0d, reports of more than two rows %0d", reports_checked,
             rows_counted, multi_row_reports);
    if (errors == 0) begin
      $display("RESULT: PASS tb_acl");
    end else begin
      $display("RESULT: FAIL tb_acl (%0d errors)", errors);
    end
    $finish;
  end

endmodule
