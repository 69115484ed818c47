module bf_host_errors import bf_pkg::*; (
  input  logic clk,
  input  logic rst_n,
  input  logic [3:0] corrected,
  input  logic [3:0] uncorrectable,
  input  logic [3:0][27:0] addr,
  output mem_error_t host_csr_corrected,
  output logic [HOST_EVENTS_W-1:0] host_csr_corrected_count,
  output mem_error_t host_csr_uncorrectable,
  output logic [HOST_EVENTS_W-1:0] host_csr_uncorrectable_count
);

  // Banks 0 and 1 are the ways of table A, 2 and 3 those of table B. Every row read with an
  // error is counted in the cycle after its decode, and the report names the highest bank.
  function automatic logic [HOST_EVENTS_W-1:0] count_ones(input logic [3:0] bits);
    logic [HOST_EVENTS_W-1:0] count;
    count = '0;
    for (int b = 0; b < 4; b++) begin
      count += HOST_EVENTS_W'(bits[b]);
    end
    return count;
  endfunction

  function automatic mem_error_t highest(input logic [3:0] bits, input logic [3:0][27:0] where);
    mem_error_t report;
    report = '0;
    for (int b = 0; b < 4; b++) begin
      if (bits[b]) begin
        report = '{valid: 1'b1, table_id: (b < 2) ? TABLE_HOST_A : TABLE_HOST_B, addr: where[b]};
      end
    end
    return report;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_csr_corrected <= '0;
      host_csr_corrected_count <= '0;
      host_csr_uncorrectable <= '0;
      host_csr_uncorrectable_count <= '0;
    end else begin
      host_csr_corrected <= highest(corrected, addr);
      host_csr_corrected_count <= count_ones(corrected);
      host_csr_uncorrectable <= highest(uncorrectable, addr);
      host_csr_uncorrectable_count <= count_ones(uncorrectable);
    end
  end

endmodule
