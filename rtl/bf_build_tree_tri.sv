module bf_build_tree_tri
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic merge,
  input  wide_node_t left,
  input  wide_node_t right,
  input  logic [KEY_W-1:0] separator,
  input  route_t left_span_result,
  input  route_t right_span_result,
  output wide_node_t first,
  output wide_node_t second,
  output wide_node_t third,
  output logic [KEY_W-1:0] first_separator,
  output logic [KEY_W-1:0] second_separator
);

  // two full nodes and their separator in key order, span results pushed into their own entries
  localparam int ALL_KEYS = 2 * WIDE_KEYS;
  localparam int ALL_SLOTS = ALL_KEYS + 1;
  localparam int TOTAL_W = SLOT_IDX_W + 1;

  logic [KEY_W-1:0] all_key_q [ALL_KEYS];
  logic [PTR_W-1:0] all_child_q [ALL_SLOTS];
  route_t all_result_q [ALL_SLOTS];
  logic [TOTAL_W-1:0] total_q;
  logic leaf_q;
  logic [HEIGHT_W-1:0] height_q;

  always_ff @(posedge clk) begin
    if (merge) begin
      int unsigned lc;
      lc = 32'(left.count);
      total_q <= TOTAL_W'(lc + 32'(right.count) + 1);
      leaf_q <= left.leaf;
      height_q <= left.height;

      // right node and separator, then the left node below the separator
      // The right index is unsigned, so at or below the separator it wraps and fails its bound.
      // The left loops stop at the node's own size. No select can then pass an end.
      for (int t = 0; t < ALL_KEYS; t++) begin
        all_key_q[t] <= '0;
        if (t == lc) all_key_q[t] <= separator;
        else if (t - lc - 1 < WIDE_KEYS) all_key_q[t] <= right.key[t-lc-1];
      end
      for (int t = 0; t < WIDE_KEYS; t++) begin
        if (t < lc) all_key_q[t] <= left.key[t];
      end
      for (int t = 0; t < ALL_SLOTS; t++) begin
        all_child_q[t] <= '0;
        all_result_q[t] <= '0;
        if (t - lc - 1 < WIDE_SLOTS) begin
          all_child_q[t] <= right.child[t-lc-1];
          all_result_q[t] <= longer(right.result[t-lc-1], right_span_result);
        end
      end
      for (int t = 0; t < WIDE_SLOTS; t++) begin
        if (t <= lc) begin
          all_child_q[t] <= left.child[t];
          all_result_q[t] <= longer(left.result[t], left_span_result);
        end
      end
    end
  end

  // parts of (total - 2) / 3 keys, the last takes the rest; the third is taken as a multiply by
  // 171 / 512, which is exact for every value below 256
  if (TOTAL_W > 8) begin : g_third_range
    $error("the multiply by 171 / 512 takes a third only below 256");
  end

  logic [SLOT_IDX_W-1:0] part;
  always_comb begin
    int unsigned part_size;
    int unsigned shared_keys;
    shared_keys = (total_q > TOTAL_W'(2)) ? 32'(total_q) - 32'd2 : 32'd0;
    part = SLOT_IDX_W'((shared_keys * 32'd171) >> 9);
    part_size = 32'(part);
    first = '{default: '0};
    first.leaf = leaf_q;
    first.height = height_q;
    second = first;
    third = first;
    first.count = WIDE_COUNT_W'(part);
    second.count = WIDE_COUNT_W'(part);
    third.count = WIDE_COUNT_W'(int'(total_q) - 2 * int'(part) - 2);
    for (int i = 0; i < WIDE_KEYS; i++) begin
      first.key[i] = all_key_q[i];
      second.key[i] = (i + part_size + 1 < ALL_KEYS) ? all_key_q[i+part_size+1] : '0;
      third.key[i] = (i + 2 * part_size + 2 < ALL_KEYS) ? all_key_q[i+2*part_size+2] : '0;
    end
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      first.child[i] = all_child_q[i];
      first.result[i] = all_result_q[i];
      second.child[i] = (i + part_size + 1 < ALL_SLOTS) ? all_child_q[i+part_size+1] : '0;
      second.result[i] = (i + part_size + 1 < ALL_SLOTS) ? all_result_q[i+part_size+1] : '0;
      third.child[i] = (i + 2 * part_size + 2 < ALL_SLOTS) ? all_child_q[i+2*part_size+2] : '0;
      third.result[i] = (i + 2 * part_size + 2 < ALL_SLOTS) ? all_result_q[i+2*part_size+2] : '0;
    end
    first_separator = all_key_q[part];
    second_separator = (2 * part_size + 1 < ALL_KEYS) ? all_key_q[2*part_size+1] : '0;
  end

endmodule
