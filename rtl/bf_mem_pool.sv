module bf_mem_pool import bf_pkg::*; #(
  parameter int LEVEL = 1,
  parameter int LOG_LIMIT = 4096
) (
  input  logic             clk,
  input  logic             rst_n,
  // allocation
  input  logic             alloc,
  output logic             alloc_valid,
  output logic             alloc_ok,
  output logic [PTR_W-1:0] alloc_index,
  // replaced nodes of the open batch
  input  logic             replace,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [PTR_W-1:0] replace_index,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             batch_begin,
  // retirement
  input  logic             drain,
  input  logic             drain_commit,
  output logic             drained,
  output logic             log_overflow,
  // status and free events
  output logic [PTR_W:0]   free_count,
  output logic             free_push,
  output logic [PTR_W-1:0] free_index
);

  localparam int NODES = level_nodes(LEVEL);
  localparam int INDEX_W = (NODES > 1) ? $clog2(NODES) : 1;
  localparam int RESERVE = (NODES / 64 > 2) ? NODES / 64 : 2;
  localparam int LOG_DEPTH = (NODES < LOG_LIMIT) ? NODES : LOG_LIMIT;
  localparam int FREE_W = PTR_W + 1;
  localparam int CREDIT_W = PTR_W + 2;
  localparam int LOG_COUNT_W = $clog2(LOG_DEPTH) + 1;
  localparam int FREE_COUNT_W = $clog2(NODES) + 1;

  logic [INDEX_W:0] fresh_q;
  logic fresh_left;
  logic [FREE_W-1:0] free_q;
  logic signed [CREDIT_W-1:0] above_q;
  logic signed [CREDIT_W-1:0] credit_q;
  logic overflow_q;
  logic grant;
  logic [INDEX_W-1:0] grant_index;

  logic returned_push;
  logic [INDEX_W-1:0] returned_push_index;
  logic returned_pop;
  logic [INDEX_W-1:0] returned_index;
  logic returned_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic returned_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FREE_COUNT_W-1:0] returned_count;

  logic new_push;
  logic new_pop;
  logic [INDEX_W-1:0] new_index;
  logic new_empty;
  logic new_full;
  logic [LOG_COUNT_W-1:0] new_count;

  logic old_push;
  logic old_pop;
  logic [INDEX_W-1:0] old_index;
  logic old_empty;
  logic old_full;
  logic [LOG_COUNT_W-1:0] old_count;

  // allocation decision
  // Fresh indices come first. A returned node is taken only once every index has been handed
  // out, so the returned list can lag its pushes by a few cycles without refusing a request.
  assign fresh_left = fresh_q != (INDEX_W + 1)'(NODES);
  assign grant = alloc && free_q != '0 && credit_q > 0 && !new_full && (fresh_left || !returned_empty);
  assign grant_index = fresh_left ? fresh_q[INDEX_W-1:0] : returned_index;
  assign returned_pop = grant && !fresh_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
      alloc_ok <= 1'b0;
      alloc_index <= '0;
    end else begin
      alloc_valid <= alloc;
      alloc_ok <= grant;
      alloc_index <= grant ? PTR_W'(grant_index) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (grant && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // free count, its margin over the reserve, and the batch's credit
  // The credit is the batch's replaced nodes plus the margin at batch begin minus its
  // allocations, kept as a counter so that no cycle needs more than an increment.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= FREE_W'(NODES);
      above_q <= CREDIT_W'(NODES - RESERVE);
      credit_q <= CREDIT_W'(NODES - RESERVE);
    end else begin
      if (grant && !returned_push) begin
        free_q <= free_q - 1'b1;
        above_q <= above_q - 1'b1;
      end else if (returned_push && !grant) begin
        free_q <= free_q + 1'b1;
        above_q <= above_q + 1'b1;
      end
      if (batch_begin) begin
        credit_q <= (above_q > 0) ? above_q : '0;
      end else if (grant && !replace) begin
        credit_q <= credit_q - 1'b1;
      end else if (replace && !grant) begin
        credit_q <= credit_q + 1'b1;
      end
    end
  end

  assign free_count = free_q;

  // log overflow, cleared at batch begin
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else if (batch_begin) begin
      overflow_q <= 1'b0;
    end else if ((replace && old_full) || (alloc && new_full)) begin
      overflow_q <= 1'b1;
    end
  end

  assign log_overflow = overflow_q;

  // logs of the open batch
  assign new_push = grant;
  assign old_push = replace && !old_full;

  bf_fifo #(
    .WIDTH(INDEX_W),
    .DEPTH(LOG_DEPTH)
  ) u_new_log (
    .clk(clk),
    .rst_n(rst_n),
    .push(new_push),
    .push_data(grant_index),
    .full(new_full),
    .pop(new_pop),
    .pop_data(new_index),
    .empty(new_empty),
    .count(new_count)
  );

  bf_fifo #(
    .WIDTH(INDEX_W),
    .DEPTH(LOG_DEPTH)
  ) u_old_log (
    .clk(clk),
    .rst_n(rst_n),
    .push(old_push),
    .push_data(INDEX_W'(replace_index)),
    .full(old_full),
    .pop(old_pop),
    .pop_data(old_index),
    .empty(old_empty),
    .count(old_count)
  );

  // retirement: one node a cycle from the chosen log back to the free list, the other log discarded
  assign new_pop = drain && !new_empty;
  assign old_pop = drain && !old_empty;
  // the node popped from a log is pushed to the free list one cycle later, to keep the two
  // FIFOs' control paths apart
  logic drain_push_q;
  logic [INDEX_W-1:0] drain_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_push_q <= 1'b0;
    end else begin
      drain_push_q <= drain_commit ? old_pop : new_pop;
    end
  end

  always_ff @(posedge clk) begin
    drain_index_q <= drain_commit ? old_index : new_index;
  end

  assign returned_push = drain_push_q;
  assign returned_push_index = drain_index_q;
  assign drained = new_count == '0 && old_count == '0 && !drain_push_q &&
                   (returned_count == '0 || !returned_empty);

  bf_fifo #(
    .WIDTH(INDEX_W),
    .DEPTH(NODES)
  ) u_returned (
    .clk(clk),
    .rst_n(rst_n),
    .push(returned_push),
    .push_data(returned_push_index),
    .full(returned_full),
    .pop(returned_pop),
    .pop_data(returned_index),
    .empty(returned_empty),
    .count(returned_count)
  );

  assign free_push = returned_push;
  assign free_index = PTR_W'(returned_push_index);

endmodule
