module bf_host_errors import bf_pkg::*; (
  input  logic clk,
  input  logic rst_n,
  input  logic [3:0] corrected,
  input  logic [3:0] uncorrectable,
  input  logic [3:0][27:0] addr,
  output mem_error_t host_csr_corrected,
  output mem_error_t host_csr_uncorrectable
);

  localparam int BANKS = 4;
  localparam int PENDING_W = 16;

  // Banks 0 and 1 are the ways of table A, 2 and 3 those of table B. Each bank counts its
  // events and keeps the newest address, and one report of each kind leaves per cycle.
  function automatic logic [BANKS-1:0] pick(input logic [BANKS-1:0] some, input logic [BANKS-1:0] turn);
    logic [BANKS-1:0] from;
    logic [BANKS-1:0] chosen;
    from = ((some & turn) != '0) ? (some & turn) : some;
    chosen = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (from[b]) begin
        chosen = '0;
        chosen[b] = 1'b1;
      end
    end
    return chosen;
  endfunction

  function automatic logic [BANKS-1:0] after(input logic [BANKS-1:0] sent);
    logic [BANKS-1:0] mask;
    mask = '0;
    for (int b = 0; b < BANKS - 1; b++) begin
      mask[b+1] = mask[b] | sent[b];
    end
    return (mask == '0) ? '1 : mask;
  endfunction

  for (genvar kind = 0; kind < 2; kind++) begin : g_kind
    logic [BANKS-1:0] event_in;
    logic [BANKS-1:0][PENDING_W-1:0] pending_q;
    logic [BANKS-1:0] some_q;
    logic [BANKS-1:0][27:0] addr_q;
    logic [BANKS-1:0] turn_q;
    logic [BANKS-1:0] send;
    mem_error_t report_q;

    assign event_in = (kind == 0) ? corrected : uncorrectable;
    assign send = pick(some_q, turn_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q <= '0;
        some_q <= '0;
        turn_q <= '1;
        report_q <= '0;
      end else begin
        for (int b = 0; b < BANKS; b++) begin
          if (event_in[b] && !send[b] && pending_q[b] != '1) begin
            pending_q[b] <= pending_q[b] + 1'b1;
            some_q[b] <= 1'b1;
          end else if (send[b] && !event_in[b]) begin
            pending_q[b] <= pending_q[b] - 1'b1;
            some_q[b] <= pending_q[b] != PENDING_W'(1);
          end
        end
        if (send != '0) begin
          turn_q <= after(send);
        end
        report_q <= '0;
        for (int b = 0; b < BANKS; b++) begin
          if (send[b]) begin
            report_q <= '{valid: 1'b1, table_id: (b < 2) ? TABLE_HOST_A : TABLE_HOST_B, addr: addr_q[b]};
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int b = 0; b < BANKS; b++) begin
        if (event_in[b]) begin
          addr_q[b] <= addr[b];
        end
      end
    end

    if (kind == 0) begin : g_corrected
      assign host_csr_corrected = report_q;
    end else begin : g_uncorrectable
      assign host_csr_uncorrectable = report_q;
    end
  end

endmodule
