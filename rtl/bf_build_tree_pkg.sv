package bf_build_tree_pkg;

  import bf_pkg::*;

  // a node held unpacked, with room for one key more than a node takes
  localparam int WIDE_KEYS = 16;
  localparam int WIDE_SLOTS = 17;
  localparam int WIDE_COUNT_W = 5;
  localparam int SPAN_W = KEY_W + 1;
  localparam int SLOT_IDX_W = 5;
  localparam int KEY_IDX_W = 4;

  // route ops held from their high endpoint until the leaf run ends
  localparam int OP_QUEUE_DEPTH = 8;

  typedef struct packed {
    logic leaf;
    logic [HEIGHT_W-1:0] height;
    logic [WIDE_COUNT_W-1:0] count;
    logic [WIDE_KEYS-1:0][KEY_W-1:0] key;
    logic [WIDE_SLOTS-1:0][PTR_W-1:0] child;
    route_t [WIDE_SLOTS-1:0] result;
  } wide_node_t;

  // common prefix length of a span, none when no prefix can cover it
  typedef struct packed {
    logic none;
    logic [PLEN_W-1:0] length;
  } span_cpl_t;

  typedef struct packed {
    logic none;
    logic [63:0] diff;
  } span_diff_t;

  typedef enum logic [1:0] {
    PASS_INSERT = 2'd0,
    PASS_SLOT = 2'd1,
    PASS_REMOVE = 2'd2
  } pass_kind_e;

  // bank levels of the path, and the pending writes kept for each
  localparam int LEVEL_W = 3;
  localparam int WQ_DEPTH = 4;
  localparam logic [LEVEL_W-1:0] LEAF_LEVEL = LEVEL_W'(LEVELS - 1);

  // A write marks its entry dirty and changes only the enabled fields. An entry write with enter set
  // places a node of this batch on the path.
  typedef struct packed {
    logic valid;
    logic [LEVEL_W-1:0] level;
    logic enter;
    logic addr_en;
    logic span_en;
    logic idx_en;
    wide_node_t node;
    logic [PTR_W-1:0] addr;
    logic [SPAN_W-1:0] lo;
    logic [SPAN_W-1:0] hi;
    span_cpl_t cpl;
    logic [SLOT_IDX_W-1:0] idx;
  } path_write_t;

  // a rewritten parent on the path
  typedef struct packed {
    logic valid;
    logic [LEVEL_W-1:0] level;
    logic idx_en;
    wide_node_t node;
    logic [SLOT_IDX_W-1:0] idx;
  } path_parent_t;

  // one result of one cached node
  typedef struct packed {
    logic valid;
    logic [LEVEL_W-1:0] level;
    logic [SLOT_IDX_W-1:0] slot;
    route_t route;
  } path_route_t;

  // a node that leaves the path for its level's write queue
  typedef struct packed {
    logic valid;
    logic [LEVEL_W-1:0] level;
    logic [PTR_W-1:0] addr;
    wide_node_t node;
  } node_push_t;

  typedef enum logic [1:0] {
    SIB_SHIFTED = 2'd0,
    SIB_NONE = 2'd1,
    SIB_FULL = 2'd2,
    SIB_JOIN = 2'd3
  } sibling_outcome_e;

  function automatic logic level_real(input logic [LEVEL_W-1:0] j, input logic [HEIGHT_W-1:0] h);
    return (j == '0) || ((h != '0) && (int'(j) >= LEVELS - int'(h)));
  endfunction

  function automatic logic [LEVEL_W-1:0] parent_level(input logic [LEVEL_W-1:0] j, input logic [HEIGHT_W-1:0] h);
    return (int'(j) == LEVELS - int'(h)) ? '0 : j - 1'b1;
  endfunction

  function automatic logic [LEVEL_W-1:0] leaf_level_of(input logic [HEIGHT_W-1:0] h);
    return (h == '0) ? '0 : LEAF_LEVEL;
  endfunction

  // the walk ends at the leaf, or at a root that is itself the leaf
  function automatic logic walk_last(input logic [LEVEL_W-1:0] j, input logic [HEIGHT_W-1:0] h);
    return (j == LEAF_LEVEL) || ((j == '0) && (h == '0));
  endfunction

  // Levels and slots past the last one read the last entry, so a read by such an index is defined
  // and costs no gate.
  function automatic logic [LEVEL_W-1:0] level_index(input logic [LEVEL_W-1:0] j);
    return (j <= LEAF_LEVEL) ? j : LEAF_LEVEL;
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] slot_index(input logic [SLOT_IDX_W-1:0] i);
    return (i < SLOT_IDX_W'(WIDE_SLOTS)) ? i : SLOT_IDX_W'(WIDE_SLOTS - 1);
  endfunction

  function automatic logic [LEVEL_W-1:0] walk_child(input logic [LEVEL_W-1:0] j, input logic [HEIGHT_W-1:0] h);
    return (j == '0) ? LEVEL_W'(LEVELS) - LEVEL_W'(h) : j + 1'b1;
  endfunction

  function automatic int max_keys(input logic family);
    return (IPV6_EN && family) ? KEYS6 : KEYS4;
  endfunction

  function automatic int split_half(input logic family);
    return (IPV6_EN && family) ? (KEYS6 + 1) / 2 : (KEYS4 + 1) / 2;
  endfunction

  function automatic wide_node_t unpack_node(input node_t word, input logic family);
    wide_node_t n;
    n = '{default: '0};
    n.leaf = word.header.leaf;
    n.height = word.header.height;
    n.count = {1'b0, word.header.count};
    for (int i = 0; i < WIDE_KEYS - 1; i++) begin
      if (IPV6_EN && family) begin
        if (i < KEYS6) n.key[i] = word.keys[KEY6_W*i+:KEY6_W];
      end else begin
        n.key[i] = {{(KEY_W - KEY4_W) {1'b0}}, word.keys[KEY4_W*i+:KEY4_W]};
      end
    end
    for (int i = 0; i < FANOUT; i++) begin
      n.child[i] = word.child[i];
      n.result[i] = word.result[i];
    end
    return n;
  endfunction

  // entries past the count are written as zero
  function automatic node_t pack_node(input wide_node_t n, input logic family);
    node_t word;
    logic [KEY_FIELD_W-1:0] keys4;
    logic [KEY_FIELD_W-1:0] keys6;
    keys4 = '0;
    keys6 = '0;
    for (int i = 0; i < KEYS4; i++) begin
      keys4[KEY4_W*i+:KEY4_W] = n.key[i][KEY4_W-1:0] & {KEY4_W{i < int'(n.count)}};
    end
    if (IPV6_EN) begin
      for (int i = 0; i < KEYS6; i++) keys6[KEY6_W*i+:KEY6_W] = n.key[i] & {KEY6_W{i < int'(n.count)}};
    end
    word = '0;
    word.header.leaf = n.leaf;
    word.header.height = n.height;
    word.header.count = n.count[COUNT_W-1:0];
    word.keys = (IPV6_EN && family) ? keys6 : keys4;
    for (int i = 0; i < FANOUT; i++) begin
      word.child[i] = n.child[i] & {PTR_W{!n.leaf && (i <= int'(n.count))}};
      word.result[i] = n.result[i] & {ROUTE_W{i <= int'(n.count)}};
    end
    return word;
  endfunction

  // bit i: key i is stored and at or below k
  function automatic logic [WIDE_KEYS-1:0] keys_le(input wide_node_t n, input logic [KEY_W-1:0] k);
    logic [WIDE_KEYS-1:0] le;
    for (int i = 0; i < WIDE_KEYS; i++) le[i] = (i < n.count) && (n.key[i] <= k);
    return le;
  endfunction

  function automatic logic [WIDE_KEYS-1:0] keys_eq(input wide_node_t n, input logic [KEY_W-1:0] k);
    logic [WIDE_KEYS-1:0] eq;
    for (int i = 0; i < WIDE_KEYS; i++) eq[i] = (i < n.count) && (n.key[i] == k);
    return eq;
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] ones_count(input logic [WIDE_KEYS-1:0] bits);
    logic [SLOT_IDX_W-1:0] c;
    c = '0;
    for (int i = 0; i < WIDE_KEYS; i++) c = c + SLOT_IDX_W'(bits[i]);
    return c;
  endfunction

  // the bits where a span's first and last address differ, registered between the two halves
  function automatic span_diff_t span_diff(input logic [SPAN_W-1:0] lo, input logic [SPAN_W-1:0] hi,
                                           input logic family);
    span_diff_t d;
    logic [SPAN_W-1:0] last;
    last = hi - 1'b1;
    d.none = hi[SPAN_W-1];
    d.diff = lo[63:0] ^ last[63:0];
    if (!(IPV6_EN && family)) d.diff = {d.diff[31:0], 32'hffff_ffff};
    return d;
  endfunction

  function automatic span_cpl_t span_length(input span_diff_t d);
    span_cpl_t c;
    c.none = d.none;
    c.length = PLEN_W'(64);
    for (int i = 0; i < 64; i++) begin
      if (d.diff[i]) c.length = PLEN_W'(63 - i);
    end
    return c;
  endfunction

  // a result of this length, stored inside the span, covers all of it
  function automatic logic covers_span(input logic [PLEN_W-1:0] length, input span_cpl_t c);
    return !c.none && (length <= c.length);
  endfunction

  function automatic route_t longer(input route_t a, input route_t b);
    if (!a.valid) return b;
    if (!b.valid) return a;
    return (b.length > a.length) ? b : a;
  endfunction

  // e is the first address of a block of 2^(W - length)
  function automatic logic block_start(input logic [KEY_W-1:0] e, input logic [PLEN_W-1:0] length,
                                       input logic family);
    logic [63:0] low_bits;
    int width;
    logic hit;
    width = (IPV6_EN && family) ? 64 : 32;
    low_bits = e[63:0];
    hit = 1'b1;
    for (int i = 0; i < 64; i++) begin
      if ((i + int'(length) < width) && low_bits[i]) hit = 1'b0;
    end
    return hit;
  endfunction

  // key k goes in at position pos; slot pos is duplicated into pos and pos + 1
  function automatic wide_node_t insert_key(input wide_node_t n, input logic [SLOT_IDX_W-1:0] pos,
                                            input logic [KEY_W-1:0] k);
    wide_node_t r;
    r = n;
    for (int i = 0; i < WIDE_KEYS; i++) begin
      if (i == int'(pos)) r.key[i] = k;
      else if (i > int'(pos)) r.key[i] = n.key[i-1];
    end
    for (int i = 1; i < WIDE_SLOTS; i++) begin
      if (i > pos) begin
        r.child[i] = n.child[i-1];
        r.result[i] = n.result[i-1];
      end
    end
    r.count = n.count + 1'b1;
    return r;
  endfunction

  // key j goes out and slot j + 1 merges into slot j
  function automatic wide_node_t remove_key(input wide_node_t n, input logic [SLOT_IDX_W-1:0] j);
    wide_node_t r;
    r = n;
    for (int i = 0; i < WIDE_KEYS - 1; i++) begin
      if (i >= j) r.key[i] = n.key[i+1];
    end
    for (int i = 0; i < WIDE_SLOTS - 1; i++) begin
      if (i > j) begin
        r.child[i] = n.child[i+1];
        r.result[i] = n.result[i+1];
      end
    end
    r.count = n.count - 1'b1;
    return r;
  endfunction

  // r is absent or contains both e - 1 and e, so e is no boundary of it
  function automatic logic crosses_key(input route_t r, input logic [KEY_W-1:0] e, input logic family);
    return !r.valid || !block_start(e, r.length, family);
  endfunction

  // of two results that both cross a key, the shorter covers the intervals on both its sides
  function automatic logic right_is_shorter(input route_t left, input route_t right);
    return left.valid && (!right.valid || (right.length < left.length));
  endfunction

  // key j goes out, and slot j keeps the result of the left or of the right interval
  function automatic wide_node_t remove_endpoint(input wide_node_t n, input logic [SLOT_IDX_W-1:0] j,
                                                 input logic take_right);
    wide_node_t r;
    r = remove_key(n, j);
    if (take_right) r.result[slot_index(j)] = n.result[slot_index(j + 1'b1)];
    return r;
  endfunction

  function automatic wide_node_t split_left(input wide_node_t n, input logic family);
    wide_node_t r;
    int half;
    half = split_half(family);
    r = n;
    r.count = WIDE_COUNT_W'(half);
    for (int i = 0; i < WIDE_KEYS; i++) if (i >= half) r.key[i] = '0;
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      if (i > half) begin
        r.child[i] = '0;
        r.result[i] = '0;
      end
    end
    return r;
  endfunction

  function automatic wide_node_t split_right(input wide_node_t n, input logic family);
    wide_node_t r;
    int unsigned half;
    half = split_half(family);
    r = '{default: '0};
    r.leaf = n.leaf;
    r.height = n.height;
    r.count = n.count - WIDE_COUNT_W'(half + 1);
    for (int i = 0; i < WIDE_KEYS; i++) begin
      if (i + half + 1 < WIDE_KEYS) r.key[i] = n.key[i+half+1];
    end
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      if (i + half + 1 < WIDE_SLOTS) begin
        r.child[i] = n.child[i+half+1];
        r.result[i] = n.result[i+half+1];
      end
    end
    return r;
  endfunction

  // slots whose result covers the new span move up; the longest of them is returned in lifted
  function automatic wide_node_t lift_clear(input wide_node_t n, input span_cpl_t c, output route_t lifted);
    wide_node_t r;
    route_t [31:0] pick;
    r = n;
    pick = '0;
    for (int i = 0; i < WIDE_SLOTS; i++) begin
      if (i <= n.count && n.result[i].valid && covers_span(n.result[i].length, c)) begin
        pick[i] = n.result[i];
        r.result[i] = '0;
      end
    end
    // pairwise, so the depth is five compares rather than seventeen
    for (int step = 1; step < 32; step = step * 2) begin
      for (int i = 0; i + step < 32; i += 2 * step) pick[i] = longer(pick[i], pick[i+step]);
    end
    lifted = pick[0];
    return r;
  endfunction

endpackage
