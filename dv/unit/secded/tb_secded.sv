module tb_secded;

  localparam int CASES = 4;
  localparam int WIDTHS [CASES] = '{64, 32, 16, 8};
  localparam int RANDOM_WORDS = 200;
  localparam int DOUBLE_PER_WORD = 40;

  logic clk = 1'b0;
  int cycles = 0;
  int errors [CASES];
  bit done [CASES];

  always #5 clk = !clk;

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 200000) begin
      $error("watchdog");
      $finish;
    end
  end

  // reference code: data bits fill the non-power-of-two positions, then each check bit
  // cancels its bit of the syndrome and bit 0 makes the overall parity even
  function automatic int check_bits(input int k);
    int r;
    r = 0;
    while ((1 << r) < k + r + 1) r++;
    return r;
  endfunction

  function automatic logic [127:0] model_encode(input logic [127:0] data, input int k);
    logic [127:0] word;
    int n;
    int next;
    int syndrome;
    n = k + check_bits(k);
    word = '0;
    next = 0;
    for (int p = 1; p <= n; p++) begin
      if ((p & (p - 1)) != 0) begin
        word[p] = data[next];
        next++;
      end
    end
    syndrome = 0;
    for (int p = 1; p <= n; p++) begin
      if (word[p]) syndrome ^= p;
    end
    for (int j = 0; (1 << j) <= n; j++) begin
      word[1<<j] = syndrome[j];
    end
    word[0] = ^word;
    return word;
  endfunction

  for (genvar c = 0; c < CASES; c++) begin : g_case
    localparam int W = WIDTHS[c];
    localparam int N = W + check_bits(W) + 1;

    logic [W-1:0] enc_data;
    logic [N-1:0] enc_code;
    logic [N-1:0] dec_code;
    logic [W-1:0] dec_data;
    logic dec_corrected;
    logic dec_uncorrectable;

    bf_secded_enc #(.DATA_W(W)) u_enc (
      .data(enc_data),
      .code(enc_code)
    );

    bf_secded_dec #(.DATA_W(W)) u_dec (
      .code(dec_code),
      .data(dec_data),
      .corrected(dec_corrected),
      .uncorrectable(dec_uncorrectable)
    );

    task automatic check_decode(input logic [N-1:0] code, input logic [W-1:0] expect_data, input bit expect_corrected,
                                input bit expect_uncorrectable, input bit check_data);
      dec_code = code;
      #1;
      if (dec_corrected !== expect_corrected || dec_uncorrectable !== expect_uncorrectable) begin
        $error("width %0d code %h: corrected %b uncorrectable %b, expected %b %b", W, code, dec_corrected,
               dec_uncorrectable, expect_corrected, expect_uncorrectable);
        errors[c]++;
      end
      if (check_data && dec_data !== expect_data) begin
        $error("width %0d code %h: data %h, expected %h", W, code, dec_data, expect_data);
        errors[c]++;
      end
    endtask

    initial begin
      logic [W-1:0] data;
      logic [N-1:0] code;
      logic [127:0] wide;
      int a;
      int b;
      errors[c] = 0;
      if (N != W + (W == 64 ? 8 : W == 32 ? 7 : W == 16 ? 6 : 5)) begin
        $error("width %0d: codeword width %0d", W, N);
        errors[c]++;
      end
      for (int t = 0; t < RANDOM_WORDS + 3; t++) begin
        if (t == 0) data = '0;
        else if (t == 1) data = '1;
        else if (t == 2) data = W'(1);
        else begin
          for (int i = 0; i < W; i += 32) wide[i+:32] = $urandom;
          data = wide[W-1:0];
        end
        enc_data = data;
        #1;
        wide = model_encode(128'(data), W);
        code = wide[N-1:0];
        if (enc_code !== code) begin
          $error("width %0d data %h: code %h, expected %h", W, data, enc_code, code);
          errors[c]++;
        end

        // clean word
        check_decode(code, data, 1'b0, 1'b0, 1'b1);

        // every single-bit error
        for (int p = 0; p < N; p++) begin
          check_decode(code ^ (N'(1) << p), data, 1'b1, 1'b0, 1'b1);
        end

        // double-bit errors, all pairs for the first words, random pairs after
        if (t < 3) begin
          for (a = 0; a < N; a++) begin
            for (b = a + 1; b < N; b++) begin
              check_decode(code ^ (N'(1) << a) ^ (N'(1) << b), data, 1'b0, 1'b1, 1'b0);
            end
          end
        end else begin
          for (int d = 0; d < DOUBLE_PER_WORD; d++) begin
            a = $urandom_range(N - 1);
            b = $urandom_range(N - 2);
            if (b >= a) b++;
            check_decode(code ^ (N'(1) << a) ^ (N'(1) << b), data, 1'b0, 1'b1, 1'b0);
          end
        end
      end
      done[c] = 1'b1;
    end
  end

  initial begin
    int total;
    wait (done[0] && done[1] && done[2] && done[3]);
    total = 0;
    for (int c = 0; c < CASES; c++) total += errors[c];
    if (total == 0) $display("RESULT: PASS tb_secded");
    else $display("RESULT: FAIL tb_secded (%0d errors)", total);
    $finish;
  end

endmodule
