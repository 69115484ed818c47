module bf_host_hash #(
  parameter int KEY_W = 141,
  parameter logic [KEY_W-1:0] KEY_MASK = '1,
  parameter int BUCKETS = 5120,
  parameter logic [63:0] SEED = 64'h0,
  parameter int COPIES = 1,
  localparam int BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1
) (
  input  logic clk,
  input  logic enable_hash,
  input  logic enable_bucket,
  input  logic [KEY_W-1:0] key,
  output logic [COPIES-1:0][1:0][BUCKET_W-1:0] bucket
);

  localparam int HASH_W = bf_pkg::HOST_HASH_W;
  localparam int PRODUCT_W = HASH_W + BUCKET_W;

  function automatic logic [KEY_W-1:0] matrix_row(input int way, input int index);
    return KEY_W'(bf_pkg::host_matrix_row(SEED, way, index)) & KEY_MASK;
  endfunction

  logic [1:0][HASH_W-1:0] hash_q;
  logic [1:0][HASH_W-1:0] hash_c;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      for (int j = 0; j < HASH_W; j++) begin
        hash_c[w][j] = ^(key & matrix_row(w, j));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable_hash) begin
      hash_q <= hash_c;
    end
  end

  // multiply-shift onto the bucket count
  logic [1:0][PRODUCT_W-1:0] product;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      product[w] = PRODUCT_W'(hash_q[w]) * PRODUCT_W'(BUCKETS);
    end
  end

  // a copy of the bucket for every group of macros that reads it, kept apart in synthesis
  (* keep *) logic [COPIES-1:0][1:0][BUCKET_W-1:0] bucket_q;

  always_ff @(posedge clk) begin
    if (enable_bucket) begin
      for (int c = 0; c < COPIES; c++) begin
        for (int w = 0; w < 2; w++) begin
          bucket_q[c][w] <= product[w][PRODUCT_W-1:HASH_W];
        end
      end
    end
  end

  assign bucket = bucket_q;

endmodule
