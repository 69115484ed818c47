// a checker samples the reset for disable iff
/* verilator lint_off SYNCASYNCNET */
module bf_sort_array_chk #(
  parameter int CELLS = 128,
  parameter int CMP_W = 40
) (
  input  logic clk,
  input  logic rst_n,
  input  logic clear,
  input  logic advance,
  input  logic shift_right,
  input  logic enter_valid,
  input  logic [CMP_W-1:0] enter_key,
  input  logic enter_first,
  input  logic [CELLS-1:0] valid_q,
  input  logic [CELLS-1:0][CMP_W-1:0] key_q,
  input  logic [CELLS-1:1] split_q
);

`ifndef SYNTHESIS

  localparam int PAIRS = CELLS / 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // the shift as the checker sees it, and the boundary that lies inside each pair after it
  logic [CELLS-1:0][CMP_W-1:0] shifted;
  logic [PAIRS-1:0] pair_split;

  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      if (shift_right) begin
        shifted[i] = (i == 0) ? enter_key : key_q[i-1];
      end else begin
        shifted[i] = (i == CELLS - 1) ? enter_key : key_q[i+1];
      end
    end
    pair_split[0] = shift_right ? enter_first : split_q[2];
    for (int p = 1; p < PAIRS - 1; p++) begin
      pair_split[p] = shift_right ? split_q[2*p] : split_q[2*p+2];
    end
    pair_split[PAIRS-1] = shift_right ? split_q[CELLS-2] : enter_first;
  end

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    // across a group boundary the two tokens keep the places the shift gave them
    a_no_swap_across_groups: assert property (advance && !clear && pair_split[p] |=>
        key_q[2*p] == $past(shifted[2*p]) && key_q[2*p+1] == $past(shifted[2*p+1]))
      else $error("sorter swapped across a group boundary in pair %0d", p);

    // inside a group the pair holds the same two keys, the smaller on the left
    a_pair_ordered: assert property (advance && !clear && !pair_split[p] |=>
        key_q[2*p] <= key_q[2*p+1] &&
        ((key_q[2*p] == $past(shifted[2*p]) && key_q[2*p+1] == $past(shifted[2*p+1])) ||
         (key_q[2*p] == $past(shifted[2*p+1]) && key_q[2*p+1] == $past(shifted[2*p]))))
      else $error("sorter pair %0d lost a key or left it unordered", p);
  end

  // an empty cell is a group of its own
  for (genvar j = 1; j < CELLS; j++) begin : g_cell
    a_group_real: assert property (!split_q[j] |-> valid_q[j-1] && valid_q[j])
      else $error("sorter group holds an empty cell at %0d", j);
  end

  a_enter_empty_alone: assert property (advance && !enter_valid |-> enter_first);

`endif

endmodule

bind bf_sort_array bf_sort_array_chk #(
  .CELLS(CELLS),
  .CMP_W(CMP_W)
) u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .clear(clear),
  .advance(advance),
  .shift_right(shift_right),
  .enter_valid(enter_valid),
  .enter_key(enter_key),
  .enter_first(enter_first),
  .valid_q(valid_q),
  .key_q(key_q),
  .split_q(split_q)
);
