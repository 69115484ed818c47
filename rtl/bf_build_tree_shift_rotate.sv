module bf_build_tree_shift_rotate
  import bf_pkg::*;
  import bf_build_tree_pkg::*;
(
  input  logic clk,
  input  logic load,
  input  logic ctl_to_right,
  input  logic ctl_swap,
  input  logic [SLOT_IDX_W-1:0] ctl_amount,
  input  logic [WIDE_COUNT_W-1:0] ctl_over_count,
  input  logic [WIDE_COUNT_W-1:0] ctl_base_count,
  input  route_t ctl_donor_span,
  input  route_t ctl_base_span,
  input  wide_node_t over,
  input  wide_node_t base,
  input  logic [KEY_W-1:0] sep,
  output logic swapped,
  output logic [KEY_W-1:0] shift_moved_key,
  output wide_node_t shift_entry,
  output wide_node_t shift_push
);

  // The rotation's controls have a copy for every 13 bits of a key place and for every slot's
  // child and result, so that each copy drives a few dozen bits and is placed beside them. The
  // keep stops synthesis from joining the copies again. The header fields read the first copy.
  localparam int KEY_CHUNKS = 5;
  localparam int CHUNK_W = KEY_W / KEY_CHUNKS;
  localparam int CHILD_GROUP = WIDE_KEYS * KEY_CHUNKS;
  localparam int RESULT_GROUP = CHILD_GROUP + WIDE_SLOTS;
  localparam int ROTATE_GROUPS = RESULT_GROUP + WIDE_SLOTS;

  typedef struct packed {
    logic to_right;
    logic swap;
    logic [SLOT_IDX_W-1:0] amount;
    logic [WIDE_COUNT_W-1:0] over_count;
    logic [WIDE_COUNT_W-1:0] base_count;
  } rotate_ctl_t;

  (* keep *) rotate_ctl_t [ROTATE_GROUPS-1:0] rotate_ctl_q;
  (* keep *) route_t [WIDE_SLOTS-1:0] donor_span_q;
  (* keep *) route_t [WIDE_SLOTS-1:0] base_span_q;

  always_ff @(posedge clk) begin
    if (load) begin
      for (int g = 0; g < ROTATE_GROUPS; g++) begin
        rotate_ctl_q[g].to_right <= ctl_to_right;
        rotate_ctl_q[g].swap <= ctl_swap;
        rotate_ctl_q[g].amount <= ctl_amount;
        rotate_ctl_q[g].over_count <= ctl_over_count;
        rotate_ctl_q[g].base_count <= ctl_base_count;
      end
      for (int i = 0; i < WIDE_SLOTS; i++) begin
        donor_span_q[i] <= ctl_donor_span;
        base_span_q[i] <= ctl_base_span;
      end
    end
  end

  assign swapped = rotate_ctl_q[0].swap;

  // amount entries leave the donor; the separator and amount - 1 donor keys enter the receiver
  // Each source place is taken as an unsigned index and checked against its array, so a place
  // outside the node keeps the value the receiver or donor already holds.
  wide_node_t shift_donor;
  wide_node_t shift_receiver;
  always_comb begin
    logic to_right;
    int n;
    int s;
    int k;
    int unsigned from;
    shift_donor = over;
    shift_receiver = base;

    // header and moved key
    to_right = rotate_ctl_q[0].to_right;
    n = int'(rotate_ctl_q[0].over_count);
    s = int'(rotate_ctl_q[0].base_count);
    k = int'(rotate_ctl_q[0].amount);
    from = to_right ? n - k : k - 1;
    shift_moved_key = (from < WIDE_KEYS) ? over.key[from] : '0;
    shift_donor.count = WIDE_COUNT_W'(n - k);
    shift_receiver.count = WIDE_COUNT_W'(s + k);

    // keys, a chunk at a time
    for (int i = 0; i < WIDE_KEYS; i++) begin
      for (int c = 0; c < KEY_CHUNKS; c++) begin
        to_right = rotate_ctl_q[i*KEY_CHUNKS+c].to_right;
        n = int'(rotate_ctl_q[i*KEY_CHUNKS+c].over_count);
        s = int'(rotate_ctl_q[i*KEY_CHUNKS+c].base_count);
        k = int'(rotate_ctl_q[i*KEY_CHUNKS+c].amount);
        if (to_right) begin
          if (i < k - 1) begin
            from = n - k + 1 + i;
            if (from < WIDE_KEYS) shift_receiver.key[i][c*CHUNK_W+:CHUNK_W] = over.key[from][c*CHUNK_W+:CHUNK_W];
          end else if (i == k - 1) begin
            shift_receiver.key[i][c*CHUNK_W+:CHUNK_W] = sep[c*CHUNK_W+:CHUNK_W];
          end else begin
            from = i - k;
            if (from < WIDE_KEYS) shift_receiver.key[i][c*CHUNK_W+:CHUNK_W] = base.key[from][c*CHUNK_W+:CHUNK_W];
          end
        end else begin
          from = i + k;
          if (from < WIDE_KEYS) shift_donor.key[i][c*CHUNK_W+:CHUNK_W] = over.key[from][c*CHUNK_W+:CHUNK_W];
          if (i == s) shift_receiver.key[i][c*CHUNK_W+:CHUNK_W] = sep[c*CHUNK_W+:CHUNK_W];
          else if (i > s && i - s - 1 < k - 1) begin
            from = i - s - 1;
            if (from < WIDE_KEYS) shift_receiver.key[i][c*CHUNK_W+:CHUNK_W] = over.key[from][c*CHUNK_W+:CHUNK_W];
          end
        end
      end
    end

    // children
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      to_right = rotate_ctl_q[CHILD_GROUP+i].to_right;
      n = int'(rotate_ctl_q[CHILD_GROUP+i].over_count);
      s = int'(rotate_ctl_q[CHILD_GROUP+i].base_count);
      k = int'(rotate_ctl_q[CHILD_GROUP+i].amount);
      if (to_right) begin
        from = (i < k) ? n - k + 1 + i : i - k;
        if (from < WIDE_SLOTS) shift_receiver.child[i] = (i < k) ? over.child[from] : base.child[from];
      end else begin
        from = i + k;
        if (from < WIDE_SLOTS) shift_donor.child[i] = over.child[from];
        from = i - s - 1;
        if (i > s && i - s - 1 < k && from < WIDE_SLOTS) shift_receiver.child[i] = over.child[from];
      end
    end

    // results, each moved one lengthened by the span it leaves
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      to_right = rotate_ctl_q[RESULT_GROUP+i].to_right;
      n = int'(rotate_ctl_q[RESULT_GROUP+i].over_count);
      s = int'(rotate_ctl_q[RESULT_GROUP+i].base_count);
      k = int'(rotate_ctl_q[RESULT_GROUP+i].amount);
      if (to_right) begin
        if (i < k) begin
          from = n - k + 1 + i;
          if (from < WIDE_SLOTS) shift_receiver.result[i] = longer(over.result[from], donor_span_q[i]);
        end else begin
          from = i - k;
          if (from < WIDE_SLOTS) shift_receiver.result[i] = longer(base.result[from], base_span_q[i]);
        end
      end else begin
        from = i + k;
        if (from < WIDE_SLOTS) shift_donor.result[i] = over.result[from];
        if (i <= s) shift_receiver.result[i] = longer(base.result[i], base_span_q[i]);
        else if (i - s - 1 < k) begin
          from = i - s - 1;
          if (from < WIDE_SLOTS) shift_receiver.result[i] = longer(over.result[from], donor_span_q[i]);
        end
      end
    end
  end

  // the receiver stays on the path for a join or when the pass key's entry moved
  always_comb begin
    logic swap;
    shift_entry = rotate_ctl_q[0].swap ? shift_receiver : shift_donor;
    shift_push = rotate_ctl_q[0].swap ? shift_donor : shift_receiver;
    for (int i = 0; i < WIDE_KEYS; i++) begin
      for (int c = 0; c < KEY_CHUNKS; c++) begin
        swap = rotate_ctl_q[i*KEY_CHUNKS+c].swap;
        shift_entry.key[i][c*CHUNK_W+:CHUNK_W] = swap ? shift_receiver.key[i][c*CHUNK_W+:CHUNK_W]
                                                      : shift_donor.key[i][c*CHUNK_W+:CHUNK_W];
        shift_push.key[i][c*CHUNK_W+:CHUNK_W] = swap ? shift_donor.key[i][c*CHUNK_W+:CHUNK_W]
                                                     : shift_receiver.key[i][c*CHUNK_W+:CHUNK_W];
      end
    end
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      swap = rotate_ctl_q[CHILD_GROUP+i].swap;
      shift_entry.child[i] = swap ? shift_receiver.child[i] : shift_donor.child[i];
      shift_push.child[i] = swap ? shift_donor.child[i] : shift_receiver.child[i];
      swap = rotate_ctl_q[RESULT_GROUP+i].swap;
      shift_entry.result[i] = swap ? shift_receiver.result[i] : shift_donor.result[i];
      shift_push.result[i] = swap ? shift_donor.result[i] : shift_receiver.result[i];
    end
  end

endmodule
