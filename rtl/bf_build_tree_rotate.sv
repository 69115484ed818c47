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
  // Each source place is taken as an unsigned index and checked against its array, so a place
  // outside the node keeps the value the receiver or donor already holds.
  always_comb begin
    int n;
    int s;
    int k;
    int unsigned from;
    n = int'(over.count);
    s = int'(sibling.count);
    k = int'(amount);
    donor = over;
    receiver = sibling;
    moved_key = '0;

    if (to_right) begin
      from = n - k;
      if (from < WIDE_KEYS) moved_key = over.key[from];
      donor.count = WIDE_COUNT_W'(n - k);
      for (int i = 0; i < WIDE_KEYS; i++) begin
        if (i < k - 1) begin
          from = n - k + 1 + i;
          if (from < WIDE_KEYS) receiver.key[i] = over.key[from];
        end else if (i == k - 1) begin
          receiver.key[i] = separator;
        end else begin
          from = i - k;
          if (from < WIDE_KEYS) receiver.key[i] = sibling.key[from];
        end
      end
      for (int i = 0; i < WIDE_SLOTS; i++) begin
        if (i < k) begin
          from = n - k + 1 + i;
          if (from < WIDE_SLOTS) begin
            receiver.child[i] = over.child[from];
            receiver.result[i] = longer(over.result[from], donor_span_result);
          end
        end else begin
          from = i - k;
          if (from < WIDE_SLOTS) begin
            receiver.child[i] = sibling.child[from];
            receiver.result[i] = longer(sibling.result[from], sibling_span_result);
          end
        end
      end
    end else begin
      from = k - 1;
      if (from < WIDE_KEYS) moved_key = over.key[from];
      donor.count = WIDE_COUNT_W'(n - k);
      for (int i = 0; i < WIDE_KEYS; i++) begin
        from = i + k;
        if (from < WIDE_KEYS) donor.key[i] = over.key[from];
      end
      for (int i = 0; i < WIDE_SLOTS; i++) begin
        from = i + k;
        if (from < WIDE_SLOTS) begin
          donor.child[i] = over.child[from];
          donor.result[i] = over.result[from];
        end
      end
      for (int i = 0; i < WIDE_KEYS; i++) begin
        if (i == s) receiver.key[i] = separator;
        else if (i > s && i - s - 1 < k - 1) begin
          from = i - s - 1;
          if (from < WIDE_KEYS) receiver.key[i] = over.key[from];
        end
      end
      for (int i = 0; i < WIDE_SLOTS; i++) begin
        if (i <= s) receiver.result[i] = longer(sibling.result[i], sibling_span_result);
        else if (i - s - 1 < k) begin
          from = i - s - 1;
          if (from < WIDE_SLOTS) begin
            receiver.child[i] = over.child[from];
            receiver.result[i] = longer(over.result[from], donor_span_result);
          end
        end
      end
    end
    receiver.count = WIDE_COUNT_W'(s + k);
  end

endmodule
