module bf_build_tree_rotate
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  wide_node_t over,
  input  wide_node_t sibling,
  input  logic to_right,
  input  logic [SLOT_IDX_W-1:0] amount,
  input  logic [KEY_W-1:0] separator,
  input  route_t donor_span_result,
  input  route_t sibling_span_result,
  output wide_node_t donor,
  output wide_node_t receiver,
  output logic [KEY_W-1:0] moved_key
);

  // amount entries leave the donor; the separator and amount - 1 donor keys enter the receiver
  always_comb begin
    int n;
    int s;
    int k;
    n = int'(over.count);
    s = int'(sibling.count);
    k = int'(amount);
    donor = over;
    receiver = sibling;
    moved_key = '0;

    if (to_right) begin
      moved_key = over.key[n-k];
      donor.count = WIDE_COUNT_W'(n - k);
      for (int i = 0; i < WIDE_KEYS; i++) begin
        if (i < k - 1) receiver.key[i] = over.key[n-k+1+i];
        else if (i == k - 1) receiver.key[i] = separator;
        else receiver.key[i] = sibling.key[i-k];
      end
      for (int i = 0; i < WIDE_SLOTS; i++) begin
        if (i < k) begin
          receiver.child[i] = over.child[n-k+1+i];
          receiver.result[i] = longer(over.result[n-k+1+i], donor_span_result);
        end else begin
          receiver.child[i] = sibling.child[i-k];
          receiver.result[i] = longer(sibling.result[i-k], sibling_span_result);
        end
      end
    end else begin
      moved_key = over.key[k-1];
      donor.count = WIDE_COUNT_W'(n - k);
      for (int i = 0; i < WIDE_KEYS; i++) begin
        if (i + k < WIDE_KEYS) donor.key[i] = over.key[i+k];
      end
      for (int i = 0; i < WIDE_SLOTS; i++) begin
        if (i + k < WIDE_SLOTS) begin
          donor.child[i] = over.child[i+k];
          donor.result[i] = over.result[i+k];
        end
      end
      for (int i = 0; i < WIDE_KEYS; i++) begin
        if (i == s) receiver.key[i] = separator;
        else if (i > s && i - s - 1 < k - 1) receiver.key[i] = over.key[i-s-1];
      end
      for (int i = 0; i < WIDE_SLOTS; i++) begin
        if (i <= s) receiver.result[i] = longer(sibling.result[i], sibling_span_result);
        else if (i - s - 1 < k) begin
          receiver.child[i] = over.child[i-s-1];
          receiver.result[i] = longer(over.result[i-s-1], donor_span_result);
        end
      end
    end
    receiver.count = WIDE_COUNT_W'(s + k);
  end

endmodule
