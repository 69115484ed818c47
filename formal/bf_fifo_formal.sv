module bf_fifo_formal #(
  parameter int WIDTH = 4,
  parameter int DEPTH = 5,
  parameter int FLOP_BITS = 4096
) (
  input logic             clk,
  input logic             rst_n,
  input logic             push,
  input logic             pop,
  input logic [WIDTH-1:0] push_fill
);

  localparam int COUNT_W = $clog2(DEPTH) + 1;
  localparam int TAG_W = COUNT_W + 1;
  localparam bit FLOPS = WIDTH * DEPTH <= FLOP_BITS;

  logic full;
  logic empty;
  logic [WIDTH-1:0] push_data;
  logic [WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  // The low bits of every entry carry its push number, so one compare at the head checks order,
  // loss and duplication. The design never looks at the data, so free upper bits add nothing.
  // A FLOP_BITS of zero selects the RAM structure at any size.
  logic [TAG_W-1:0] push_tag_q;
  logic [TAG_W-1:0] pop_tag_q;
  logic [COUNT_W:0] held_q;
  logic [2:0] hidden_q;
  logic started_q = 1'b0;

  assign push_data = {push_fill[WIDTH-1:TAG_W], push_tag_q};

  bf_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .FLOP_BITS(FLOP_BITS)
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

  // reset at the start
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // reference count and tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_tag_q <= '0;
      pop_tag_q <= '0;
      held_q <= '0;
      hidden_q <= '0;
    end else begin
      if (push && !full) begin
        push_tag_q <= push_tag_q + 1'b1;
      end
      if (pop && !empty) begin
        pop_tag_q <= pop_tag_q + 1'b1;
      end
      held_q <= held_q + (COUNT_W + 1)'(push && !full) - (COUNT_W + 1)'(pop && !empty);
      hidden_q <= (count != '0 && empty) ? hidden_q + 3'd1 : 3'd0;
    end
  end

  // the RAM is both written and read within the depth
  if (!FLOPS) begin : g_reach
    always_comb begin
      if (rst_n && started_q) begin
        c_ram_read: cover (u_fifo.g_ram.in_flight_q && u_fifo.g_ram.stored_q != '0);
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n && started_q) begin
      p_count: assert (count == COUNT_W'(held_q));
      p_no_overflow: assert (held_q <= (COUNT_W + 1)'(DEPTH));
      p_full: assert (full == (count == COUNT_W'(DEPTH)));
      p_empty: assert (empty || count != '0);
      p_empty_flops: assert (!FLOPS || empty == (count == '0));
      p_visible: assert (hidden_q < 3'd4);
      p_order: assert (empty || pop_data[TAG_W-1:0] == pop_tag_q);
    end
  end

endmodule
