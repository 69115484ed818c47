package bf_acl_pkg;
  import bf_pkg::*;

  localparam int HASH_IN_W = VRF_W + PROTO_W + 2 * L4PORT_W + 2 * 32;
  localparam logic [ACL_HASH_W-1:0] POLY_WAY0 = 16'h8BB7;
  localparam logic [ACL_HASH_W-1:0] POLY_WAY1 = 16'hC867;

  // lowest enabled range that holds the port
  function automatic logic [ACL_LABEL_W:0] port_label(input logic [ACL_RANGES-1:0] match,
                                                      input logic [ACL_RANGES-1:0] enable);
    logic [ACL_RANGES-1:0] hits;
    logic [ACL_LABEL_W:0] label;
    hits  = match & enable;
    label = '0;
    for (int i = ACL_RANGES - 1; i >= 0; i--) begin
      if (hits[i]) begin
        label = {1'b1, ACL_LABEL_W'(i)};
      end
    end
    return label;
  endfunction

  // address bits a prefix of this length keeps, IPv4 in bits 31:0
  function automatic logic [ADDR_W-1:0] prefix_mask(input logic family, input logic [7:0] length);
    logic [31:0] mask4;
    if (family) begin
      return ~({ADDR_W{1'b1}} >> length);
    end
    mask4 = ~(32'hffff_ffff >> length);
    return ADDR_W'(mask4);
  endfunction

  // request fields under a descriptor, range-mode ports replaced by their labels
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic acl_key_t masked_key(input acl_key_t raw, input acl_tuple_t tuple,
                                          input logic [ACL_LABEL_W-1:0] src_label,
                                          input logic [ACL_LABEL_W-1:0] dst_label);
    acl_key_t key;
    key.vrf = tuple.vrf_exact ? raw.vrf : '0;
    key.src_addr = raw.src_addr & prefix_mask(tuple.family, tuple.src_length);
    key.dst_addr = raw.dst_addr & prefix_mask(tuple.family, tuple.dst_length);
    key.protocol = tuple.protocol_exact ? raw.protocol : '0;
    case (tuple.src_port_mode)
      PORT_EXACT: key.src_port = raw.src_port;
      PORT_RANGE: key.src_port = L4PORT_W'(src_label);
      default: key.src_port = '0;
    endcase
    case (tuple.dst_port_mode)
      PORT_EXACT: key.dst_port = raw.dst_port;
      PORT_RANGE: key.dst_port = L4PORT_W'(dst_label);
      default: key.dst_port = '0;
    endcase
    return key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // hash input: addresses folded to 32 bits, so IPv4 keys pass unchanged
  function automatic logic [HASH_IN_W-1:0] hash_input(input acl_key_t key);
    logic [31:0] src_fold;
    logic [31:0] dst_fold;
    src_fold = key.src_addr[31:0] ^ key.src_addr[63:32] ^ key.src_addr[95:64] ^ key.src_addr[127:96];
    dst_fold = key.dst_addr[31:0] ^ key.dst_addr[63:32] ^ key.dst_addr[95:64] ^ key.dst_addr[127:96];
    return {key.vrf, key.protocol, key.src_port, key.dst_port, src_fold, dst_fold};
  endfunction

  // crc of the hash input, most significant bit first, from zero
  function automatic logic [ACL_HASH_W-1:0] crc_serial(input logic [HASH_IN_W-1:0] data,
                                                       input logic [ACL_HASH_W-1:0] poly);
    logic [ACL_HASH_W-1:0] value;
    logic feedback;
    value = '0;
    for (int i = HASH_IN_W - 1; i >= 0; i--) begin
      feedback = value[ACL_HASH_W-1] ^ data[i];
      value = {value[ACL_HASH_W-2:0], 1'b0} ^ (feedback ? poly : '0);
    end
    return value;
  endfunction

  // the crc is linear, so each hash bit is the parity of the input under a fixed mask
  function automatic logic [ACL_HASH_W-1:0][HASH_IN_W-1:0] crc_masks(input logic [ACL_HASH_W-1:0] poly);
    logic [ACL_HASH_W-1:0][HASH_IN_W-1:0] masks;
    logic [ACL_HASH_W-1:0] column;
    for (int i = 0; i < HASH_IN_W; i++) begin
      column = crc_serial(HASH_IN_W'(1) << i, poly);
      for (int j = 0; j < ACL_HASH_W; j++) begin
        masks[j][i] = column[j];
      end
    end
    return masks;
  endfunction

  localparam logic [ACL_HASH_W-1:0][HASH_IN_W-1:0] MASKS_WAY0 = crc_masks(POLY_WAY0);
  localparam logic [ACL_HASH_W-1:0][HASH_IN_W-1:0] MASKS_WAY1 = crc_masks(POLY_WAY1);

  function automatic logic [ACL_HASH_W-1:0] crc(input logic [HASH_IN_W-1:0] data, input logic way);
    logic [ACL_HASH_W-1:0] value;
    for (int j = 0; j < ACL_HASH_W; j++) begin
      value[j] = ^(data & (way ? MASKS_WAY1[j] : MASKS_WAY0[j]));
    end
    return value;
  endfunction

  // multiply-shift onto the bucket count
  function automatic logic [ACL_BUCKET_W-1:0] bucket_index(input logic [ACL_HASH_W-1:0] hash);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ACL_HASH_W+ACL_BUCKET_W-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    product = (ACL_HASH_W + ACL_BUCKET_W)'(hash) * (ACL_HASH_W + ACL_BUCKET_W)'(ACL_BUCKETS);
    return product[ACL_HASH_W+:ACL_BUCKET_W];
  endfunction

  // tuple groups, each with its own bank controls and partial results
  localparam int GROUP_TUPLES = 4;
  localparam int GROUP_TUPLE_W = $clog2(GROUP_TUPLES);
  localparam int GROUP_EVENTS_W = $clog2(GROUP_TUPLES * ACL_WAYS + 1);

  typedef struct packed {
    logic hit;
    logic [ACL_PRIORITY_W-1:0] rule_priority;
    acl_action_t action;
  } acl_candidate_t;

  // lowest bank of a group with a row error
  typedef struct packed {
    logic valid;
    logic [GROUP_TUPLE_W-1:0] tuple;
    logic way;
    logic [ACL_BUCKET_W-1:0] bucket;
  } acl_error_place_t;

  // the left candidate is the lower tuple, so it keeps a tie
  function automatic acl_candidate_t better(input acl_candidate_t left, input acl_candidate_t right);
    if (right.hit && (!left.hit || right.rule_priority > left.rule_priority)) begin
      return right;
    end
    return left;
  endfunction

endpackage
