module bf_fifo_chk #(
  /* verilator lint_off UNUSEDPARAM */
  parameter int WIDTH = 32,
  /* verilator lint_on UNUSEDPARAM */
  parameter int DEPTH = 16
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   push,
  input logic                   full,
  input logic                   pop,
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
  a_count_step: assert property (@(posedge clk) disable iff (!rst_n)
    ##1 $past(rst_n) |-> count == $past(count) + COUNT_W'($past(push && !full)) - COUNT_W'($past(pop && !empty)));

  // a stored entry reaches the output within a few cycles
  a_visible: assert property (@(posedge clk) disable iff (!rst_n) not ((count != '0 && empty) [*4]))
    else $error("fifo holds entries that do not reach the output");
`endif

endmodule

bind bf_fifo bf_fifo_chk #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .push(push),
  .full(full),
  .pop(pop),
  .empty(empty),
  .count(count)
);
