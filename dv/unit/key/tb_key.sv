module tb_key;
  import bf_pkg::*;

  localparam int CYCLES = 20000;
  localparam int INIT_CYCLE = 37;
  localparam int RANGES = 32;

  logic clk;
  logic rst_n;
  logic mem_key_init_done;
  logic tpc_key_epoch;
  logic s_req_tvalid;
  logic s_req_tready;
  logic [REQ_W-1:0] s_req_tdata;
  probe_t build_key_probe;
  logic key_build_probe_taken;
  range_write_t build_key_range_write;
  logic [4:0] build_key_overlap_index;
  logic [31:0] key_build_overlap_src;
  logic [31:0] key_build_overlap_dst;
  token_t key_tree_token_c1;
  request_t key_req_c1;
  logic [31:0] key_acl_src_match_c2;
  logic [31:0] key_acl_dst_match_c2;
  logic key_mem_enter;
  logic key_mem_enter_epoch;

  bf_key dut (
      .clk(clk),
      .rst_n(rst_n),
      .mem_key_init_done(mem_key_init_done),
      .tpc_key_epoch(tpc_key_epoch),
      .s_req_tvalid(s_req_tvalid),
      .s_req_tready(s_req_tready),
      .s_req_tdata(s_req_tdata),
      .build_key_probe(build_key_probe),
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

  initial clk = 1'b0;
  always #1 clk = !clk;

  // watchdog
  initial begin
    #(4 * CYCLES + 400);
    $error("watchdog");
    $finish;
  end

  // model state
  int errors = 0;
  int cycle = 0;
  int frame_count = 0;
  int accepts = 0;
  int probes_taken = 0;
  int src_hits = 0;
  int dst_hits = 0;
  int slot_tokens = 0;
  int overlaps = 0;
  int copies = 0;
  logic [15:0] low_model[2][2][RANGES];
  logic [15:0] high_model[2][2][RANGES];
  token_t expect_token;
  request_t expect_request;
  logic expect_match_valid;
  logic [31:0] expect_src_match;
  logic [31:0] expect_dst_match;
  logic probe_seen_taken;
  logic request_taken;
  request_t first_request;
  int first_ready = -1;
  int first_accept = -1;
  logic [TAG_W-1:0] first_tag;

  function automatic logic [REQ_W-1:0] random_request();
    request_t request;
    logic [REQ_W-1:0] bits;
    for (int i = 0; i < REQ_W / 32; i++) begin
      bits[32*i+:32] = $urandom();
    end
    request = request_t'(bits);
    // ports near the range bounds so that ranges hit often
    request.src_port = ($urandom_range(0, 3) == 0) ? 16'($urandom()) : 16'($urandom_range(0, 300));
    request.dst_port = ($urandom_range(0, 3) == 0) ? 16'($urandom()) : 16'($urandom_range(0, 300));
    return request;
  endfunction

  function automatic logic [KEY_W-1:0] model_key(input request_t request);
    if (IPV6_EN && request.family) begin
      return {1'b0, request.dst_addr[127:64]};
    end
    return {32'b0, 1'b0, request.dst_addr[31:0]};
  endfunction

  function automatic probe_t random_probe();
    probe_t probe;
    probe.valid = 1'b1;
    probe.epoch = 1'($urandom());
    probe.vrf = 12'($urandom());
    probe.family = 1'($urandom());
    probe.key = {1'($urandom()), $urandom(), $urandom()};
    return probe;
  endfunction

  task automatic check(input logic condition, input string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // outputs of the cycle that ends at this edge, then the model steps
  always @(posedge clk) begin
    if (rst_n) begin
      logic ready;
      logic accept;
      logic probe_take;
      request_t request;
      ready = mem_key_init_done && frame_count != SLOT_CYCLE;
      accept = s_req_tvalid && ready;
      probe_take = frame_count == SLOT_CYCLE && mem_key_init_done && build_key_probe.valid;
      request = request_t'(s_req_tdata);

      check(s_req_tready == ready, "tready");
      check(key_tree_token_c1.valid == expect_token.valid, "token valid");
      check(key_tree_token_c1.slot == expect_token.slot, "token slot");
      check(key_tree_token_c1.probe == expect_token.probe, "token probe");
      check(key_build_probe_taken == expect_token.probe, "probe taken");
      check(key_mem_enter == (expect_token.valid || expect_token.probe), "enter");
      if (expect_token.valid) begin
        check(key_tree_token_c1.epoch == expect_token.epoch, "token epoch");
        check(key_tree_token_c1.vrf == expect_token.vrf, "token vrf");
        check(key_tree_token_c1.family == expect_token.family, "token family");
        check(key_tree_token_c1.key == expect_token.key, "token key");
        check(key_tree_token_c1.tag == expect_token.tag, "token tag");
        check(key_tree_token_c1.hash == expect_token.hash, "token hash");
        check(key_req_c1 == expect_request, "request register");
        check(key_mem_enter_epoch == expect_token.epoch, "enter epoch");
      end
      if (expect_token.probe) begin
        check(key_tree_token_c1.epoch == expect_token.epoch, "probe epoch");
        check(key_tree_token_c1.vrf == expect_token.vrf, "probe vrf");
        check(key_tree_token_c1.family == expect_token.family, "probe family");
        check(key_tree_token_c1.key == expect_token.key, "probe key");
        check(key_mem_enter_epoch == expect_token.epoch, "probe enter epoch");
      end
      if (expect_match_valid) begin
        check(key_acl_src_match_c2 == expect_src_match, "source range match");
        check(key_acl_dst_match_c2 == expect_dst_match, "destination range match");
        src_hits += $countones(expect_src_match);
        dst_hits += $countones(expect_dst_match);
      end

      // match vectors for the token now in cycle 1
      expect_match_valid = expect_token.valid;
      for (int i = 0; i < RANGES; i++) begin
        expect_src_match[i] = low_model[expect_token.epoch][0][i] <= expect_request.src_port &&
            expect_request.src_port <= high_model[expect_token.epoch][0][i];
        expect_dst_match[i] = low_model[expect_token.epoch][1][i] <= expect_request.dst_port &&
            expect_request.dst_port <= high_model[expect_token.epoch][1][i];
      end

      // token for the next cycle
      expect_token.valid = accept;
      expect_token.slot  = frame_count == SLOT_CYCLE;
      expect_token.probe = probe_take;
      if (ready && first_ready < 0) first_ready = cycle;
      if (accept && first_accept < 0) begin
        first_accept = cycle;
        first_tag = request.tag;
      end
      if (accept) begin
        accepts++;
        expect_token.epoch = tpc_key_epoch;
        expect_token.vrf = request.vrf;
        expect_token.family = request.family;
        expect_token.key = model_key(request);
        expect_token.tag = request.tag;
        expect_token.hash = request.flow_hash;
        expect_request = request;
      end else if (probe_take) begin
        probes_taken++;
        expect_token.epoch = build_key_probe.epoch;
        expect_token.vrf = build_key_probe.vrf;
        expect_token.family = build_key_probe.family;
        expect_token.key = build_key_probe.key;
      end
      if (frame_count == SLOT_CYCLE) begin
        slot_tokens++;
      end

      // overlaps of the indexed shadow range with the other ranges of its port
      for (int d = 0; d < 2; d++) begin
        logic [31:0] expect_overlap;
        logic [15:0] low;
        logic [15:0] high;
        low  = low_model[!tpc_key_epoch][d][build_key_overlap_index];
        high = high_model[!tpc_key_epoch][d][build_key_overlap_index];
        for (int i = 0; i < RANGES; i++) begin
          logic [15:0] other_low;
          logic [15:0] other_high;
          other_low = low_model[!tpc_key_epoch][d][i];
          other_high = high_model[!tpc_key_epoch][d][i];
          expect_overlap[i] = i != int'(build_key_overlap_index) && low <= high && other_low <= other_high &&
              !(high < other_low || other_high < low);
        end
        overlaps += $countones(expect_overlap);
        check((d ? key_build_overlap_dst : key_build_overlap_src) == expect_overlap, "range overlap row");
      end

      if (build_key_range_write.copy) begin
        copies++;
        low_model[build_key_range_write.epoch] = low_model[!build_key_range_write.epoch];
        high_model[build_key_range_write.epoch] = high_model[!build_key_range_write.epoch];
      end else if (build_key_range_write.valid) begin
        low_model[build_key_range_write.epoch][build_key_range_write.dst][build_key_range_write.index] =
            build_key_range_write.low;
        high_model[build_key_range_write.epoch][build_key_range_write.dst][build_key_range_write.index] =
            build_key_range_write.high;
      end

      probe_seen_taken = key_build_probe_taken;
      request_taken = accept;
      frame_count = (frame_count + 1) % FRAME_CYCLES;
      cycle++;
    end
  end

  // stimulus, changed away from the sampling edge
  always @(negedge clk) begin
    if (rst_n) begin
      // the request is held until accepted
      if (!s_req_tvalid || request_taken) begin
        s_req_tvalid <= $urandom_range(0, 9) < 8;
        s_req_tdata  <= random_request();
      end
      tpc_key_epoch <= 1'($urandom());
      if (cycle >= INIT_CYCLE) begin
        mem_key_init_done <= 1'b1;
      end

      // builder probe, held until the taken pulse
      if (build_key_probe.valid && probe_seen_taken) begin
        build_key_probe <= ($urandom_range(0, 1) == 0) ? random_probe() : '0;
      end else if (!build_key_probe.valid && $urandom_range(0, 7) == 0) begin
        build_key_probe <= random_probe();
      end

      build_key_overlap_index <= 5'($urandom());
      build_key_range_write <= '0;
      if ($urandom_range(0, 99) == 0) begin
        range_write_t write;
        write = '0;
        write.copy = 1'b1;
        write.epoch = 1'($urandom());
        build_key_range_write <= write;
      end else if ($urandom_range(0, 3) == 0) begin
        range_write_t write;
        write.valid = 1'b1;
        write.copy = 1'b0;
        write.epoch = 1'($urandom());
        write.dst   = 1'($urandom());
        write.index = 5'($urandom());
        write.low   = ($urandom_range(0, 7) == 0) ? 16'($urandom()) : 16'($urandom_range(0, 256));
        write.high  = ($urandom_range(0, 7) == 0) ? 16'hffff : 16'($urandom_range(0, 300));
        build_key_range_write <= write;
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    mem_key_init_done = 1'b0;
    tpc_key_epoch = 1'b0;
    s_req_tvalid = 1'b0;
    s_req_tdata = '0;
    build_key_probe = random_probe();
    build_key_range_write = '0;
    build_key_overlap_index = '0;
    expect_token = '0;
    expect_request = '0;
    expect_match_valid = 1'b0;
    probe_seen_taken = 1'b0;
    request_taken = 1'b0;
    for (int e = 0; e < 2; e++) begin
      for (int d = 0; d < 2; d++) begin
        for (int i = 0; i < RANGES; i++) begin
          low_model[e][d][i]  = 16'd1;
          high_model[e][d][i] = 16'd0;
        end
      end
    end
    // a request offered in the first cycle out of reset waits for the root sweep
    first_request = request_t'(random_request());
    repeat (3) @(negedge clk);
    s_req_tvalid = 1'b1;
    s_req_tdata = first_request;
    rst_n = 1'b1;
    while (cycle < CYCLES) begin
      @(negedge clk);
    end

    check(accepts > CYCLES / 2, "too few requests accepted");
    check(probes_taken > CYCLES / 64, "too few probes taken");
    check(src_hits > 1000 && dst_hits > 1000, "too few range matches");
    check(slot_tokens == CYCLES / FRAME_CYCLES, "slot token count");
    check(first_ready > 0 && first_accept == first_ready && first_tag == first_request.tag,
          $sformatf("request offered after reset accepted in cycle %0d, ready first in cycle %0d", first_accept, first_ready));
    check(overlaps > 1000 && copies > 50, "too few overlaps or copies");
    $display("accepted %0d, probes %0d, range matches %0d and %0d", accepts, probes_taken,
             src_hits, dst_hits);
    if (errors == 0) begin
      $display("RESULT: PASS tb_key");
    end else begin
      $display("RESULT: FAIL tb_key (%0d errors)", errors);
    end
    $finish;
  end

endmodule
