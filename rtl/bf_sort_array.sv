module bf_sort_array #(
  parameter int CELLS = 128,
  parameter int CMP_W = 40
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic advance,
  input  logic shift_right,

  // entering token, at cell 0 when shifting right and at the last cell otherwise
  input  logic enter_valid,
  input  logic [CMP_W-1:0] enter_key,
  input  logic enter_first,

  // leaving token, from the opposite end
  output logic exit_valid,
  output logic [CMP_W-1:0] exit_key,
  output logic exit_split
);

  localparam int PAIRS = CELLS / 2;

  logic [CELLS-1:0] valid_q;
  logic [CELLS-1:0][CMP_W-1:0] key_q;
  // split_q[j] separates cell j - 1 from cell j; it moves with the shift and stays in place on a swap
  logic [CELLS-1:1] split_q;

  logic [CELLS-1:0] valid_s;
  logic [CELLS-1:0][CMP_W-1:0] key_s;
  logic [CELLS-1:1] split_s;
  logic [PAIRS-1:0] swap;
  logic [CELLS-1:0][CMP_W-1:0] key_d;

  // shift by one cell
  always_comb begin
    if (shift_right) begin
      valid_s = {valid_q[CELLS-2:0], enter_valid};
      key_s = {key_q[CELLS-2:0], enter_key};
      split_s = {split_q[CELLS-2:1], enter_first};
    end else begin
      valid_s = {enter_valid, valid_q[CELLS-1:1]};
      key_s = {enter_key, key_q[CELLS-1:1]};
      split_s = {enter_first, split_q[CELLS-1:2]};
    end
  end

  // compare and swap in fixed pairs, smaller key to the left
  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    assign swap[p] = !split_s[2*p+1] && key_s[2*p] > key_s[2*p+1];
    assign key_d[2*p] = swap[p] ? key_s[2*p+1] : key_s[2*p];
    assign key_d[2*p+1] = swap[p] ? key_s[2*p] : key_s[2*p+1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      split_q <= '1;
    end else if (clear) begin
      valid_q <= '0;
      split_q <= '1;
    end else if (advance) begin
      valid_q <= valid_s;
      split_q <= split_s;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      key_q <= key_d;
    end
  end

  assign exit_valid = shift_right ? valid_q[CELLS-1] : valid_q[0];
  assign exit_key = shift_right ? key_q[CELLS-1] : key_q[0];
  assign exit_split = shift_right ? split_q[CELLS-1] : split_q[1];

endmodule
