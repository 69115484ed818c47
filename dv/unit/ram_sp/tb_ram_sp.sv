module tb_ram_sp;

  localparam int CASES = 7;
  localparam int WIDTHS [CASES] = '{64, 1512, 1512, 39, 34, 64, 100};
  localparam int DEPTHS [CASES] = '{16, 40, 300, 600, 300, 100, 2100};
  localparam int CYCLES = 6000;

  logic clk = 1'b0;
  int cycle = 0;
  int errors = 0;
  int reads [CASES];
  bit done [CASES];

  always #5 clk = !clk;

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLES + 3000) begin
      $error("watchdog");
      $finish;
    end
  end

  for (genvar c = 0; c < CASES; c++) begin : g_case
    localparam int W = WIDTHS[c];
    localparam int D = DEPTHS[c];
    localparam int A = $clog2(D);

    logic enable;
    logic write;
    logic [A-1:0] addr;
    logic [W-1:0] wdata;
    logic [W-1:0] rdata;
    logic [W-1:0] model [D];
    logic [W-1:0] expect_rdata;
    bit expect_valid;

    bf_ram_sp #(
      .WIDTH(W),
      .DEPTH(D)
    ) u_ram (
      .clk(clk),
      .enable(enable),
      .write(write),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
    );

    function automatic logic [W-1:0] random_word();
      logic [W+31:0] word;
      for (int i = 0; i < W; i += 32) word[i+:32] = $urandom;
      return word[W-1:0];
    endfunction

    initial begin
      reads[c] = 0;
      expect_valid = 1'b0;
      enable = 1'b0;
      write = 1'b0;
      addr = '0;
      wdata = '0;

      // fill every word first so every read has a known answer
      for (int i = 0; i < D; i++) begin
        @(negedge clk);
        enable = 1'b1;
        write = 1'b1;
        addr = A'(i);
        wdata = random_word();
        model[i] = wdata;
      end

      // random mix, reads checked one cycle later and again while held
      for (int t = 0; t < CYCLES; t++) begin
        @(negedge clk);
        if (expect_valid && rdata !== expect_rdata) begin
          $error("case %0d (%0dx%0d): rdata %h, expected %h", c, D, W, rdata, expect_rdata);
          errors++;
        end
        enable = ($urandom_range(3) != 0);
        write = $urandom_range(1);
        addr = A'($urandom_range(D - 1));
        wdata = random_word();
        if (enable && write) begin
          model[addr] = wdata;
        end else if (enable) begin
          expect_rdata = model[addr];
          expect_valid = 1'b1;
          reads[c]++;
        end
      end
      @(negedge clk);
      enable = 1'b0;
      @(negedge clk);
      if (rdata !== expect_rdata) begin
        $error("case %0d: final rdata %h, expected %h", c, rdata, expect_rdata);
        errors++;
      end

`ifndef BF_RAM_MACRO_SIM
      // backdoor view
      for (int i = 0; i < D; i++) begin
        if (u_ram.mem_q[i] !== model[i]) begin
          $error("case %0d: mem_q[%0d] %h, expected %h", c, i, u_ram.mem_q[i], model[i]);
          errors++;
        end
      end
`endif
      done[c] = 1'b1;
    end
  end

`ifdef BF_RAM_MACRO_SIM
  // tiling: 300 words of 1512 bits are two rows of six 256x256 macros, upper bits zero
  bit check_tiles = 1'b0;
  int tiles_checked = 0;

  for (genvar r = 0; r < 2; r++) begin : g_tile_row
    for (genvar col = 0; col < 6; col++) begin : g_tile_col
      initial begin
        logic [1535:0] word;
        wait (check_tiles);
        for (int i = 0; i < (r == 0 ? 256 : 44); i++) begin
          word = 1536'(g_case[2].model[r*256+i]);
          if (g_case[2].u_ram.g_tiled.g_row[r].g_col[col].g_m.u_macro.mem_q[i] !== word[col*256+:256]) begin
            $error("tiling: row %0d column %0d word %0d differs", r, col, i);
            errors++;
          end
        end
        tiles_checked++;
      end
    end
  end
`endif

  initial begin
    wait (done[0] && done[1] && done[2] && done[3] && done[4] && done[5]);

`ifdef BF_RAM_MACRO_SIM
    check_tiles = 1'b1;
    wait (tiles_checked == 12);
    // the flop size keeps its array
    for (int i = 0; i < 16; i++) begin
      if (g_case[0].u_ram.mem_q[i] !== g_case[0].model[i]) begin
        $error("flops: mem_q[%0d] differs", i);
        errors++;
      end
    end
`endif
    for (int c = 0; c < CASES; c++) begin
      if (reads[c] < CYCLES / 4) begin
        $error("case %0d: only %0d reads", c, reads[c]);
        errors++;
      end
    end
    if (errors == 0) $display("RESULT: PASS tb_ram_sp");
    else $display("RESULT: FAIL tb_ram_sp (%0d errors)", errors);
    $finish;
  end

endmodule
