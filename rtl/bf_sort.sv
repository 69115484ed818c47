module bf_sort import bf_pkg::*; #(
  parameter int CHUNK_ROUTES = 64
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,

  // route changes in arrival order
  input  logic in_valid,
  input  route_op_t in_op,
  output logic in_ready,
  input  logic flush,

  // endpoint events in sorted order
  output logic out_valid,
  output route_op_t out_op,
  output logic out_high,
  output logic [5:0] out_route,
  output logic out_last,
  input  logic out_ready,

  output logic idle
);

  localparam int CELLS = 2 * CHUNK_ROUTES;
  localparam int ROUTE_IDX_W = 6;
  localparam int EVENT_W = ROUTE_IDX_W + 1;
  localparam int FIELD_W = 33;
  localparam int CMP_W = FIELD_W + EVENT_W;
  localparam int STEP_W = 8;
  localparam int BANKS = 2;
  localparam logic [1:0] PASSES = IPV6_EN ? 2'd3 : 2'd2;

  // inverted keys keep the last pass ascending
  localparam bit EVEN_PASSES = !IPV6_EN;

  typedef enum logic [1:0] {
    B_FREE,
    B_COLLECT,
    B_READY,
    B_BUSY
  } bank_state_e;

  typedef struct packed {
    logic sort;
    logic bank;
    logic [1:0] pass;
    logic [STEP_W-1:0] events;
    logic [STEP_W-1:0] length;
    logic invert;
  } window_t;

  // the compare field of one pass
  function automatic logic [FIELD_W-1:0] pass_field(input logic [VRF_W-1:0] vrf, input logic family,
                                                    input logic [KEY_W-1:0] key, input logic [1:0] pass);
    case (pass)
      2'd1: return FIELD_W'({vrf, family});
      2'd2: return family ? key[KEY_W-1:LOW_W] : key[KEY4_W-1:0];
      default: return family ? {1'b0, key[LOW_W-1:0]} : '0;
    endcase
  endfunction

  // banks
  bank_state_e [BANKS-1:0] bank_state_q;
  logic [BANKS-1:0][ROUTE_IDX_W:0] bank_routes_q;
  logic [BANKS-1:0][STEP_W-1:0] bank_sorted_q;
  logic [BANKS-1:0][CELLS-1:0][EVENT_W-1:0] order_q;
  logic collect_bank_q;
  logic sort_bank_q;
  logic read_bank_q;

  logic [BANKS-1:0] ram_enable;
  logic [BANKS-1:0] ram_write;
  logic [BANKS-1:0][ROUTE_IDX_W-1:0] ram_addr;
  route_op_t [BANKS-1:0] ram_rdata;

  // windows
  logic running_q;
  logic shift_right_q;
  logic [STEP_W-1:0] step_q;
  window_t cur_q;
  // the draining window's length is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  window_t prv_q;
  /* verilator lint_on UNUSEDSIGNAL */
  window_t next_window;
  logic next_valid;
  logic window_end;
  logic start;
  logic take;

  // entry fetch, one step ahead of the array
  window_t entry_window;
  logic [STEP_W-1:0] entry_step;
  logic entry_issue;
  logic entry_real;
  logic [STEP_W-1:0] entry_lead;
  logic [STEP_W-1:0] entry_rank;
  logic [EVENT_W-1:0] entry_event;
  logic entry_first;
  logic fetch_real_q;
  logic fetch_bank_q;
  logic [1:0] fetch_pass_q;
  logic [EVENT_W-1:0] fetch_event_q;
  logic fetch_first_q;
  logic fetch_invert_q;
  /* verilator lint_off UNUSEDSIGNAL */
  route_op_t fetch_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KEY_W-1:0] fetch_key;

  // array ports
  logic enter_valid;
  logic [CMP_W-1:0] enter_key;
  logic enter_first;
  logic exit_valid;
  logic [CMP_W-1:0] exit_key;
  logic exit_split;
  logic [EVENT_W-1:0] exit_event;
  logic exit_real;
  logic drain_split_q;
  logic [FIELD_W-1:0] drain_field_q;

  // reader
  logic [STEP_W-1:0] read_pos_q;
  logic read_issue;
  logic [EVENT_W-1:0] read_event;
  logic out_valid_q;
  logic out_bank_q;
  logic out_high_q;
  logic [ROUTE_IDX_W-1:0] out_route_q;
  logic out_last_q;
  logic out_done;

  // collection
  logic accept;
  logic close;
  logic [ROUTE_IDX_W:0] collect_routes;

  assign collect_routes = bank_routes_q[collect_bank_q];
  assign in_ready = !clear && (bank_state_q[collect_bank_q] == B_FREE || bank_state_q[collect_bank_q] == B_COLLECT);
  assign accept = in_valid && in_ready;
  assign close = (accept && collect_routes == (ROUTE_IDX_W + 1)'(CHUNK_ROUTES - 1)) ||
                 (flush && !clear && (accept || bank_state_q[collect_bank_q] == B_COLLECT));

  // next window
  // Each pass enters from the side opposite to the one before, so group order and direction
  // both turn over every pass. A chunk whose first pass enters from the right, or that runs an
  // even number of passes, has its keys inverted so that the last pass drains in ascending order.
  always_comb begin
    next_window = '0;
    next_valid = 1'b1;
    if (running_q && cur_q.sort && cur_q.pass != PASSES) begin
      next_window = cur_q;
      next_window.pass = cur_q.pass + 2'd1;
      next_window.length = cur_q.events + STEP_W'(1);
    end else if (bank_state_q[sort_bank_q] == B_READY) begin
      next_window.sort = 1'b1;
      next_window.bank = sort_bank_q;
      next_window.pass = 2'd1;
      next_window.events = {bank_routes_q[sort_bank_q], 1'b0};
      next_window.length = next_window.events;
      if (running_q && cur_q.events > next_window.events) begin
        next_window.length = cur_q.events;
      end
      next_window.invert = shift_right_q ^ EVEN_PASSES;
    end else if (running_q && cur_q.sort) begin
      next_window.length = cur_q.events;
    end else begin
      next_valid = 1'b0;
    end
  end

  assign window_end = running_q && step_q == cur_q.length - STEP_W'(1);
  assign start = !running_q && !clear && bank_state_q[sort_bank_q] == B_READY;
  assign take = (window_end && next_valid) || start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      shift_right_q <= 1'b0;
      step_q <= '0;
      cur_q <= '0;
      prv_q <= '0;
    end else if (clear) begin
      running_q <= 1'b0;
      step_q <= '0;
      cur_q <= '0;
      prv_q <= '0;
    end else if (take) begin
      running_q <= 1'b1;
      shift_right_q <= !shift_right_q;
      step_q <= '0;
      cur_q <= next_window;
      prv_q <= start ? '0 : cur_q;
    end else if (window_end) begin
      running_q <= 1'b0;
      prv_q <= '0;
    end else if (running_q) begin
      step_q <= step_q + STEP_W'(1);
    end
  end

  // position entering at the next step
  always_comb begin
    entry_issue = 1'b0;
    entry_window = cur_q;
    entry_step = step_q + STEP_W'(1);
    if (take) begin
      entry_issue = 1'b1;
      entry_window = next_window;
      entry_step = '0;
    end else if (running_q && !window_end) begin
      entry_issue = 1'b1;
    end
  end

  assign entry_lead = entry_window.length - entry_window.events;
  assign entry_rank = entry_step - entry_lead;
  assign entry_real = entry_issue && entry_window.sort && entry_step >= entry_lead;
  assign exit_event = exit_key[EVENT_W-1:0] ^ {EVENT_W{prv_q.invert}};

  // a first pass takes the chunk in arrival order, a later one the event leaving now
  always_comb begin
    if (entry_window.pass == 2'd1) begin
      entry_event = entry_rank[EVENT_W-1:0];
      entry_first = entry_rank == '0;
    end else begin
      entry_event = exit_event;
      entry_first = entry_rank == '0 || drain_split_q || exit_key[CMP_W-1:EVENT_W] != drain_field_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_real_q <= 1'b0;
    end else begin
      fetch_real_q <= entry_real && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_issue) begin
      fetch_bank_q <= entry_window.bank;
      fetch_pass_q <= entry_window.pass;
      fetch_event_q <= entry_event;
      fetch_first_q <= entry_first;
      fetch_invert_q <= entry_window.invert;
    end
  end

  // entering token
  assign enter_valid = fetch_real_q;
  assign fetch_op = ram_rdata[fetch_bank_q];
  assign fetch_key = fetch_event_q[0] ? fetch_op.high : fetch_op.low;
  assign enter_key = {pass_field(fetch_op.vrf, fetch_op.family, fetch_key, fetch_pass_q), fetch_event_q} ^
                     {CMP_W{fetch_invert_q}};
  assign enter_first = !fetch_real_q || fetch_first_q;

  bf_sort_array #(
    .CELLS(CELLS),
    .CMP_W(CMP_W)
  ) u_array (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .advance(running_q),
    .shift_right(shift_right_q),
    .enter_valid(enter_valid),
    .enter_key(enter_key),
    .enter_first(enter_first),
    .exit_valid(exit_valid),
    .exit_key(exit_key),
    .exit_split(exit_split)
  );

  // leaving side
  assign exit_real = running_q && prv_q.sort && step_q < prv_q.events;

  always_ff @(posedge clk) begin
    if (running_q) begin
      drain_split_q <= exit_split;
      drain_field_q <= exit_key[CMP_W-1:EVENT_W];
    end
  end

  // the last pass leaves its order per bank for the reader
  always_ff @(posedge clk) begin
    if (exit_real && prv_q.pass == PASSES) begin
      order_q[prv_q.bank][step_q[EVENT_W-1:0]] <= exit_event;
    end
  end

  // reader
  assign read_event = order_q[read_bank_q][read_pos_q[EVENT_W-1:0]];
  assign read_issue = !clear && read_pos_q < bank_sorted_q[read_bank_q] && (!out_valid_q || out_ready);
  assign out_done = out_valid_q && out_ready && out_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pos_q <= '0;
      read_bank_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (clear) begin
      read_pos_q <= '0;
      read_bank_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (read_issue) begin
      out_valid_q <= 1'b1;
      if (read_pos_q == {bank_routes_q[read_bank_q], 1'b0} - STEP_W'(1)) begin
        read_pos_q <= '0;
        read_bank_q <= !read_bank_q;
      end else begin
        read_pos_q <= read_pos_q + STEP_W'(1);
      end
    end else if (out_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      out_bank_q <= read_bank_q;
      out_high_q <= read_event[0];
      out_route_q <= read_event[EVENT_W-1:1];
      out_last_q <= read_pos_q == {bank_routes_q[read_bank_q], 1'b0} - STEP_W'(1);
    end
  end

  assign out_valid = out_valid_q;
  assign out_op = ram_rdata[out_bank_q];
  assign out_high = out_high_q;
  assign out_route = out_route_q;
  assign out_last = out_last_q;

  // bank states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_state_q <= {BANKS{B_FREE}};
      bank_routes_q <= '0;
      bank_sorted_q <= '0;
      collect_bank_q <= 1'b0;
      sort_bank_q <= 1'b0;
    end else if (clear) begin
      bank_state_q <= {BANKS{B_FREE}};
      bank_routes_q <= '0;
      bank_sorted_q <= '0;
      collect_bank_q <= 1'b0;
      sort_bank_q <= 1'b0;
    end else begin
      if (accept) begin
        bank_routes_q[collect_bank_q] <= collect_routes + (ROUTE_IDX_W + 1)'(1);
        bank_state_q[collect_bank_q] <= B_COLLECT;
      end
      if (close) begin
        bank_state_q[collect_bank_q] <= B_READY;
        collect_bank_q <= !collect_bank_q;
      end

      if (take && next_window.sort && next_window.pass == 2'd1) begin
        bank_state_q[sort_bank_q] <= B_BUSY;
        sort_bank_q <= !sort_bank_q;
      end

      if (exit_real && prv_q.pass == PASSES) begin
        bank_sorted_q[prv_q.bank] <= step_q + STEP_W'(1);
      end

      if (out_done) begin
        bank_state_q[out_bank_q] <= B_FREE;
        bank_routes_q[out_bank_q] <= '0;
        bank_sorted_q[out_bank_q] <= '0;
      end
    end
  end

  // record banks, one access each a cycle: the collector, the array's fetch or the reader
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic collect_write;
    logic fetch_read;
    logic reader_read;

    assign collect_write = accept && collect_bank_q == 1'(b);
    assign fetch_read = entry_real && !clear && entry_window.bank == 1'(b);
    assign reader_read = read_issue && read_bank_q == 1'(b);
    assign ram_enable[b] = collect_write || fetch_read || reader_read;
    assign ram_write[b] = collect_write;

    always_comb begin
      if (collect_write) begin
        ram_addr[b] = collect_routes[ROUTE_IDX_W-1:0];
      end else if (fetch_read) begin
        ram_addr[b] = entry_event[EVENT_W-1:1];
      end else begin
        ram_addr[b] = read_event[EVENT_W-1:1];
      end
    end

    bf_ram_sp #(
      .WIDTH($bits(route_op_t)),
      .DEPTH(CHUNK_ROUTES)
    ) u_ram (
      .clk(clk),
      .enable(ram_enable[b]),
      .write(ram_write[b]),
      .addr(ram_addr[b][$clog2(CHUNK_ROUTES)-1:0]),
      .wdata(in_op),
      .rdata(ram_rdata[b])
    );
  end

  assign idle = bank_state_q[0] == B_FREE && bank_state_q[1] == B_FREE;

endmodule
