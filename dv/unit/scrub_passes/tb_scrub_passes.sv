module tb_scrub_passes;

  localparam int ROWS = 3;
  localparam int CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;

  always #1 clk = !clk;

  logic [31:0] mem_passes_count;
  logic [ROWS-1:0] rows_passes_begin;
  logic [31:0] passes_csr_count;

  bf_scrub_passes #(
    .ROW_SCRUBBERS(ROWS)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .mem_passes_count(mem_passes_count),
    .rows_passes_begin(rows_passes_begin),
    .passes_csr_count(passes_csr_count)
  );

  // The model keeps the cycles of every pass mark since the last rise. A node pass end in cycle
  // e gives a rise when every row scrubber has two marks before e, the first of them no earlier
  // than the last rise.
  int marks [ROWS][$];
  int expected;
  int rises;
  int refused;
  int period [ROWS];
  logic [31:0] node_count;

  always @(posedge clk) begin
    if (rst_n) begin
      bit node_end;
      bit ready;
      // the register shows the count as of the previous edge
      if (passes_csr_count != 32'(expected)) begin
        $error("cycle %0d: SCRUB_PASSES %0d, expected %0d", cycle, passes_csr_count, expected);
        errors++;
      end
      node_end = mem_passes_count != node_count;
      node_count = mem_passes_count;
      ready = 1'b1;
      for (int s = 0; s < ROWS; s++) begin
        if (marks[s].size() < 2) ready = 1'b0;
      end
      if (node_end && ready) begin
        expected++;
        rises++;
        for (int s = 0; s < ROWS; s++) marks[s].delete();
      end else if (node_end) begin
        refused++;
      end
      for (int s = 0; s < ROWS; s++) begin
        if (rows_passes_begin[s]) marks[s].push_back(cycle);
      end
    end
    cycle <= cycle + 1;
  end

  // stimulus: node passes and row passes of random lengths, some row marks in the cycle of a
  // node pass end
  initial begin
    mem_passes_count = '0;
    rows_passes_begin = '0;
    node_count = '0;
    expected = 0;
    rises = 0;
    refused = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      for (int s = 0; s < ROWS; s++) period[s] = $urandom_range(20, 300) >> (phase == 3 ? 4 : 0);
      for (int n = 0; n < CYCLES / 4; n++) begin
        @(negedge clk);
        for (int s = 0; s < ROWS; s++) rows_passes_begin[s] = $urandom_range(period[s] - 1) == 0;
        if ($urandom_range(phase == 0 ? 400 : 60) == 0) begin
          mem_passes_count++;
          if ($urandom_range(3) == 0) rows_passes_begin[$urandom_range(ROWS - 1)] = 1'b1;
        end
      end
    end
    @(negedge clk);
    rows_passes_begin = '0;
    repeat (3) @(negedge clk);
    $display("%0d rises, %0d node pass ends without one", rises, refused);
    if (rises < 200 || refused < 200) begin
      $error("too few cases");
      errors++;
    end
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
