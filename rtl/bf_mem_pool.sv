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
  // the batch's allocations as the log gives them up, after a commit or an abort
  output logic             retired_alloc,
  output logic [PTR_W-1:0] retired_alloc_index,
  // status and free events
  output logic [PTR_W:0]   free_count,
  output logic             free_push,
  output logic [PTR_W-1:0] free_index,
  // high-water mark of fresh indices
  output logic [PTR_W:0]   fresh_mark
);

  localparam int NODES = level_nodes(LEVEL);
  localparam int INDEX_W = (NODES > 1) ? $clog2(NODES) : 1;
  localparam int RESERVE = level_reserve(LEVEL);
  localparam int LOG_DEPTH = (NODES < LOG_LIMIT) ? NODES : LOG_LIMIT;
  localparam int FREE_W = PTR_W + 1;
  localparam int CREDIT_W = PTR_W + 2;
  localparam int LOG_COUNT_W = $clog2(LOG_DEPTH) + 1;
  localparam int FREE_COUNT_W = $clog2(NODES) + 1;

  logic [INDEX_W-1:0] fresh_q;
  logic fresh_left_q;
  logic [INDEX_W-1:0] begin_fresh_q;
  logic begin_left_q;
  logic rollback;
  logic [FREE_W-1:0] begin_mark;
  logic drain_push_q;
  logic drain_fresh_q;
  logic [INDEX_W-1:0] drain_index_q;
  logic head_valid_q;
  logic [INDEX_W-1:0] head_q;
  logic [FREE_W-1:0] free_q;
  logic signed [CREDIT_W-1:0] above_q;
  logic signed [CREDIT_W-1:0] credit_q;
  logic ok_q;
  logic overflow_q;

  logic grant;
  logic take_fresh;
  logic take_head;
  logic [INDEX_W-1:0] grant_index;
  logic free_up;
  logic free_down;
  logic credit_up;
  logic credit_down;
  logic head_fill;

  logic free_some_d;
  logic credit_some_d;
  logic log_room_d;
  logic fresh_left_d;
  logic head_valid_d;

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

  // allocation
  // ok_q is the answer a request would get in this cycle. It is worked out a cycle ahead from
  // compares on the counters, so the request only selects between registers. Fresh indices come
  // first. A returned node is taken from the head register, which the returned list refills.
  assign grant = alloc && ok_q;
  assign take_fresh = grant && fresh_left_q;
  assign take_head = grant && !fresh_left_q;
  assign grant_index = fresh_left_q ? fresh_q : head_q;
  assign head_fill = !returned_empty && (!head_valid_q || take_head);
  assign returned_pop = head_fill;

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

  // index sources
  // Fresh indices are handed out in order from the high-water mark. An abort puts the mark back
  // where the batch found it, so nodes that the batch took fresh and may never have written
  // are again above the mark, out of the scrubber's reach.
  assign rollback = drain && !drain_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
      fresh_left_q <= 1'b1;
      begin_fresh_q <= '0;
      begin_left_q <= 1'b1;
      head_valid_q <= 1'b0;
    end else begin
      if (rollback) begin
        fresh_q <= begin_fresh_q;
      end else if (take_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
      fresh_left_q <= fresh_left_d;
      if (batch_begin) begin
        begin_fresh_q <= fresh_q;
        begin_left_q <= fresh_left_q;
      end
      head_valid_q <= head_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (head_fill) begin
      head_q <= returned_index;
    end
  end

  assign fresh_left_d = rollback ? begin_left_q :
                        take_fresh ? fresh_q != INDEX_W'(NODES - 1) : fresh_left_q;

  assign fresh_mark = fresh_left_q ? (PTR_W + 1)'(fresh_q) : (PTR_W + 1)'(NODES);
  assign head_valid_d = head_fill || (head_valid_q && !take_head);

  // free count, its margin over the reserve, and the batch's credit
  // The credit is the batch's replaced nodes plus the margin at batch begin minus its
  // allocations, kept as a counter so that no cycle needs more than an increment.
  assign free_down = grant && !drain_push_q;
  assign free_up = drain_push_q && !grant;
  assign credit_down = !batch_begin && grant && !replace;
  assign credit_up = !batch_begin && replace && !grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= FREE_W'(NODES);
      above_q <= CREDIT_W'(NODES - RESERVE);
      credit_q <= CREDIT_W'(NODES - RESERVE);
    end else begin
      if (free_down) begin
        free_q <= free_q - 1'b1;
        above_q <= above_q - 1'b1;
      end else if (free_up) begin
        free_q <= free_q + 1'b1;
        above_q <= above_q + 1'b1;
      end
      if (batch_begin) begin
        credit_q <= (above_q > 0) ? above_q : '0;
      end else if (credit_down) begin
        credit_q <= credit_q - 1'b1;
      end else if (credit_up) begin
        credit_q <= credit_q + 1'b1;
      end
    end
  end

  assign free_count = free_q;

  // next answer
  // Each flag is the compare of a counter with the value it must pass, chosen by the step the
  // counter takes in this cycle.
  assign free_some_d = free_down ? free_q > FREE_W'(1) : free_up || free_q != '0;
  assign credit_some_d = batch_begin ? above_q > 0 :
                         credit_down ? credit_q > 1 :
                         credit_up ? credit_q >= 0 : credit_q > 0;
  assign log_room_d = new_push && !new_pop ? new_count < LOG_COUNT_W'(LOG_DEPTH - 1) :
                      new_pop && !new_push ? 1'b1 : !new_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_q <= 1'b1;
    end else begin
      ok_q <= free_some_d && credit_some_d && log_room_d && (fresh_left_d || head_valid_d);
    end
  end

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

  // The node popped from a log is freed one cycle later, to keep the two FIFOs' control paths
  // apart. A node the aborted batch took fresh is freed by the rollback of the mark and skips
  // the returned list.
  assign begin_mark = begin_left_q ? FREE_W'(begin_fresh_q) : FREE_W'(NODES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_push_q <= 1'b0;
      drain_fresh_q <= 1'b0;
    end else begin
      drain_push_q <= drain_commit ? old_pop : new_pop;
      drain_fresh_q <= !drain_commit && FREE_W'(new_index) >= begin_mark;
    end
  end

  always_ff @(posedge clk) begin
    drain_index_q <= drain_commit ? old_index : new_index;
  end

  logic retired_q;
  logic [INDEX_W-1:0] retired_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= 1'b0;
    end else begin
      retired_q <= new_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (new_pop) retired_index_q <= new_index;
  end

  assign retired_alloc = retired_q;
  assign retired_alloc_index = PTR_W'(retired_index_q);

  assign returned_push = drain_push_q && !drain_fresh_q;
  assign returned_push_index = drain_index_q;

  // Retirement ends once every freed node can be granted: the returned list is empty or its
  // head register is loaded, and the answer flag has seen the last free.
  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= !drain_push_q && !head_fill;
    end
  end

  assign drained = new_count == '0 && old_count == '0 && !drain_push_q && settled_q &&
                   (returned_count == '0 || head_valid_q);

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

  assign free_push = drain_push_q;
  assign free_index = PTR_W'(drain_index_q);

endmodule
