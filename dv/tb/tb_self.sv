module tb_self;
  import bf_pkg::*;
  import bf_model_pkg::*;
  import bf_tb_stim_pkg::*;

  // crc of the usual check string
  task automatic check_crc();
    bit [31:0] crc;
    string text;
    beats_t beats;
    frame_t frame;
    beats_t packed_beats;
    text = "123456789";
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < text.len(); i++) crc = crc32_update(crc, text[i]);
    check(~crc == 32'hCBF4_3926, $sformatf("crc32 of 123456789 is %h", ~crc));
    frame = '0;
    frame.header.kind = FRM_COMMIT;
    frame.header.src = 4'd3;
    frame.header.dst = 4'd0;
    frame.time_ns = 64'h0123_4567_89AB_CDEF;
    frame_pack(frame, packed_beats);
    check(frame_unpack(packed_beats) == frame, "frame pack and unpack disagree");
    check(packed_beats[0][3:0] == 4'(FRM_COMMIT) && packed_beats[4] == 64'h0123_4567_89AB_CDEF,
          "frame beats are not in header-first order");
    check(packed_beats[5][31:0] == frame_crc(packed_beats), "frame crc beat");
  endtask

  // every single error corrected, every double error flagged
  task automatic check_secded();
    int widths[$];
    widths = '{64, 32, 16, 8};
    foreach (widths[w]) begin
      int k;
      int n;
      k = widths[w];
      n = k + secded_check_bits(k) + 1;
      for (int trial = 0; trial < 200; trial++) begin
        bit [63:0] data;
        bit [63:0] decoded;
        bit [71:0] code;
        bit [71:0] bad;
        int first;
        int second;
        int status;
        data = {$urandom, $urandom};
        if (k < 64) data &= (64'd1 << k) - 1;
        code = secded_encode(data, k);
        status = secded_decode(code, k, decoded);
        check(status == 0 && decoded == data, $sformatf("secded %0d clean word", k));
        first = $urandom_range(n - 1);
        bad = code;
        bad[first] ^= 1'b1;
        status = secded_decode(bad, k, decoded);
        check(status == 1 && decoded == data, $sformatf("secded %0d single error at %0d: status %0d", k, first, status));
        second = (first + $urandom_range(n - 1, 1)) % n;
        bad[second] ^= 1'b1;
        status = secded_decode(bad, k, decoded);
        check(status == 2, $sformatf("secded %0d double error at %0d and %0d: status %0d", k, first, second, status));
      end
      begin
        bit [63:0] decoded;
        check(secded_decode('0, k, decoded) == 0 && decoded == 0, "all-zero codeword");
      end
    end
    // data bit 0 sits at position 3, check bit 0 covers it
    begin
      bit [71:0] code;
      code = secded_encode(64'h1, 64);
      check(code[3] == 1'b1 && code[1] == 1'b1 && code[2] == 1'b1 && code[4] == 1'b0 && code[0] == 1'b1,
            $sformatf("secded layout of data bit 0: %h", code));
    end
  endtask

  // tree image walks agree with the linear scan
  task automatic check_images();
    for (int trial = 0; trial < 6; trial++) begin
      bf_stimulus stim;
      bf_tables t;
      bf_tree_image image;
      int vrfs[$];
      stim = new();
      vrfs = '{0, 1, 2};
      t = new();
      foreach (vrfs[v])
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          int count;
          count = (trial < 2) ? $urandom_range(3, 1) : $urandom_range(60, 10);
          for (int n = 0; n < count; n++) t.add(stim.random_prefix(VRF_W'(vrfs[v]), f[0], 0));
        end
      image = new();
      image.placed = trial[0];
      if (trial == 5) image.narrow_root = bf_tree_image::root_addr(1'b0, 0, 1'b0);
      if (!image.build(t)) begin
        check(1'b0, $sformatf("image build: %s", image.error));
        continue;
      end
      foreach (vrfs[v])
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++)
          for (int n = 0; n < 400; n++) begin
            bit [65:0] key;
            route_t walked;
            longint path[$];
            int best;
            key = address_key(f[0], stim.random_key(t, VRF_W'(vrfs[v]), f[0]));
            walked = image.walk(1'($urandom_range(1)), vrfs[v], f[0], key, path);
            best = t.match(VRF_W'(vrfs[v]), f[0], key, 1'b1);
            if (best < 0) check(!walked.valid, $sformatf("trial %0d: key %h should miss", trial, key));
            else check(walked.valid && walked.length == PLEN_W'(t.prefixes[best].len) &&
                       walked.index == t.prefixes[best].index && walked.ecmp == t.prefixes[best].ecmp,
                       $sformatf("trial %0d: key %h walks to %0d, model %s", trial, key, walked.length,
                                 prefix_text(t.prefixes[best])));
          end
      foreach (image.nodes[key]) begin
        node_t decoded;
        check(node_decode(node_encode(image.nodes[key]), decoded) == 0 && decoded == image.nodes[key], "node codeword");
      end
      if (trial == 5) check(image.height[bf_tree_image::root_addr(1'b0, 0, 1'b0)] >= 2, "deep image is shallow");
    end
  endtask

  // batch covers and record words
  task automatic check_records();
    bf_tables t;
    bf_batch b;
    bf_record r;
    bit [31:0] words[$];
    prefix_s wide;
    prefix_s narrow;
    t = new();
    wide = '{vrf: 3, family: 0, addr: 128'h0A00_0000, len: 8, ecmp: 0, index: 7};
    narrow = '{vrf: 3, family: 0, addr: 128'h0A01_0000, len: 16, ecmp: 1, index: 2};
    t.add(wide);
    t.add(narrow);
    b = new(16'h55);
    r = new(REC_ROUTE_DEL);
    r.vrf = 3;
    r.addr = 128'h0A01_0000;
    r.len = 16;
    b.records.push_back(r);
    b.fill_covers(t);
    check(r.cover_valid && r.cover_len == 8 && r.cover_index == 7, "delete cover is the /8");
    b.encode(words);
    check(words.size() == 8, $sformatf("delete and batch end take %0d words", words.size()));
    check(words[0] == {4'h2, 6'd6, 1'b0, 8'd16, 1'b0, 12'd3}, $sformatf("route head %h", words[0]));
    check(words[1] == 32'h0A01_0000 && words[2] == 0, "route address words");
    check(words[5] == {1'b1, 7'd8, 7'd0, 1'b0, 16'd7}, $sformatf("cover word %h", words[5]));
    check(words[6] == {4'hF, 6'd2, 6'd0, 16'h55} && words[7] == 32'd1, "batch end words");
    b.apply(t);
    check(t.find(3, 0, 128'h0A01_0000, 16) < 0 && t.find(3, 0, 128'h0A00_0000, 8) >= 0, "delete applied");
    check(t.match(11, 0, 34'h0A01_0203) >= 0, "reduced vrf aliasing in the model");
  endtask

  // acl search against hand-worked cases
  task automatic check_acl();
    bf_acl acl;
    request_t q;
    acl_key_s key;
    acl_action_s action;
    int tuple;
    acl = new();
    check(acl_crc(116'h1, 16'h8BB7) == 16'h8BB7 && acl_crc(116'h2, 16'h8BB7) == 16'h9CD9 && acl_crc('0, 16'hC867) == 16'h0,
          "acl crc of one bit");
    check(acl_prefix(1'b0, {96'hF, 32'h0A0B_0C0D}, 24) == 128'h0A0B_0C00 && acl_prefix(1'b0, 128'h1234, 0) == 128'h0 &&
          acl_prefix(1'b1, {16'h2001, 112'hFFFF}, 16) == {16'h2001, 112'h0}, "acl prefixes");

    // overlapping ranges label the lower one, empty ranges hold nothing
    acl.range_low[0][3] = 10;
    acl.range_high[0][3] = 20;
    acl.range_low[0][1] = 15;
    acl.range_high[0][1] = 30;
    acl.range_low[0][2] = 9;
    acl.range_high[0][2] = 8;
    check(acl.label(0, 32'hE, 16) == 1 && acl.label(0, 32'h8, 16) == 3 && acl.label(0, 32'hC, 31) == -1 &&
          acl.label(0, 32'h4, 9) == -1 && acl.overlapping() == 1'b0, "acl labels");
    acl.tuples[0].src_enable = 32'hA;
    check(acl.overlapping(), "acl overlap of enabled ranges");
    acl.tuples[0].src_enable = 32'h0;

    // equal priority in tuples 4 and 9, the lower tuple wins; a higher priority in 12 wins over both
    acl.tuples[4] = '{family: 0, vrf_exact: 1, protocol_exact: 0, src_mode: 0, dst_mode: 0, src_len: 0, dst_len: 24,
                      src_enable: 0, dst_enable: 0};
    acl.tuples[9] = '{family: 0, vrf_exact: 0, protocol_exact: 1, src_mode: 2, dst_mode: 1, src_len: 0, dst_len: 0,
                      src_enable: 32'h8, dst_enable: 0};
    q = '0;
    q.vrf = 12'd5;
    q.protocol = 8'd6;
    q.src_port = 16'd12;
    q.dst_port = 16'd80;
    q.dst_addr = {96'hFFFF, 32'h0A00_0177};
    check(acl.request_key(9, q, key) && key.src_port == 3 && key.dst_port == 80 && key.protocol == 6 && key.vrf == 0,
          "acl key with a range label");
    acl.add(9, '{key: key, rank: 300, action: '{action: 2, ecmp: 1, index: 16'd7, count: 14'd9}});
    check(acl.request_key(4, q, key) && key.dst_addr == 128'h0A00_0100 && key.vrf == 5, "acl key with a prefix");
    acl.add(4, '{key: key, rank: 300, action: '{action: 1, ecmp: 0, index: 16'd0, count: 14'd4}});
    check(acl.search(q, action, tuple) && tuple == 4 && action.action == 1 && action.count == 4, "acl tie to the lower tuple");
    q.src_port = 16'd21;
    check(acl.search(q, action, tuple) && tuple == 4, "acl port outside every range");
    q.src_port = 16'd20;
    void'(acl.request_key(9, q, key));
    acl.add(9, '{key: key, rank: 301, action: '{action: 2, ecmp: 1, index: 16'd7, count: 14'd9}});
    check(acl.rules[9].size() == 1 && acl.search(q, action, tuple) && tuple == 9 && action.action == 2 && action.index == 7,
          "acl higher priority");
    q.family = 1'b1;
    check(!acl.search(q, action, tuple) && action == acl.default_action, "acl family");
  endtask

  initial begin
    check_crc();
    check_secded();
    check_images();
    check_records();
    check_acl();
    cover_report();
    if (error_count == 0 && check_count > 1000) $display("RESULT: PASS model_selftest (%0d checks)", check_count);
    else begin
      $display("RESULT: FAIL model_selftest (%0d checks, %0d errors)", check_count, error_count);
      $error("model self-test failed");
    end
    $finish;
  end
endmodule
