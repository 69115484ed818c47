module bf_build_tree_tri
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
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

  logic [ALL_KEYS-1:0][KEY_W-1:0] all_key;
  logic [ALL_SLOTS-1:0][PTR_W-1:0] all_child;
  route_t [ALL_SLOTS-1:0] all_result;
  int total;
  int part;

  always_comb begin
    int lc;
    lc = int'(left.count);
    total = lc + int'(right.count) + 1;
    part = (total - 2) / 3;
    all_key = '0;
    all_child = '0;
    all_result = '0;
    for (int t = 0; t < ALL_KEYS; t++) begin
      if (t < lc) all_key[t] = left.key[t];
      else if (t == lc) all_key[t] = separator;
      else if (t - lc - 1 < WIDE_KEYS) all_key[t] = right.key[t-lc-1];
    end
    for (int t = 0; t < ALL_SLOTS; t++) begin
      if (t <= lc) begin
        all_child[t] = left.child[t];
        all_result[t] = longer(left.result[t], left_span_result);
      end else if (t - lc - 1 < WIDE_SLOTS) begin
        all_child[t] = right.child[t-lc-1];
        all_result[t] = longer(right.result[t-lc-1], right_span_result);
      end
    end
  end

  // parts of (total - 2) / 3 keys, the last takes the rest
  always_comb begin
    first = left;
    second = left;
    third = left;
    first.count = WIDE_COUNT_W'(part);
    second.count = WIDE_COUNT_W'(part);
    third.count = WIDE_COUNT_W'(total - 2 * part - 2);
    for (int i = 0; i < WIDE_KEYS; i++) begin
      first.key[i] = all_key[i];
      second.key[i] = (i + part + 1 < ALL_KEYS) ? all_key[i+part+1] : '0;
      third.key[i] = (i + 2 * part + 2 < ALL_KEYS) ? all_key[i+2*part+2] : '0;
    end
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      first.child[i] = all_child[i];
      first.result[i] = all_result[i];
      second.child[i] = (i + part + 1 < ALL_SLOTS) ? all_child[i+part+1] : '0;
      second.result[i] = (i + part + 1 < ALL_SLOTS) ? all_result[i+part+1] : '0;
      third.child[i] = (i + 2 * part + 2 < ALL_SLOTS) ? all_child[i+2*part+2] : '0;
      third.result[i] = (i + 2 * part + 2 < ALL_SLOTS) ? all_result[i+2*part+2] : '0;
    end
    first_separator = all_key[part];
    second_separator = all_key[2*part+1];
  end

endmodule
