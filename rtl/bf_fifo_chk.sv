module bf_fifo_chk #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 16,
  parameter int FLOP_BITS = 4096
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   push,
  input logic [WIDTH-1:0]       push_data,
  input logic                   full,
  input logic                   pop,
  input logic [WIDTH-1:0]       pop_data,
  input logic                   empty,
  input logic [$clog2(DEPTH):0] count
);

`ifndef SYNTHESIS
  localparam int COUNT_W = $clog2(DEPTH) + 1;

  // handshakes
  a_push_full: assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
    else $error("fifo pushed while full");
  a_pop_empty: assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
    else $error("fifo popped while empty");

  // occupancy
  a_count_range: assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));
  a_full_count: assert property (@(posedge clk) disable iff (!rst_n) full == (count == COUNT_W'(DEPTH)));
  a_empty_count: assert property (@(posedge clk) disable iff (!rst_n) !empty |-> count != '0);
  if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
    a_empty_flops: assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0));
  end
  a_count_step: assert property (@(posedge clk) disable iff (!rst_n)
    ##1 $past(rst_n) |-> count == $past(count) + COUNT_W'($past(push && !full)) - COUNT_W'($past(pop && !empty)));

  // order, with no entry lost or repeated
  logic [WIDTH-1:0] model_q [$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop && !empty && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      if (push && !full) begin
        model_q.push_back(push_data);
      end
    end
  end

  logic model_held;
  logic [WIDTH-1:0] model_head;

  always_comb begin
    model_held = model_q.size() != 0;
    model_head = model_held ? model_q[0] : '0;
  end

  a_order: assert property (@(posedge clk) disable iff (!rst_n) !empty |-> model_held && pop_data == model_head)
    else $error("fifo head is not the oldest entry");

  // a stored entry reaches the output within a few cycles
  a_visible: assert property (@(posedge clk) disable iff (!rst_n) not ((count != '0 && empty) [*4]))
    else $error("fifo holds entries that do not reach the output");
`endif

endmodule

bind bf_fifo bf_fifo_chk #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH),
  .FLOP_BITS(FLOP_BITS)
) u_chk (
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
