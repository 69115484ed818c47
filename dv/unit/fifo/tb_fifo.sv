module tb_fifo;

  localparam int CASES = 5;
  localparam int WIDTHS [CASES] = '{32, 8, 17, 32, 12};
  localparam int DEPTHS [CASES] = '{16, 10, 512, 200, 1000};
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;
  bit done [CASES];

  always #5 clk = !clk;

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLES + 2000) begin
      $error("watchdog");
      $finish;
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  for (genvar c = 0; c < CASES; c++) begin : g_case
    localparam int W = WIDTHS[c];
    localparam int D = DEPTHS[c];
    localparam bit FLOPS = W * D <= 4096;

    logic push;
    logic [W-1:0] push_data;
    logic full;
    logic pop;
    logic [W-1:0] pop_data;
    logic empty;
    logic [$clog2(D):0] count;
    logic [W-1:0] model [$];
    int hidden;
    int max_hidden;
    int popped;
    int saw_full;

    bf_fifo #(
      .WIDTH(W),
      .DEPTH(D)
    ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_data),
      .full(full),
      .pop(pop),
      .pop_data(pop_data),
      .empty(empty),
      .count(count)
    );

    initial begin
      int push_rate;
      int pop_rate;
      push = 1'b0;
      pop = 1'b0;
      push_data = '0;
      hidden = 0;
      max_hidden = 0;
      popped = 0;
      saw_full = 0;
      wait (rst_n);
      for (int t = 0; t < CYCLES; t++) begin
        // phases: fill, drain, balanced, random
        case ((t / 1500) % 4)
          0: begin push_rate = 90; pop_rate = 20; end
          1: begin push_rate = 20; pop_rate = 90; end
          2: begin push_rate = 100; pop_rate = 100; end
          default: begin push_rate = 50; pop_rate = 50; end
        endcase
        @(negedge clk);

        // outputs against the model
        if (count !== ($clog2(D) + 1)'(model.size())) begin
          $error("case %0d: count %0d, expected %0d", c, count, model.size());
          errors++;
        end
        if (full !== (model.size() == D)) begin
          $error("case %0d: full %b with %0d entries", c, full, model.size());
          errors++;
        end
        if (FLOPS && empty !== (model.size() == 0)) begin
          $error("case %0d: empty %b with %0d entries", c, empty, model.size());
          errors++;
        end
        if (!empty && model.size() == 0) begin
          $error("case %0d: not empty with no entries", c);
          errors++;
        end
        if (!empty && model.size() != 0 && pop_data !== model[0]) begin
          $error("case %0d: pop_data %h, expected %h", c, pop_data, model[0]);
          errors++;
        end
        hidden = (empty && model.size() != 0) ? hidden + 1 : 0;
        if (hidden > max_hidden) max_hidden = hidden;
        if (full) saw_full++;

        push = !full && ($urandom_range(99) < push_rate);
        pop = !empty && ($urandom_range(99) < pop_rate);
        push_data = W'({$urandom, $urandom});
        if (pop) begin
          void'(model.pop_front());
          popped++;
        end
        if (push) model.push_back(push_data);
      end
      @(negedge clk);
      push = 1'b0;
      pop = 1'b0;
      // The simulator fails an attempt of the visibility assertion still open at the finish,
      // so the last push is given time to reach the output.
      repeat (8) @(negedge clk);
      if (max_hidden > 3) begin
        $error("case %0d: entries hidden from the output for %0d cycles", c, max_hidden);
        errors++;
      end
      if (saw_full == 0 || popped < CYCLES / 4) begin
        $error("case %0d: full seen %0d cycles, %0d pops", c, saw_full, popped);
        errors++;
      end
      done[c] = 1'b1;
    end
  end

  initial begin
    wait (done[0] && done[1] && done[2] && done[3] && done[4]);
    if (errors == 0) $display("RESULT: PASS tb_fifo");
    else $display("RESULT: FAIL tb_fifo (%0d errors)", errors);
    $finish;
  end

endmodule
