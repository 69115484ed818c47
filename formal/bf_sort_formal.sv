module bf_sort_formal import bf_pkg::*; #(
  parameter int CHUNK_ROUTES = 2
) (
  input logic      clk,
  input logic      rst_n,
  input logic      clear,
  input logic      in_valid,
  input route_op_t in_op,
  input logic      flush,
  input logic      out_ready
);

  localparam int ROUTE_W = $clog2(CHUNK_ROUTES);
  localparam int EVENTS = 2 * CHUNK_ROUTES;

  typedef struct packed {
    logic [VRF_W-1:0] vrf;
    logic family;
    logic [KEY_W-1:0] endpoint;
    logic [5:0] route;
    logic high;
  } order_key_t;

  logic in_ready;
  logic out_valid;
  route_op_t out_op;
  logic out_high;
  logic [5:0] out_route;
  logic out_last;
  logic idle;

  bf_sort #(
    .CHUNK_ROUTES(CHUNK_ROUTES)
  ) u_sort (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .in_op(in_op),
    .in_ready(in_ready),
    .flush(flush),
    .out_valid(out_valid),
    .out_op(out_op),
    .out_high(out_high),
    .out_route(out_route),
    .out_last(out_last),
    .out_ready(out_ready),
    .idle(idle)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The parser's routes have IPv4 keys with no bits above the extra bit, and IPv6 keys only
  // where built. To keep the search small, keys vary only in the top and bottom bit of each
  // compare field and VRFs in their lowest bit.
  localparam logic [KEY_W-1:0] KEY_FREE = (KEY_W'(1) << (KEY_W - 1)) | (KEY_W'(1) << LOW_W) |
                                          (KEY_W'(1) << (LOW_W - 1)) | KEY_W'(1);

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume ((in_op.low & ~KEY_FREE) == '0 && (in_op.high & ~KEY_FREE) == '0);
    assume (in_op.vrf[VRF_W-1:1] == '0);
    assume (in_op.family || (in_op.low[KEY_W-1:KEY4_W] == '0 && in_op.high[KEY_W-1:KEY4_W] == '0));
    assume (IPV6_EN || !in_op.family);
  end

  // reference chunks: the one being collected and up to two closed ones
  logic accept;
  logic close;
  logic take;
  logic [ROUTE_W:0] collect_count_q;
  logic [1:0][ROUTE_W:0] chunk_count_q;
  logic chunk_write_q;
  logic chunk_read_q;
  logic [1:0] chunks_q;
  logic [ROUTE_W+1:0] out_events_q;
  logic inside_q;
  order_key_t last_key_q;
  order_key_t out_key;

  assign accept = in_valid && in_ready;
  assign close = !clear && ((accept && collect_count_q == (ROUTE_W + 1)'(CHUNK_ROUTES - 1)) ||
                            (flush && (accept || collect_count_q != '0)));
  assign take = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_count_q <= '0;
      chunk_write_q <= 1'b0;
      chunk_read_q <= 1'b0;
      chunks_q <= '0;
      out_events_q <= '0;
      inside_q <= 1'b0;
    end else if (clear) begin
      collect_count_q <= '0;
      chunk_write_q <= 1'b0;
      chunk_read_q <= 1'b0;
      chunks_q <= '0;
      out_events_q <= '0;
      inside_q <= 1'b0;
    end else begin
      if (close) begin
        chunk_count_q[chunk_write_q] <= collect_count_q + (ROUTE_W + 1)'(accept);
        chunk_write_q <= !chunk_write_q;
        collect_count_q <= '0;
      end else if (accept) begin
        collect_count_q <= collect_count_q + 1'b1;
      end
      if (take) begin
        inside_q <= !out_last;
        last_key_q <= out_key;
        out_events_q <= out_last ? '0 : out_events_q + 1'b1;
        if (out_last) begin
          chunk_read_q <= !chunk_read_q;
        end
      end
      chunks_q <= chunks_q + 2'(close) - 2'(take && out_last);
    end
  end

  always_comb begin
    out_key.vrf = out_op.vrf;
    out_key.family = out_op.family;
    out_key.endpoint = out_high ? out_op.high : out_op.low;
    out_key.route = out_route;
    out_key.high = out_high;
  end

  // a whole chunk of the most routes leaves within the depth
  always_comb begin
    if (rst_n && started_q) begin
      c_chunk_out: cover (take && out_last && chunk_count_q[chunk_read_q] == (ROUTE_W + 1)'(CHUNK_ROUTES));
    end
  end

  // properties
  always_comb begin
    if (rst_n && started_q) begin
      p_chunk_room: assert (chunks_q <= 2'd2);
      p_from_chunk: assert (!out_valid || chunks_q != '0);
      p_route: assert (!out_valid || out_route < 6'(chunk_count_q[chunk_read_q]));
      p_sorted: assert (!(take && inside_q) || out_key > last_key_q);
      p_last: assert (!out_valid || out_last == (out_events_q == (ROUTE_W + 2)'(2 * chunk_count_q[chunk_read_q] - 1)));
    end
  end

endmodule
