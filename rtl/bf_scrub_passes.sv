module bf_scrub_passes #(
  parameter int ROW_SCRUBBERS = 3
) (
  input  logic clk,
  input  logic rst_n,
  input  logic [31:0] mem_passes_count,
  input  logic [ROW_SCRUBBERS-1:0] rows_passes_begin,
  output logic [31:0] passes_csr_count
);

  typedef enum logic [1:0] {
    WAIT_BEGIN,
    IN_PASS,
    PASS_DONE
  } lap_e;

  logic [31:0] mem_count_q;
  logic node_pass_end;
  logic all_done;
  lap_e [ROW_SCRUBBERS-1:0] lap_q;

  // A row scrubber counts only for a pass that begins after the last rise, so that two rises
  // after an error always hold a whole pass of every scrubber. Node passes are contiguous and
  // the count rises only at the end of one, which gives the same for the node banks.
  assign node_pass_end = mem_passes_count != mem_count_q;

  always_comb begin
    all_done = 1'b1;
    for (int s = 0; s < ROW_SCRUBBERS; s++) begin
      if (lap_q[s] != PASS_DONE) begin
        all_done = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_count_q <= '0;
      passes_csr_count <= '0;
      lap_q <= {ROW_SCRUBBERS{WAIT_BEGIN}};
    end else begin
      mem_count_q <= mem_passes_count;
      if (node_pass_end && all_done) begin
        passes_csr_count <= passes_csr_count + 1'b1;
      end

      for (int s = 0; s < ROW_SCRUBBERS; s++) begin
        if (node_pass_end && all_done) begin
          lap_q[s] <= rows_passes_begin[s] ? IN_PASS : WAIT_BEGIN;
        end else if (rows_passes_begin[s]) begin
          lap_q[s] <= (lap_q[s] == WAIT_BEGIN) ? IN_PASS : PASS_DONE;
        end
      end
    end
  end

endmodule
