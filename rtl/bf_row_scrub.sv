module bf_row_scrub #(
  parameter int BANKS = 2,
  parameter int BUCKETS = 28,
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1,
  localparam int BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1
) (
  input  logic clk,
  input  logic rst_n,
  input  logic enable,

  // the banks' slot cycle, and the banks the builder takes in it
  input  logic slot,
  input  logic [BANKS-1:0] bank_busy,

  // builder row writes, any cycle
  input  logic [BANKS-1:0] build_write,
  input  logic [BANKS-1:0][BUCKET_W-1:0] build_write_bucket,

  // decoded row of the last scrub read
  input  logic return_valid,
  input  logic return_corrected,

  // bank port
  output logic scrub_read,
  output logic scrub_write,
  output logic [BANK_W-1:0] scrub_bank,
  output logic [BUCKET_W-1:0] scrub_bucket,
  output logic scrub_pass_begin
);

  logic [BANK_W-1:0] bank_q;
  logic [BUCKET_W-1:0] bucket_q;
  logic waiting_q;
  logic stale_q;
  logic pending_q;
  logic [BANK_W-1:0] pending_bank_q;
  logic [BUCKET_W-1:0] pending_bucket_q;
  logic last_row;
  logic overwritten;
  logic scrub_capture;

  assign scrub_write = enable && slot && pending_q && !bank_busy[pending_bank_q];
  assign scrub_read = enable && slot && !pending_q && !waiting_q && !bank_busy[bank_q];
  assign scrub_bank = scrub_write ? pending_bank_q : bank_q;
  assign scrub_bucket = scrub_write ? pending_bucket_q : bucket_q;
  assign last_row = bank_q == BANK_W'(BANKS - 1) && bucket_q == BUCKET_W'(BUCKETS - 1);

  // A pass is marked when the first row is read again rather than when the last row is read,
  // so that the last row's write-back has landed by the mark.
  assign scrub_pass_begin = scrub_read && bank_q == '0 && bucket_q == '0;

  // a builder write to the row in flight or waiting makes the held copy stale
  assign overwritten = build_write[pending_bank_q] && build_write_bucket[pending_bank_q] == pending_bucket_q;
  assign scrub_capture = return_valid && return_corrected && !overwritten && !stale_q;

  // walk position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= '0;
      bucket_q <= '0;
    end else if (scrub_read) begin
      if (bucket_q == BUCKET_W'(BUCKETS - 1)) begin
        bucket_q <= '0;
        bank_q <= last_row ? '0 : bank_q + 1'b1;
      end else begin
        bucket_q <= bucket_q + 1'b1;
      end
    end
  end

  // read in flight, then a write-back of a corrected row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      stale_q <= 1'b0;
      pending_q <= 1'b0;
      pending_bank_q <= '0;
      pending_bucket_q <= '0;
    end else begin
      if (scrub_read) begin
        waiting_q <= 1'b1;
        pending_bank_q <= bank_q;
        pending_bucket_q <= bucket_q;
      end else if (return_valid) begin
        waiting_q <= 1'b0;
      end

      if (scrub_read) begin
        stale_q <= 1'b0;
      end else if (waiting_q && overwritten) begin
        stale_q <= 1'b1;
      end

      if (scrub_capture) begin
        pending_q <= 1'b1;
      end else if (scrub_write || overwritten) begin
        pending_q <= 1'b0;
      end
    end
  end

endmodule
