`timescale 1ns / 1ps

module tb_sort;
  import bf_pkg::*;

  localparam int CHUNK = 64;
  localparam int WATCHDOG = 200000;
  localparam int DRAIN_LIMIT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog");
      $finish;
    end
  end

  task automatic fail_check(input string what);
    errors++;
    $error("%0d: %s", cycle, what);
  endtask

  // dut
  logic clear;
  logic in_valid;
  route_op_t in_op;
  logic in_ready;
  logic flush;
  logic out_valid;
  route_op_t out_op;
  logic out_high;
  logic [5:0] out_route;
  logic out_last;
  logic out_ready;
  logic idle;

  bf_sort u_dut (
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

  // reference: chunks closed at 64 routes or a flush, each sorted by a plain insertion sort
  typedef struct packed {
    logic [VRF_W-1:0] vrf;
    logic family;
    logic [KEY_W-1:0] endpoint;
    logic [5:0] route;
    logic high;
  } order_key_t;

  typedef struct {
    route_op_t op;
    bit high;
    int route;
    bit last;
  } event_s;

  route_op_t pending[$];
  event_s expected[$];
  int chunks_closed = 0;
  int events_out = 0;

  function automatic order_key_t key_of(input event_s e);
    order_key_t k;
    k.vrf = e.op.vrf;
    k.family = e.op.family;
    k.endpoint = e.high ? e.op.high : e.op.low;
    k.route = 6'(e.route);
    k.high = e.high;
    return k;
  endfunction

  function automatic void model_close();
    event_s chunk[$];
    event_s e;
    int j;
    if (pending.size() == 0) return;
    foreach (pending[r]) begin
      for (int h = 0; h < 2; h++) begin
        e.op = pending[r];
        e.high = h[0];
        e.route = r;
        e.last = 1'b0;
        chunk.push_back(e);
      end
    end
    for (int i = 1; i < chunk.size(); i++) begin
      e = chunk[i];
      j = i - 1;
      while (j >= 0 && key_of(chunk[j]) > key_of(e)) begin
        chunk[j+1] = chunk[j];
        j--;
      end
      chunk[j+1] = e;
    end
    chunk[chunk.size()-1].last = 1'b1;
    foreach (chunk[i]) expected.push_back(chunk[i]);
    pending.delete();
    chunks_closed++;
  endfunction

  function automatic void model_accept(input route_op_t op, input bit with_flush);
    pending.push_back(op);
    if (pending.size() == CHUNK || with_flush) model_close();
  endfunction

  function automatic void model_reset();
    pending.delete();
    expected.delete();
  endfunction

  // output side
  int ready_mode = 0;
  int last_out_cycle = 0;
  int last_cycles[$];

  always @(posedge clk) begin
    case (ready_mode)
      0: out_ready <= 1'b1;
      1: out_ready <= $urandom % 2 == 0;
      2: out_ready <= $urandom % 8 == 0;
      default: out_ready <= ($urandom % 64) < 60;
    endcase
  end

  always @(posedge clk) begin
    if (rst_n && !clear && out_valid && out_ready) begin
      event_s want;
      events_out++;
      if (expected.size() == 0) begin
        fail_check($sformatf("event out when none is expected: route %0d high %0d", out_route, out_high));
      end else begin
        want = expected.pop_front();
        if (out_op != want.op || out_high != want.high || out_route != 6'(want.route) || out_last != want.last) begin
          fail_check($sformatf("event: got route %0d high %0d last %0d op %h, want route %0d high %0d last %0d op %h",
                               out_route, out_high, out_last, out_op, want.route, want.high, want.last, want.op));
        end
      end
      if (out_last) last_cycles.push_back(cycle);
      last_out_cycle = cycle;
    end
  end

  // input side
  // One process drives the inputs and takes the handshake at the clock edge. A task that set
  // valid low and then high again in one time step left it low in the Verilator build, and the
  // model took a route that the sorter never saw.
  typedef struct {
    route_op_t op;
    bit route;
    bit flush;
  } send_s;

  send_s send_queue[$];
  send_s sending;
  bit driving = 1'b0;
  int driven = 0;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      driving = 1'b0;
    end else if (driving && (!sending.route || in_ready)) begin
      if (sending.route) model_accept(sending.op, sending.flush);
      else model_close();
      driving = 1'b0;
    end

    if (!driving && send_queue.size() != 0) begin
      sending = send_queue.pop_front();
      driving = 1'b1;
      driven++;
    end
    in_valid <= driving && sending.route;
    in_op <= driving ? sending.op : in_op;
    flush <= driving && sending.flush;
  end

  task automatic send(input send_s item);
    int ticket;
    send_queue.push_back(item);
    ticket = driven + send_queue.size();
    wait (driven >= ticket);
  endtask

  task automatic put_route(input route_op_t op, input bit with_flush);
    send_s item;
    item.op = op;
    item.route = 1'b1;
    item.flush = with_flush;
    send(item);
  endtask

  task automatic put_flush();
    send_s item;
    item.op = '0;
    item.route = 1'b0;
    item.flush = 1'b1;
    send(item);
  endtask

  task automatic gap(input int most);
    if (most > 0) repeat ($urandom % (most + 1)) @(posedge clk);
  endtask

  task automatic wait_drained(input string name);
    int waited;
    waited = 0;
    while ((send_queue.size() != 0 || driving || expected.size() != 0 || !idle) && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (expected.size() != 0) fail_check($sformatf("%s: %0d events never came out", name, expected.size()));
    if (!idle) fail_check($sformatf("%s: sorter not idle after its last event", name));
  endtask

  // route generation
  route_op_t pool[8];

  function automatic route_op_t make_route(input logic [VRF_W-1:0] vrf, input bit family, input int length,
                                           input logic [63:0] address);
    route_op_t op;
    int width;
    width = family ? 64 : 32;
    op = '0;
    op.remove = 1'($urandom);
    op.vrf = vrf;
    op.family = family;
    for (int p = 0; p < 64; p++) begin
      if (p < width - length) address[p] = 1'b0;
    end
    if (!family) address[63:32] = '0;
    op.low = KEY_W'(address);
    op.high = op.low + (KEY_W'(1) << (width - length));
    op.result = route_t'($urandom);
    op.result.length = PLEN_W'(length);
    op.cover_result = route_t'($urandom);
    return op;
  endfunction

  function automatic route_op_t random_route(input int vrfs);
    bit family;
    int pick;
    route_op_t op;
    family = IPV6_EN ? 1'($urandom) : 1'b0;
    if ($urandom % 4 == 0) begin
      // the index is drawn first, because the Verilator build drew it again for every word of the copy
      pick = $urandom % 8;
      op = pool[pick];
      op.remove = 1'($urandom);
      op.result.index = NH_W'($urandom);
      return op;
    end
    return make_route(VRF_W'($urandom % vrfs), family, family ? $urandom % 65 : $urandom % 33,
                      {$urandom, $urandom});
  endfunction

  function automatic void fill_pool();
    for (int i = 0; i < 8; i++) begin
      bit family;
      family = IPV6_EN ? 1'(i % 2) : 1'b0;
      pool[i] = make_route(VRF_W'(i % 3), family, family ? 1 + $urandom % 64 : 1 + $urandom % 32,
                           {$urandom, $urandom});
    end
  endfunction

  // a reset or clear at a random moment while routes flow
  task automatic random_load(input int routes, input int vrfs, input int gap_most, input int flush_odds);
    for (int i = 0; i < routes; i++) begin
      put_route(random_route(vrfs), $urandom % flush_odds == 0);
      if ($urandom % flush_odds == 0) put_flush();
      gap(gap_most);
    end
  endtask

  task automatic interrupt(input string name, input bit use_reset);
    int events_before;
    fork
      random_load(300, 4, 2, 30);
      begin
        repeat (50 + $urandom % 900) @(posedge clk);
      end
    join_any
    disable fork;
    send_queue.delete();
    @(negedge clk);
    if (use_reset) begin
      rst_n = 1'b0;
      repeat (1 + $urandom % 3) @(negedge clk);
      rst_n = 1'b1;
    end else begin
      clear = 1'b1;
      repeat (1 + $urandom % 3) @(negedge clk);
      clear = 1'b0;
    end
    model_reset();
    if (!idle || out_valid) fail_check($sformatf("%s: sorter not empty after it", name));
    events_before = events_out;
    repeat (600) @(posedge clk);
    if (events_out != events_before) fail_check($sformatf("%s: events came out of an emptied sorter", name));
    $display("%0d: %s done", cycle, name);
  endtask

  task automatic run_random(input string name, input int routes, input int vrfs, input int gap_most,
                            input int flush_odds);
    random_load(routes, vrfs, gap_most, flush_odds);
    put_flush();
    wait_drained(name);
    $display("%0d: %s done", cycle, name);
  endtask

  initial begin
    route_op_t op;
    int start_cycle;
    int span;
    int worst;

    clear = 1'b0;
    in_valid = 1'b0;
    flush = 1'b0;
    in_op = '0;
    fill_pool();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // random chunks under each output pace
    for (int mode = 0; mode < 4; mode++) begin
      ready_mode = mode;
      run_random($sformatf("random, pace %0d", mode), 200, 4, 3, 20);
    end
    ready_mode = 3;
    run_random("random, many vrfs", 200, 1 << VRF_W, 1, 40);
    run_random("random, one vrf, no gaps", 256, 1, 0, 1000);

    // every key equal: arrival order decides
    op = make_route(12'd7, IPV6_EN ? 1'b1 : 1'b0, 24, {$urandom, $urandom});
    for (int i = 0; i < 2 * CHUNK + 5; i++) begin
      op.result.index = NH_W'(i);
      put_route(op, 1'b0);
    end
    put_flush();
    wait_drained("equal keys");
    $display("%0d: equal keys done", cycle);

    // single-route chunks, then one route per vrf so every group is one route
    for (int i = 0; i < 20; i++) begin
      put_route(random_route(4), 1'b1);
      gap(3);
    end
    for (int i = 0; i < CHUNK; i++) begin
      put_route(make_route(VRF_W'(4 * i + 1), IPV6_EN ? 1'(i % 2) : 1'b0, 8 + i % 20, {$urandom, $urandom}), 1'b0);
    end
    wait_drained("single-element groups");
    $display("%0d: single-element groups done", cycle);

    // endpoints at both ends of the key space
    put_route(make_route(12'd1, 1'b0, 0, 64'h0), 1'b0);
    put_route(make_route(12'd1, 1'b0, 32, 64'hffff_ffff), 1'b0);
    put_route(make_route(12'd1, 1'b0, 1, 64'h8000_0000), 1'b0);
    put_route(make_route(12'd1, 1'b0, 32, 64'h0), 1'b0);
    put_route(make_route(12'd1, 1'b0, 0, 64'h0), 1'b0);
    if (IPV6_EN) begin
      put_route(make_route(12'd1, 1'b1, 0, 64'h0), 1'b0);
      put_route(make_route(12'd1, 1'b1, 64, 64'hffff_ffff_ffff_ffff), 1'b0);
      put_route(make_route(12'd1, 1'b1, 1, 64'h8000_0000_0000_0000), 1'b0);
      put_route(make_route(12'd1, 1'b1, 64, 64'h0), 1'b0);
      put_route(make_route(12'd1, 1'b1, 33, 64'hffff_ffff_8000_0000), 1'b0);
      put_route(make_route(12'd1, 1'b1, 32, 64'hffff_ffff_0000_0000), 1'b0);
    end
    for (int i = 0; i < 10; i++) put_route(random_route(2), 1'b0);
    put_flush();
    wait_drained("extreme endpoints");
    $display("%0d: extreme endpoints done", cycle);

    // neighbouring vrfs whose keys share the upper field but not the lower one
    for (int i = 0; i < 3; i++) begin
      put_route(make_route(VRF_W'(5 + i), IPV6_EN ? 1'b1 : 1'b0, IPV6_EN ? 64 : 32,
                           IPV6_EN ? 64'(32'hc000_0000 >> i) : 64'(3 - i)), 1'b0);
    end
    put_route(make_route(12'd8, 1'b0, 32, 64'h0), 1'b1);
    wait_drained("shared upper field");
    $display("%0d: shared upper field done", cycle);

    // full chunks back to back at one route a cycle, then full and partial chunks mixed
    ready_mode = 0;
    last_cycles.delete();
    start_cycle = cycle;
    for (int i = 0; i < 10 * CHUNK; i++) put_route(random_route(8), 1'b0);
    wait_drained("full chunks back to back");
    worst = 0;
    for (int i = 3; i < last_cycles.size(); i++) begin
      span = last_cycles[i] - last_cycles[i-1];
      if (span > worst) worst = span;
    end
    $display("full chunks: %0d cycles for %0d routes, at most %0d cycles a chunk once full (%0.2f a route)",
             last_out_cycle - start_cycle, 10 * CHUNK, worst, real'(worst) / CHUNK);
    if (last_cycles.size() != 10) fail_check($sformatf("full chunks: %0d chunks came out", last_cycles.size()));
    if (real'(worst) / CHUNK > 6.1) fail_check("full chunks: more than 6.1 cycles a route");
    for (int c = 0; c < 12; c++) begin
      int size;
      size = (c % 3 == 0) ? CHUNK : 1 + $urandom % (CHUNK - 1);
      for (int i = 0; i < size; i++) put_route(random_route(4), i == size - 1 && size != CHUNK);
    end
    wait_drained("full and partial chunks");
    $display("%0d: full and partial chunks done", cycle);

    // reset and clear in the middle of a chunk
    for (int i = 0; i < 4; i++) begin
      ready_mode = i;
      interrupt($sformatf("reset %0d", i), 1'b1);
      run_random($sformatf("after reset %0d", i), 70, 4, 2, 25);
      interrupt($sformatf("clear %0d", i), 1'b0);
      run_random($sformatf("after clear %0d", i), 70, 4, 2, 25);
    end

    $display("%0d chunks, %0d events checked", chunks_closed, events_out);
    if (errors == 0) begin
      $display("RESULT: PASS tb_sort");
    end else begin
      $display("RESULT: FAIL tb_sort (%0d errors)", errors);
    end
    $finish;
  end

endmodule
