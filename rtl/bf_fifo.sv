module bf_fifo #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 16,
  parameter int FLOP_BITS = 4096
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   push,
  input  logic [WIDTH-1:0]       push_data,
  output logic                   full,
  input  logic                   pop,
  output logic [WIDTH-1:0]       pop_data,
  output logic                   empty,
  output logic [$clog2(DEPTH):0] count
);

  localparam int COUNT_W = $clog2(DEPTH) + 1;
  localparam bit FLOPS = WIDTH * DEPTH <= FLOP_BITS;

  logic push_ok;
  logic pop_ok;
  logic [COUNT_W-1:0] count_q;
  logic full_q;

  assign push_ok = push && !full_q;
  assign pop_ok = pop && !empty;

  // occupancy
  // The full flag is set a cycle ahead from the count, so a push sees a register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      full_q <= 1'b0;
    end else if (push_ok != pop_ok) begin
      count_q <= push_ok ? count_q + 1'b1 : count_q - 1'b1;
      full_q <= push_ok && count_q == COUNT_W'(DEPTH - 1);
    end
  end

  assign count = count_q;
  assign full = full_q;

  if (FLOPS) begin : g_flops
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic [WIDTH-1:0] mem_q [DEPTH];
    logic [PTR_W-1:0] write_ptr_q;
    logic [PTR_W-1:0] read_ptr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
        read_ptr_q <= '0;
      end else begin
        if (push_ok) begin
          write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
        end
        if (pop_ok) begin
          read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push_ok) begin
        mem_q[write_ptr_q] <= push_data;
      end
    end

    assign pop_data = mem_q[read_ptr_q];
    assign empty = count_q == '0;
  end else begin : g_ram
    // The single-port RAM holds pairs of entries, so one access a cycle keeps up with a push
    // and a pop every cycle. A push is registered first and routed in the next cycle, so the
    // routing never waits on the pusher's logic. A lone entry waits in the half register until
    // its pair arrives, and a four-entry output buffer gives the fall-through word. Entries go
    // straight from the push register to the output buffer while the RAM, the read in flight
    // and the half register are empty. An entry shows at the output two or more cycles after
    // its push, so empty can be high for a few cycles while count is not zero.
    localparam int PAIRS = (DEPTH + 1) / 2;
    localparam int PAIR_PTR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
    localparam int OUT_DEPTH = 4;

    logic stage_valid_q;
    logic [WIDTH-1:0] stage_q;
    logic [PAIR_PTR_W-1:0] write_ptr_q;
    logic [PAIR_PTR_W-1:0] read_ptr_q;
    logic [PAIR_PTR_W:0] stored_q;
    logic stored_empty_q;
    logic ram_idle_q;
    logic in_flight_q;
    logic half_valid_q;
    logic [WIDTH-1:0] half_q;
    logic [WIDTH-1:0] out_q [OUT_DEPTH];
    logic [1:0] out_head_q;
    logic [2:0] out_count_q;

    logic ram_idle;
    logic direct_one;
    logic direct_two;
    logic flush_half;
    logic ram_write;
    logic ram_read;
    logic [2*WIDTH-1:0] ram_rdata;
    logic [1:0] out_add;
    logic [WIDTH-1:0] out_first;
    logic [WIDTH-1:0] out_second;

    // push register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid_q <= 1'b0;
      end else begin
        stage_valid_q <= push_ok;
      end
    end

    always_ff @(posedge clk) begin
      if (push_ok) begin
        stage_q <= push_data;
      end
    end

    // routing of the registered push and the half register
    assign ram_idle = ram_idle_q;
    assign direct_one = stage_valid_q && ram_idle && !half_valid_q && out_count_q < 3'(OUT_DEPTH);
    assign direct_two = stage_valid_q && ram_idle && half_valid_q && out_count_q <= 3'(OUT_DEPTH - 2);
    assign flush_half = !stage_valid_q && ram_idle && half_valid_q && out_count_q < 3'(OUT_DEPTH);
    assign ram_write = stage_valid_q && half_valid_q && !direct_two;
    assign ram_read = !ram_write && !stored_empty_q &&
                      (out_count_q + (in_flight_q ? 3'd2 : 3'd0)) <= 3'(OUT_DEPTH - 2);

    bf_ram_sp #(
      .WIDTH(2 * WIDTH),
      .DEPTH(PAIRS)
    ) u_ram (
      .clk(clk),
      .enable(ram_write || ram_read),
      .write(ram_write),
      .addr(ram_write ? write_ptr_q : read_ptr_q),
      .wdata({stage_q, half_q}),
      .rdata(ram_rdata)
    );

    // pair pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
        read_ptr_q <= '0;
        stored_q <= '0;
        stored_empty_q <= 1'b1;
        ram_idle_q <= 1'b1;
        in_flight_q <= 1'b0;
        half_valid_q <= 1'b0;
      end else begin
        if (ram_write) begin
          write_ptr_q <= (write_ptr_q == PAIR_PTR_W'(PAIRS - 1)) ? '0 : write_ptr_q + 1'b1;
          stored_q <= stored_q + 1'b1;
          stored_empty_q <= 1'b0;
        end else if (ram_read) begin
          read_ptr_q <= (read_ptr_q == PAIR_PTR_W'(PAIRS - 1)) ? '0 : read_ptr_q + 1'b1;
          stored_q <= stored_q - 1'b1;
          stored_empty_q <= stored_q == (PAIR_PTR_W + 1)'(1);
        end
        in_flight_q <= ram_read;
        ram_idle_q <= !ram_write && !ram_read && stored_empty_q;
        if (stage_valid_q && !direct_one && !direct_two) begin
          half_valid_q <= !half_valid_q;
        end else if (flush_half || direct_two) begin
          half_valid_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid_q && !half_valid_q && !direct_one) begin
        half_q <= stage_q;
      end
    end

    // output buffer
    always_comb begin
      out_add = 2'd0;
      out_first = stage_q;
      out_second = stage_q;
      if (in_flight_q) begin
        out_add = 2'd2;
        out_first = ram_rdata[WIDTH-1:0];
        out_second = ram_rdata[2*WIDTH-1:WIDTH];
      end else if (direct_two) begin
        out_add = 2'd2;
        out_first = half_q;
      end else if (flush_half) begin
        out_add = 2'd1;
        out_first = half_q;
      end else if (direct_one) begin
        out_add = 2'd1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_head_q <= '0;
        out_count_q <= '0;
      end else begin
        if (pop_ok) begin
          out_head_q <= out_head_q + 1'b1;
        end
        out_count_q <= out_count_q + 3'(out_add) - 3'(pop_ok);
      end
    end

    always_ff @(posedge clk) begin
      if (out_add != 2'd0) begin
        out_q[out_head_q+2'(out_count_q)] <= out_first;
      end
      if (out_add == 2'd2) begin
        out_q[out_head_q+2'(out_count_q)+2'd1] <= out_second;
      end
    end

    assign pop_data = out_q[out_head_q];
    assign empty = out_count_q == '0;
  end

endmodule
