// a checker samples the reset for disable iff
/* verilator lint_off SYNCASYNCNET */
module bf_sort_chk import bf_pkg::*; #(
  parameter int CHUNK_ROUTES = 64
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic in_valid,
  input  route_op_t in_op,
  input  logic in_ready,
  input  logic close,
  input  logic out_valid,
  input  route_op_t out_op,
  input  logic out_high,
  input  logic [5:0] out_route,
  input  logic out_last,
  input  logic out_ready,
  input  logic idle,
  input  logic running_q,
  input  logic exit_valid,
  input  logic exit_real,
  input  logic collect_bank_q,
  input  logic entry_real,
  input  logic entry_bank,
  input  logic read_issue,
  input  logic read_bank_q
);

`ifndef SYNTHESIS

  localparam int HASH_BITS = ($bits(route_op_t) + 7 + 7) / 8 * 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  typedef struct packed {
    logic [VRF_W-1:0] vrf;
    logic family;
    logic [KEY_W-1:0] endpoint;
    logic [5:0] route;
    logic high;
  } order_key_t;

  function automatic logic [31:0] event_hash(input route_op_t op, input logic high, input logic [5:0] route);
    logic [HASH_BITS-1:0] bits;
    logic [31:0] h;
    bits = HASH_BITS'({op, high, route});
    h = 32'h811c_9dc5;
    for (int i = 0; i < HASH_BITS; i += 8) begin
      h = (h ^ 32'(bits[i+:8])) * 32'h0100_0193;
    end
    return h;
  endfunction

  // handshakes
  a_in_held: assert property (in_valid && !in_ready && !clear |=> clear || (in_valid && $stable(in_op)))
    else $error("sorter input dropped before it was taken");
  a_out_held: assert property (out_valid && !out_ready && !clear |=>
                               out_valid && $stable(out_op) && $stable(out_high) && $stable(out_route) &&
                               $stable(out_last))
    else $error("sorter output changed before it was taken");
  a_clear_empty: assert property (clear |=> idle && !out_valid);

  // the array holds a token exactly where the window bookkeeping expects one
  a_exit_expected: assert property (running_q |-> exit_valid == exit_real)
    else $error("sorter token found where none was expected, or missing");

  // one access a cycle on each record bank
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_bank_port: assert property ($onehot0({in_valid && in_ready && collect_bank_q == 1'(b),
                                            entry_real && !clear && entry_bank == 1'(b),
                                            read_issue && read_bank_q == 1'(b)}))
      else $error("two accesses to sorter bank %0d in one cycle", b);
  end

  // order within a chunk
  order_key_t last_key_q;
  logic inside_q;
  order_key_t out_key;

  always_comb begin
    out_key.vrf = out_op.vrf;
    out_key.family = out_op.family;
    out_key.endpoint = out_high ? out_op.high : out_op.low;
    out_key.route = out_route;
    out_key.high = out_high;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= 1'b0;
    end else if (clear) begin
      inside_q <= 1'b0;
    end else if (out_valid && out_ready) begin
      inside_q <= !out_last;
      last_key_q <= out_key;
    end
  end

  a_sorted: assert property (out_valid && out_ready && inside_q |-> out_key > last_key_q)
    else $error("sorter output out of order within a chunk");

  // counts and checksums, chunk by chunk, in and out
  logic [7:0] in_events_q;
  logic [5:0] in_route_q;
  logic [31:0] in_sum_q;
  logic [7:0] out_events_q;
  logic [31:0] out_sum_q;
  logic [1:0][7:0] chunk_events_q;
  logic [1:0][31:0] chunk_sum_q;
  logic chunk_write_q;
  logic chunk_read_q;
  logic [1:0] chunks_q;
  logic [7:0] in_events;
  logic [31:0] in_sum;
  logic [7:0] out_events;
  logic [31:0] out_sum;

  always_comb begin
    in_events = in_events_q;
    in_sum = in_sum_q;
    if (in_valid && in_ready) begin
      in_events = in_events_q + 8'd2;
      in_sum = in_sum_q + event_hash(in_op, 1'b0, in_route_q) + event_hash(in_op, 1'b1, in_route_q);
    end
    out_events = out_events_q + 8'd1;
    out_sum = out_sum_q + event_hash(out_op, out_high, out_route);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_events_q <= '0;
      in_route_q <= '0;
      in_sum_q <= '0;
      out_events_q <= '0;
      out_sum_q <= '0;
      chunk_write_q <= 1'b0;
      chunk_read_q <= 1'b0;
      chunks_q <= '0;
    end else if (clear) begin
      in_events_q <= '0;
      in_route_q <= '0;
      in_sum_q <= '0;
      out_events_q <= '0;
      out_sum_q <= '0;
      chunk_write_q <= 1'b0;
      chunk_read_q <= 1'b0;
      chunks_q <= '0;
    end else begin
      if (close) begin
        chunk_events_q[chunk_write_q] <= in_events;
        chunk_sum_q[chunk_write_q] <= in_sum;
        chunk_write_q <= !chunk_write_q;
        in_events_q <= '0;
        in_route_q <= '0;
        in_sum_q <= '0;
      end else if (in_valid && in_ready) begin
        in_events_q <= in_events;
        in_route_q <= in_route_q + 6'd1;
        in_sum_q <= in_sum;
      end

      if (out_valid && out_ready) begin
        if (out_last) begin
          out_events_q <= '0;
          out_sum_q <= '0;
          chunk_read_q <= !chunk_read_q;
        end else begin
          out_events_q <= out_events;
          out_sum_q <= out_sum;
        end
      end

      chunks_q <= chunks_q + 2'(close) - 2'(out_valid && out_ready && out_last);
    end
  end

  a_chunk_size: assert property (close |-> in_events != '0 && in_events <= 8'(2 * CHUNK_ROUTES));
  a_chunks_held: assert property (!(close && chunks_q == 2'd2 && !(out_valid && out_ready && out_last)))
    else $error("sorter closed a third chunk");
  a_out_from_chunk: assert property (out_valid |-> chunks_q != '0)
    else $error("sorter output without a closed chunk");
  a_count: assert property (out_valid && out_ready && out_last |-> out_events == chunk_events_q[chunk_read_q])
    else $error("sorter chunk left with %0d events, %0d went in", out_events, chunk_events_q[chunk_read_q]);
  a_checksum: assert property (out_valid && out_ready && out_last |-> out_sum == chunk_sum_q[chunk_read_q])
    else $error("sorter chunk checksum differs between input and output");
  a_count_bound: assert property (out_valid && out_ready && !out_last |-> out_events < chunk_events_q[chunk_read_q])
    else $error("sorter chunk gave more events than went in");
  a_idle: assert property (idle |-> chunks_q == '0 && in_events_q == '0);

  // every event names a route of its chunk and carries that route's change unaltered
  route_op_t [1:0][CHUNK_ROUTES-1:0] chunk_ops_q;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready && !clear) begin
      chunk_ops_q[chunk_write_q][in_route_q] <= in_op;
    end
  end

  a_route_range: assert property (out_valid |-> 8'({out_route, 1'b1}) < chunk_events_q[chunk_read_q])
    else $error("sorter event names route %0d outside its chunk", out_route);
  a_op_kept: assert property (out_valid |-> out_op == chunk_ops_q[chunk_read_q][out_route])
    else $error("sorter event of route %0d does not carry the change that went in", out_route);

`endif

endmodule

bind bf_sort bf_sort_chk #(
  .CHUNK_ROUTES(CHUNK_ROUTES)
) u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .clear(clear),
  .in_valid(in_valid),
  .in_op(in_op),
  .in_ready(in_ready),
  .close(close),
  .out_valid(out_valid),
  .out_op(out_op),
  .out_high(out_high),
  .out_route(out_route),
  .out_last(out_last),
  .out_ready(out_ready),
  .idle(idle),
  .running_q(running_q),
  .exit_valid(exit_valid),
  .exit_real(exit_real),
  .collect_bank_q(collect_bank_q),
  .entry_real(entry_real),
  .entry_bank(entry_window.bank),
  .read_issue(read_issue),
  .read_bank_q(read_bank_q)
);
