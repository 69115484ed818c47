module bf_build_tree_merge
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  wide_node_t left,
  input  wide_node_t right,
  input  logic [KEY_W-1:0] separator,
  input  route_t left_span_result,
  input  route_t right_span_result,
  input  span_cpl_t merged_cpl,
  output wide_node_t merged,
  output route_t merged_span_result
);

  // a span result moves down only where it does not cover the merged span
  always_comb begin
    int unsigned lc;
    logic push_left;
    logic push_right;
    lc = 32'(left.count);
    push_left = !covers_span(left_span_result.length, merged_cpl);
    push_right = !covers_span(right_span_result.length, merged_cpl);
    merged = left;
    for (int i = 0; i < WIDE_KEYS; i++) begin
      if (i == lc) merged.key[i] = separator;
      else if (i - lc - 1 < WIDE_KEYS) merged.key[i] = right.key[i-lc-1];
    end
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      if (i <= lc) begin
        merged.child[i] = left.child[i];
        merged.result[i] = push_left ? longer(left.result[i], left_span_result) : left.result[i];
      end else if (i - lc - 1 < WIDE_SLOTS) begin
        merged.child[i] = right.child[i-lc-1];
        merged.result[i] = push_right ? longer(right.result[i-lc-1], right_span_result) : right.result[i-lc-1];
      end
    end
    merged.count = left.count + right.count + 1'b1;
    merged_span_result = longer(push_left ? route_t'('0) : left_span_result,
                                push_right ? route_t'('0) : right_span_result);
  end

endmodule
