module bf_sort_array_formal #(
  parameter int CELLS = 8,
  parameter int CMP_W = 4
) (
  input logic             clk,
  input logic             rst_n,
  input logic             clear,
  input logic             advance,
  input logic             shift_right,
  input logic             enter_valid,
  input logic [CMP_W-1:0] enter_key,
  input logic             enter_first
);

  localparam int PAIRS = CELLS / 2;

  logic exit_valid;
  logic [CMP_W-1:0] exit_key;
  logic exit_split;

  bf_sort_array #(
    .CELLS(CELLS),
    .CMP_W(CMP_W)
  ) u_array (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .advance(advance),
    .shift_right(shift_right),
    .enter_valid(enter_valid),
    .enter_key(enter_key),
    .enter_first(enter_first),
    .exit_valid(exit_valid),
    .exit_key(exit_key),
    .exit_split(exit_split)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // A token joins the group of its neighbour only when that neighbour holds a token.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (enter_first || (enter_valid && (shift_right ? u_array.valid_q[0] : u_array.valid_q[CELLS-1])));
  end

  // the shift and the boundary inside each pair, as the last cycle saw them
  logic [CELLS-1:0][CMP_W-1:0] shifted;
  logic [PAIRS-1:0] pair_split;
  logic [CELLS-1:0][CMP_W-1:0] shifted_q;
  logic [PAIRS-1:0] pair_split_q;
  logic moved_q;

  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      if (shift_right) begin
        shifted[i] = (i == 0) ? enter_key : u_array.key_q[i-1];
      end else begin
        shifted[i] = (i == CELLS - 1) ? enter_key : u_array.key_q[i+1];
      end
    end
    for (int p = 0; p < PAIRS; p++) begin
      if (shift_right) begin
        pair_split[p] = (p == 0) ? enter_first : u_array.split_q[2*p];
      end else begin
        pair_split[p] = (p == PAIRS - 1) ? enter_first : u_array.split_q[2*p+2];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_q <= 1'b0;
    end else begin
      moved_q <= advance && !clear;
    end
  end

  always_ff @(posedge clk) begin
    shifted_q <= shifted;
    pair_split_q <= pair_split;
  end

  // properties
  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    always_comb begin
      if (rst_n && started_q && moved_q && pair_split_q[p]) begin
        p_no_swap_across: assert (u_array.key_q[2*p] == shifted_q[2*p] && u_array.key_q[2*p+1] == shifted_q[2*p+1]);
      end
      if (rst_n && started_q && moved_q && !pair_split_q[p]) begin
        p_pair_ordered: assert (u_array.key_q[2*p] <= u_array.key_q[2*p+1]);
        p_pair_kept: assert ((u_array.key_q[2*p] == shifted_q[2*p] && u_array.key_q[2*p+1] == shifted_q[2*p+1]) ||
                             (u_array.key_q[2*p] == shifted_q[2*p+1] && u_array.key_q[2*p+1] == shifted_q[2*p]));
      end
    end
  end

  for (genvar j = 1; j < CELLS; j++) begin : g_cell
    always_comb begin
      if (rst_n && started_q) begin
        p_group_real: assert (u_array.split_q[j] || (u_array.valid_q[j-1] && u_array.valid_q[j]));
      end
    end
  end

endmodule
