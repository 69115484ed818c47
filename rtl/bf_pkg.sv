package bf_pkg;

  // build options
`ifdef BF_MINIMAL
  localparam bit MINIMAL = 1'b1;
`else
  localparam bit MINIMAL = 1'b0;
`endif
`ifdef BF_NO_IPV6
  localparam bit NO_IPV6 = 1'b1;
`else
  localparam bit NO_IPV6 = 1'b0;
`endif
`ifdef BF_NO_ACL
  localparam bit NO_ACL = 1'b1;
`else
  localparam bit NO_ACL = 1'b0;
`endif
`ifdef BF_NO_COORD
  localparam bit NO_COORD = 1'b1;
`else
  localparam bit NO_COORD = 1'b0;
`endif

  localparam bit IPV6_EN = !(MINIMAL || NO_IPV6);
  localparam bit ACL_EN = !(MINIMAL || NO_ACL);
  localparam bit COORD_EN = !(MINIMAL || NO_COORD);

  // the host tables come with IPv6, and without them IPv4 /32 routes stay in the tree
  localparam bit HOST_EN = IPV6_EN;

  // table sizes
`ifdef BF_REDUCED
  localparam bit REDUCED = 1'b1;
  localparam int VRF_IDX_W = 3;
  localparam int L1_NODES = 8;
  localparam int L2_NODES = 8;
  localparam int L3_NODES = 16;
  localparam int L4_NODES = 64;
  localparam int L5_NODES = 512;
  localparam int NH_IDX_W = 8;
  localparam int GROUP_IDX_W = 5;
  localparam int CQ_DEPTH = 512;
  localparam int GUARANTEED_DELETES = 4;
`else
  localparam bit REDUCED = 1'b0;
  localparam int VRF_IDX_W = 12;
  localparam int L1_NODES = 128;
  localparam int L2_NODES = 512;
  localparam int L3_NODES = 2048;
  localparam int L4_NODES = 16384;
  localparam int L5_NODES = 98304;
  localparam int NH_IDX_W = 16;
  localparam int GROUP_IDX_W = 12;
  localparam int CQ_DEPTH = 4096;
  localparam int GUARANTEED_DELETES = 64;
`endif

  localparam int LEVELS = 6;
  localparam int POOL_LEVELS = 5;
  localparam int ROOT_SLOTS = 4 << VRF_IDX_W;
  localparam int ROOT_ADDR_W = VRF_IDX_W + 2;

  // port field widths
  localparam int VRF_W = 12;
  localparam int TAG_W = 16;
  localparam int HASH_W = 32;
  localparam int PROTO_W = 8;
  localparam int L4PORT_W = 16;
  localparam int ADDR_W = 128;
  localparam int REQ_W = 384;
  localparam int RES_W = 128;
  localparam int FRAME_W = 64;
  localparam int TIME_W = 64;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;

  // keys
  localparam int KEY4_W = 33;
  localparam int KEY6_W = 65;
  localparam int KEY_W = KEY6_W;
  localparam int HALF_W = 33;
  localparam int LOW_W = 32;
  localparam int KEYS4 = 15;
  localparam int KEYS6 = 10;
  localparam int FANOUT = 16;
  localparam int COMPARATORS = IPV6_EN ? 20 : 15;
  localparam int KEY_FIELD_W = IPV6_EN ? KEYS6 * KEY6_W : KEYS4 * KEY4_W;

  // node pool
  localparam int PTR_W = 17;
  localparam int HEIGHT_W = 3;
  localparam int COUNT_W = 4;
  localparam int MAX_HEIGHT = 5;

  // route result
  localparam int NH_W = 16;
  localparam int GROUP_W = 12;
  localparam int PLEN_W = 7;
  localparam int ROUTE_W = 25;

  typedef struct packed {
    logic valid;
    logic ecmp;
    logic [NH_W-1:0] index;
    logic [PLEN_W-1:0] length;
  } route_t;

  // node word
  typedef struct packed {
    logic leaf;
    logic [HEIGHT_W-1:0] height;
    logic [COUNT_W-1:0] count;
  } node_header_t;

  localparam int HEADER_W = $bits(node_header_t);
  localparam int NODE_BITS = HEADER_W + KEY_FIELD_W + FANOUT * PTR_W + FANOUT * ROUTE_W;
  localparam int GRANULE_DATA_W = 64;
  localparam int GRANULE_CODE_W = 72;
  localparam int GRANULES = (NODE_BITS + GRANULE_DATA_W - 1) / GRANULE_DATA_W;
  localparam int NODE_DATA_W = GRANULES * GRANULE_DATA_W;
  localparam int NODE_CODE_W = GRANULES * GRANULE_CODE_W;
  localparam int NODE_PAD_W = NODE_DATA_W - NODE_BITS;

  typedef struct packed {
    logic [NODE_PAD_W-1:0] pad;
    route_t [FANOUT-1:0] result;
    logic [FANOUT-1:0][PTR_W-1:0] child;
    logic [KEY_FIELD_W-1:0] keys;
    node_header_t header;
  } node_t;

  // pool level sizes, index 0 is the root slot bank
  function automatic int level_nodes(input int level);
    case (level)
      0: return ROOT_SLOTS;
      1: return L1_NODES;
      2: return L2_NODES;
      3: return L3_NODES;
      4: return L4_NODES;
      default: return L5_NODES;
    endcase
  endfunction

  // A route delete copies at most four nodes a level: its two boundary paths and one sibling for
  // each endpoint it removes. A batch copies a node once at most, so half the level also suffices.
  function automatic int level_reserve(input int level);
    int copies;
    int half;
    copies = 4 * GUARANTEED_DELETES;
    half = (level_nodes(level) + 1) / 2;
    return (copies < half) ? copies : half;
  endfunction

  function automatic int level_addr_w(input int level);
    return $clog2(level_nodes(level));
  endfunction

  // secded granule widths for narrow tables
  localparam int NH_DATA_W = 32;
  localparam int NH_CODE_W = 39;
  localparam int MEMBER_DATA_W = 16;
  localparam int MEMBER_CODE_W = 22;
  localparam int SIZE_DATA_W = 8;
  localparam int SIZE_CODE_W = 13;
  localparam int MEMBERS = 64;
  localparam int MEMBER_IDX_W = 6;
  localparam int GROUP_WORD_W = SIZE_CODE_W + MEMBERS * MEMBER_CODE_W;
  localparam int NH_ENTRIES = 1 << NH_IDX_W;
  localparam int GROUP_ENTRIES = 1 << GROUP_IDX_W;

  // lookup request, port layout
  localparam int REQ_PAD_W = REQ_W - (TAG_W + VRF_W + 1 + PROTO_W + 2 * L4PORT_W + HASH_W + 2 * ADDR_W);

  typedef struct packed {
    logic [REQ_PAD_W-1:0] pad;
    logic [ADDR_W-1:0] dst_addr;
    logic [ADDR_W-1:0] src_addr;
    logic [HASH_W-1:0] flow_hash;
    logic [L4PORT_W-1:0] dst_port;
    logic [L4PORT_W-1:0] src_port;
    logic [PROTO_W-1:0] protocol;
    logic family;
    logic [VRF_W-1:0] vrf;
    logic [TAG_W-1:0] tag;
  } request_t;

  // result, port layout
  typedef enum logic [1:0] {
    ACL_PERMIT = 2'd0,
    ACL_DENY = 2'd1,
    ACL_REDIRECT = 2'd2
  } acl_action_e;

  typedef enum logic [1:0] {
    SRC_NONE = 2'd0,
    SRC_TREE = 2'd1,
    SRC_HOST_A = 2'd2,
    SRC_HOST_B = 2'd3
  } route_source_e;

  localparam int ACL_COUNT_W = 14;
  localparam int RES_PAD_W = RES_W - (TAG_W + 1 + 1 + 2 + ACL_COUNT_W + 1 + 1 + 2 + 8 + 1 + MEMBER_IDX_W + NH_W + NH_DATA_W);

  typedef struct packed {
    logic [RES_PAD_W-1:0] pad;
    logic [NH_DATA_W-1:0] nh_data;
    logic [NH_W-1:0] nh_index;
    logic [MEMBER_IDX_W-1:0] member;
    logic ecmp;
    logic [7:0] prefix_len;
    route_source_e source;
    logic route_hit;
    logic uncorrectable;
    logic [ACL_COUNT_W-1:0] acl_count;
    acl_action_e acl_action;
    logic acl_hit;
    logic epoch;
    logic [TAG_W-1:0] tag;
  } result_t;

  // pipeline token from the key stage
  typedef struct packed {
    logic valid;
    logic slot;
    logic probe;
    logic epoch;
    logic [VRF_W-1:0] vrf;
    logic family;
    logic [KEY_W-1:0] key;
    logic [TAG_W-1:0] tag;
    logic [HASH_W-1:0] hash;
  } token_t;

  // tree result into the next-hop stage
  typedef struct packed {
    logic valid;
    logic slot;
    logic probe;
    logic epoch;
    logic [TAG_W-1:0] tag;
    logic [HASH_W-1:0] hash;
    route_t route;
    logic uncorrectable;
  } tree_result_t;

  // host and acl results into the next-hop stage
  typedef struct packed {
    logic hit;
    logic uncorrectable;
    route_source_e source;
    logic [7:0] length;
    logic ecmp;
    logic [NH_W-1:0] index;
  } host_result_t;

  typedef struct packed {
    logic uncorrectable;
    logic hit;
    acl_action_e action;
    logic [ACL_COUNT_W-1:0] count;
    logic redirect_ecmp;
    logic [NH_W-1:0] redirect_index;
  } acl_result_t;

  // builder probe and its return
  typedef struct packed {
    logic valid;
    logic epoch;
    logic [VRF_W-1:0] vrf;
    logic family;
    logic [KEY_W-1:0] key;
  } probe_t;

  typedef struct packed {
    logic valid;
    logic [PTR_W-1:0] addr;
    node_t word;
    logic uncorrectable;
  } probe_return_t;

  // builder access to the next-hop and group tables in the slot
  typedef enum logic [1:0] {
    NH_OP_READ_NH = 2'd0,
    NH_OP_WRITE_NH = 2'd1,
    NH_OP_READ_GROUP = 2'd2,
    NH_OP_WRITE_GROUP = 2'd3
  } nh_op_e;

  typedef struct packed {
    logic valid;
    nh_op_e op;
    logic epoch;
    logic [NH_W-1:0] index;
    logic [NH_DATA_W-1:0] data;
    logic [6:0] size;
    logic [MEMBERS-1:0][MEMBER_DATA_W-1:0] members;
    // a write stored so that it reads uncorrectable, to copy an uncorrectable word
    logic poison;
  } nh_access_t;

  typedef struct packed {
    logic valid;
    logic uncorrectable;
    logic [NH_DATA_W-1:0] data;
    logic [6:0] size;
    logic [MEMBERS-1:0][MEMBER_DATA_W-1:0] members;
  } nh_return_t;

  // memory error report
  typedef struct packed {
    logic valid;
    logic [3:0] table_id;
    logic [27:0] addr;
  } mem_error_t;

  // words counted in one cycle: up to one per node bank, a group and a next-hop word, four host rows
  localparam int MEM_EVENTS_W = 3;
  localparam int NH_EVENTS_W = 2;
  localparam int HOST_EVENTS_W = 3;

  // range comparator write, or a copy of every range of the other epoch into this one
  typedef struct packed {
    logic valid;
    logic copy;
    logic epoch;
    logic dst;
    logic [4:0] index;
    logic [L4PORT_W-1:0] low;
    logic [L4PORT_W-1:0] high;
  } range_write_t;

  // route change from the record parser to the tree engine
  typedef struct packed {
    logic remove;
    logic [VRF_W-1:0] vrf;
    logic family;
    logic [KEY_W-1:0] low;
    logic [KEY_W-1:0] high;
    route_t result;
    route_t cover_result;
  } route_op_t;

  // builder write into one bank
  typedef struct packed {
    logic valid;
    logic [PTR_W-1:0] addr;
    node_t word;
  } node_write_t;

  // change records
  typedef enum logic [3:0] {
    REC_ROUTE_ADD = 4'h1,
    REC_ROUTE_DEL = 4'h2,
    REC_NH_SET = 4'h3,
    REC_GROUP_SET = 4'h4,
    REC_ACL_ADD = 4'h5,
    REC_ACL_DEL = 4'h6,
    REC_RANGE_SET = 4'h7,
    REC_TUPLE_SET = 4'h8,
    REC_DEFAULT_SET = 4'h9,
    REC_BATCH_END = 4'hf
  } record_kind_e;

  localparam int ROUTE_WORDS = 6;
  localparam int NH_SET_WORDS = 2;
  localparam int GROUP_SET_WORDS = 33;
  localparam int BATCH_END_WORDS = 2;
  localparam int BATCH_W = 16;

  typedef struct packed {
    record_kind_e kind;
    logic [5:0] words;
    logic [21:0] body;
  } record_head_t;

  typedef struct packed {
    logic family;
    logic [7:0] length;
    logic [0:0] reserved;
    logic [VRF_W-1:0] vrf;
  } route_head_t;

  typedef struct packed {
    logic valid;
    logic [PLEN_W-1:0] length;
    logic [6:0] reserved;
    logic ecmp;
    logic [NH_W-1:0] index;
  } route_word_t;

  // batch state and failure reasons
  typedef enum logic [2:0] {
    BATCH_IDLE = 3'd0,
    BATCH_BUILDING = 3'd1,
    BATCH_PREPARED = 3'd2,
    BATCH_FAILED = 3'd3,
    BATCH_DISCARDING = 3'd4,
    BATCH_REPLAY = 3'd5
  } batch_state_e;

  typedef enum logic [3:0] {
    FAIL_NONE = 4'd0,
    FAIL_POOL = 4'd1,
    FAIL_HEIGHT = 4'd2,
    FAIL_MALFORMED = 4'd3,
    FAIL_COUNT = 4'd4,
    FAIL_LOG = 4'd5,
    FAIL_UNCORRECTABLE = 4'd6,
    FAIL_CUCKOO = 4'd7,
    FAIL_CUCKOO_GROUP = 4'd8
  } fail_reason_e;

  // interrupts
  localparam int IRQ_PREPARED = 0;
  localparam int IRQ_FAILED = 1;
  localparam int IRQ_COMMIT = 2;
  localparam int IRQ_ABORT = 3;
  localparam int IRQ_LATE = 4;
  localparam int IRQ_VOTE_TIMEOUT = 5;
  localparam int IRQ_UNCORRECTABLE = 6;
  localparam int IRQ_PROTOCOL = 7;
  localparam int IRQ_ACK_TIMEOUT = 8;
  localparam int IRQ_RECOVERY_WAIT = 9;
  localparam int IRQ_OUT_OF_SYNC = 10;
  localparam int IRQ_W = 11;

  // frame kinds
  typedef enum logic [3:0] {
    FRM_PREPARE = 4'h1,
    FRM_VOTE = 4'h2,
    FRM_COMMIT = 4'h3,
    FRM_ABORT = 4'h4,
    FRM_STATUS_REQ = 4'h5,
    FRM_STATUS = 4'h6,
    FRM_ACK = 4'h7
  } frame_kind_e;

  localparam int CARD_W = 4;
  localparam int CARDS = 16;
  localparam int SEQ_W = 16;
  localparam int FRAME_BEATS = 5;

  typedef enum logic [1:0] {
    VOTE_NONE = 2'd0,
    VOTE_YES = 2'd1,
    VOTE_NACK = 2'd2
  } vote_e;

  typedef enum logic [1:0] {
    DECISION_NONE = 2'd0,
    DECISION_COMMIT = 2'd1,
    DECISION_ABORT = 2'd2,
    DECISION_LOST = 2'd3
  } decision_e;

  typedef struct packed {
    logic [BATCH_W-1:0] batch;
    batch_state_e state;
    vote_e vote;
    fail_reason_e reason;
    logic [BATCH_W-1:0] last_batch;
    decision_e last_decision;
    logic [20:0] reserved;
  } frame_info_t;

  typedef struct packed {
    logic [19:0] reserved;
    logic [SEQ_W-1:0] ack_seq;
    logic [SEQ_W-1:0] seq;
    logic [CARD_W-1:0] dst;
    logic [CARD_W-1:0] src;
    frame_kind_e kind;
  } frame_header_t;

  // beats in order: header, sender incarnation, receiver incarnation, info, time, then the crc beat
  typedef struct packed {
    logic [TIME_W-1:0] time_ns;
    frame_info_t info;
    logic [TIME_W-1:0] peer_incarnation;
    logic [TIME_W-1:0] incarnation;
    frame_header_t header;
  } frame_t;

  // host tables
`ifdef BF_REDUCED
  localparam int HOST_A_BUCKETS = 28;
  localparam int HOST_B_BUCKETS = 12;
`else
  localparam int HOST_A_BUCKETS = 5120;
  localparam int HOST_B_BUCKETS = 512;
`endif
  localparam int HOST_ENTRIES = 4;
  localparam int HOST_BOUND = 32;
  localparam int HOST_B_LIMIT = 8;
  localparam int HOST_HASH_LATENCY = 2;
  localparam int HOST_DATA_W = 1 + NH_W;
  localparam int HOST_A_KEY_W = VRF_IDX_W + 1 + ADDR_W;
  localparam int HOST_B_KEY_W = VRF_IDX_W + ADDR_W + PLEN_W;
  localparam int HOST_A_ROW_W = HOST_ENTRIES * (HOST_A_KEY_W + 2 * (HOST_DATA_W + 1));
  localparam int HOST_B_ROW_W = HOST_ENTRIES * (HOST_B_KEY_W + 2 * (HOST_DATA_W + 1));
  localparam int HOST_A_BUCKET_W = $clog2(HOST_A_BUCKETS);
  localparam int HOST_B_BUCKET_W = $clog2(HOST_B_BUCKETS);
  localparam logic [3:0] TABLE_HOST_A = 4'd8;
  localparam logic [3:0] TABLE_HOST_B = 4'd9;
  localparam int HOST_HASH_W = 24;
  localparam int HOST_KEY_MAX_W = (HOST_A_KEY_W > HOST_B_KEY_W) ? HOST_A_KEY_W : HOST_B_KEY_W;
  localparam logic [63:0] HOST_A_SEED = 64'h3C6E_F372_FE94_F82B;
  localparam logic [63:0] HOST_B_SEED = 64'hA54F_F53A_5F1D_36F1;

  // Each way hashes a key by a fixed random GF(2) matrix, one row per hash bit, and takes the
  // bucket as (hash * buckets) >> 24. The rows come from a 64-bit mixing function.
  function automatic logic [63:0] host_mix(input logic [63:0] value);
    logic [63:0] x;
    x = value;
    x = x ^ (x >> 30);
    x = x * 64'hBF58476D1CE4E5B9;
    x = x ^ (x >> 27);
    x = x * 64'h94D049BB133111EB;
    x = x ^ (x >> 31);
    return x;
  endfunction

  function automatic logic [HOST_KEY_MAX_W-1:0] host_matrix_row(input logic [63:0] seed, input int way,
                                                                input int index);
    logic [HOST_KEY_MAX_W-1:0] row;
    logic [63:0] word;
    word = '0;
    for (int i = 0; i < HOST_KEY_MAX_W; i++) begin
      if (i % 64 == 0) begin
        word = host_mix(seed ^ (64'(way) * 64'd1000003 + 64'(index) * 64'd1009 + 64'(i / 64) + 64'd1));
      end
      row[i] = word[i%64];
    end
    return row;
  endfunction

  function automatic int host_bucket(input logic [HOST_KEY_MAX_W-1:0] key, input logic [63:0] seed,
                                     input int way, input int buckets);
    logic [HOST_HASH_W-1:0] hash;
    logic [63:0] product;
    for (int j = 0; j < HOST_HASH_W; j++) begin
      hash[j] = ^(key & host_matrix_row(seed, way, j));
    end
    product = 64'(hash) * 64'(buckets);
    return int'(product >> HOST_HASH_W);
  endfunction

  // builder access to the host rows, one port per way, and the hash of an installer key
  typedef struct packed {
    logic [1:0] valid;
    logic [1:0] write;
    logic [1:0][HOST_A_BUCKET_W-1:0] bucket;
    logic [1:0][HOST_A_ROW_W-1:0] row;
    logic [HOST_A_KEY_W-1:0] hash_key;
  } host_a_access_t;

  typedef struct packed {
    logic [1:0] done;
    logic [1:0] return_valid;
    logic [1:0][HOST_A_ROW_W-1:0] row;
    logic [1:0] uncorrectable;
    logic [1:0][HOST_A_BUCKET_W-1:0] hash_bucket;
  } host_a_return_t;

  typedef struct packed {
    logic [1:0] valid;
    logic [1:0] write;
    logic [1:0][HOST_B_BUCKET_W-1:0] bucket;
    logic [1:0][HOST_B_ROW_W-1:0] row;
    logic [HOST_B_KEY_W-1:0] hash_key;
  } host_b_access_t;

  typedef struct packed {
    logic [1:0] done;
    logic [1:0] return_valid;
    logic [1:0][HOST_B_ROW_W-1:0] row;
    logic [1:0] uncorrectable;
    logic [1:0][HOST_B_BUCKET_W-1:0] hash_bucket;
  } host_b_return_t;

  // acl stage
`ifdef BF_REDUCED
  localparam int ACL_BUCKETS = 10;
`else
  localparam int ACL_BUCKETS = 160;
`endif
  localparam int ACL_TUPLES = 16;
  localparam int ACL_TUPLE_W = 4;
  localparam int ACL_WAYS = 2;
  localparam int ACL_SLOTS = 4;
  localparam int ACL_RANGES = 32;
  localparam int ACL_LABEL_W = 5;
  localparam int ACL_BUCKET_W = $clog2(ACL_BUCKETS);
  localparam int ACL_PRIORITY_W = 14;
  localparam int ACL_HASH_W = 16;
  localparam int ACL_ENTRY_COUNT_W = $clog2(ACL_WAYS * ACL_BUCKETS * ACL_SLOTS + 1);
  localparam int ACL_EVENTS_W = $clog2(ACL_TUPLES * ACL_WAYS + 1);

  typedef enum logic [1:0] {
    PORT_ANY = 2'd0,
    PORT_EXACT = 2'd1,
    PORT_RANGE = 2'd2
  } acl_port_mode_e;

  typedef struct packed {
    logic [VRF_W-1:0] vrf;
    logic [ADDR_W-1:0] src_addr;
    logic [ADDR_W-1:0] dst_addr;
    logic [PROTO_W-1:0] protocol;
    logic [L4PORT_W-1:0] src_port;
    logic [L4PORT_W-1:0] dst_port;
  } acl_key_t;

  typedef struct packed {
    acl_action_e action;
    logic [ACL_COUNT_W-1:0] count;
    logic redirect_ecmp;
    logic [NH_W-1:0] redirect_index;
  } acl_action_t;

  typedef struct packed {
    logic valid;
    logic [ACL_PRIORITY_W-1:0] rule_priority;
    acl_action_t action;
  } acl_half_t;

  // one key and a half per epoch, indexed by epoch
  typedef struct packed {
    acl_half_t [1:0] half;
    acl_key_t key;
  } acl_entry_t;

  localparam int ACL_ROW_BITS = ACL_SLOTS * $bits(acl_entry_t);
  localparam int ACL_GRANULES = (ACL_ROW_BITS + GRANULE_DATA_W - 1) / GRANULE_DATA_W;
  localparam int ACL_ROW_DATA_W = ACL_GRANULES * GRANULE_DATA_W;
  localparam int ACL_ROW_CODE_W = ACL_GRANULES * GRANULE_CODE_W;

  typedef struct packed {
    logic [ACL_ROW_DATA_W-ACL_ROW_BITS-1:0] pad;
    acl_entry_t [ACL_SLOTS-1:0] entry;
  } acl_row_t;

  typedef struct packed {
    logic family;
    logic vrf_exact;
    logic protocol_exact;
    acl_port_mode_e src_port_mode;
    acl_port_mode_e dst_port_mode;
    logic [7:0] src_length;
    logic [7:0] dst_length;
    logic [ACL_RANGES-1:0] src_ranges;
    logic [ACL_RANGES-1:0] dst_ranges;
  } acl_tuple_t;

  // builder write of a shadow descriptor or default action, or a copy of the other epoch's
  typedef struct packed {
    logic tuple_valid;
    logic default_valid;
    logic copy;
    logic epoch;
    logic [ACL_TUPLE_W-1:0] tuple;
    acl_tuple_t descriptor;
    acl_action_t default_action;
  } acl_reg_write_t;

  // builder bucket access in the slot, one per way bank
  typedef struct packed {
    logic valid;
    logic write;
    logic [ACL_TUPLE_W-1:0] tuple;
    logic [ACL_BUCKET_W-1:0] bucket;
    acl_row_t row;
  } acl_access_t;

  typedef struct packed {
    logic valid;
    logic uncorrectable;
    acl_row_t row;
  } acl_return_t;

  localparam int ACL_ADD_WORDS = 12;
  localparam int ACL_DEL_WORDS = 11;
  localparam int RANGE_SET_WORDS = 2;
  localparam int TUPLE_SET_WORDS = 4;
  localparam int DEFAULT_SET_WORDS = 2;

  // host route from the record parser to the installers
  typedef struct packed {
    logic remove;
    logic table_b;
    logic [VRF_IDX_W-1:0] vrf;
    logic family;
    logic [ADDR_W-1:0] addr;
    logic [PLEN_W-1:0] length;
    logic ecmp;
    logic [NH_W-1:0] index;
  } host_op_t;

  // slot schedule
  localparam int FRAME_CYCLES = 16;
  localparam int SLOT_CYCLE = 15;
  localparam int LATENCY = 30;
  localparam int LEVEL_CYCLES = 4;

endpackage
