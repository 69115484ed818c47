package bf_model_pkg;
  import bf_pkg::*;

  // check accounting
  int unsigned check_count;
  int unsigned error_count;
  int unsigned error_print_limit = 40;
  int unsigned cover_hits[string];

  function automatic void check(bit ok, string what);
    check_count++;
    if (!ok) begin
      error_count++;
      if (error_count <= error_print_limit) $display("ERROR t=%0t %s", $time, what);
    end
  endfunction

  // per-cycle protocol checks, counted apart so they do not make up a test's minimum
  int unsigned cycle_check_count;

  function automatic void cycle_check(bit ok, string what);
    cycle_check_count++;
    if (!ok) check(1'b0, what);
  endfunction

  function automatic void note(string what);
    $display("NOTE t=%0t %s", $time, what);
  endfunction

  function automatic void cover_hit(string name);
    if (cover_hits.exists(name)) cover_hits[name]++;
    else cover_hits[name] = 1;
  endfunction

  function automatic int cover_count(string name);
    return cover_hits.exists(name) ? int'(cover_hits[name]) : 0;
  endfunction

  function automatic void cover_report();
    foreach (cover_hits[name]) $display("COVER %s %0d", name, cover_hits[name]);
  endfunction

  // port timing of the interface specification, kept apart from the design package
  localparam int SPEC_LATENCY = 30;
  localparam int SPEC_FRAME_CYCLES = 16;
  localparam int SPEC_SLOT_CYCLE = 15;
  localparam int SPEC_ROOT_SLOTS = REDUCED ? 32 : 16384;

  // index masks of the build
  localparam int VRF_MASK = (1 << VRF_IDX_W) - 1;
  localparam int NH_MASK = (1 << NH_IDX_W) - 1;
  localparam int GROUP_MASK = (1 << GROUP_IDX_W) - 1;

  // chassis time
  longint unsigned time_base = 64'd1_000_000;

  function automatic longint unsigned chassis_time_at(longint now);
    return time_base + longint'((now * 1739 + 500) / 1000);
  endfunction

  // secded
  function automatic int secded_check_bits(int k);
    case (k)
      64: return 7;
      32: return 6;
      16: return 5;
      default: return 4;
    endcase
  endfunction

  function automatic bit [71:0] secded_encode(bit [63:0] data, int k);
    int r;
    int d;
    bit parity;
    bit [71:0] code;
    r = secded_check_bits(k);
    code = '0;
    d = 0;
    for (int p = 1; p <= k + r; p++) begin
      if ((p & (p - 1)) != 0) begin
        code[p] = data[d];
        d++;
      end
    end
    for (int j = 0; j < r; j++) begin
      bit c;
      c = 1'b0;
      for (int p = 1; p <= k + r; p++)
        if (((p & (p - 1)) != 0) && (((p >> j) & 1) != 0)) c ^= code[p];
      code[1 << j] = c;
    end
    parity = 1'b0;
    for (int p = 1; p <= k + r; p++) parity ^= code[p];
    code[0] = parity;
    return code;
  endfunction

  // returns 0 clean, 1 corrected, 2 uncorrectable
  function automatic int secded_decode(bit [71:0] code, int k, output bit [63:0] data);
    int r;
    int syndrome;
    int d;
    int status;
    bit overall;
    r = secded_check_bits(k);
    syndrome = 0;
    overall = 1'b0;
    for (int p = 0; p <= k + r; p++) begin
      overall ^= code[p];
      if (p != 0 && code[p]) syndrome ^= p;
    end
    if (syndrome == 0 && !overall) status = 0;
    else if (overall) begin
      if (syndrome > k + r) status = 2;
      else begin
        status = 1;
        if (syndrome != 0) code[syndrome] = ~code[syndrome];
      end
    end else status = 2;
    data = '0;
    d = 0;
    for (int p = 1; p <= k + r; p++) begin
      if ((p & (p - 1)) != 0) begin
        data[d] = code[p];
        d++;
      end
    end
    return status;
  endfunction

  function automatic bit [NODE_CODE_W-1:0] node_encode(node_t node);
    bit [NODE_DATA_W-1:0] data;
    bit [NODE_CODE_W-1:0] code;
    bit [71:0] granule;
    data = node;
    for (int g = 0; g < GRANULES; g++) begin
      granule = secded_encode(data[64*g +: 64], 64);
      code[72*g +: 72] = granule;
    end
    return code;
  endfunction

  // worst status over the granules
  function automatic int node_decode(bit [NODE_CODE_W-1:0] code, output node_t node);
    bit [NODE_DATA_W-1:0] data;
    bit [63:0] granule;
    int status;
    int worst;
    worst = 0;
    for (int g = 0; g < GRANULES; g++) begin
      status = secded_decode(code[72*g +: 72], 64, granule);
      data[64*g +: 64] = granule;
      if (status > worst) worst = status;
    end
    node = node_t'(data);
    return worst;
  endfunction

  typedef bit [MEMBERS-1:0][MEMBER_DATA_W-1:0] members_t;

  function automatic bit [GROUP_WORD_W-1:0] group_encode(int size, members_t members);
    bit [GROUP_WORD_W-1:0] word;
    bit [71:0] code;
    code = secded_encode({57'b0, 7'(size)}, 8);
    word = '0;
    word[12:0] = code[12:0];
    for (int m = 0; m < MEMBERS; m++) begin
      code = secded_encode({48'b0, members[m]}, 16);
      word[13 + 22*m +: 22] = code[21:0];
    end
    return word;
  endfunction

  function automatic bit [NH_CODE_W-1:0] nh_encode(bit [31:0] data);
    bit [71:0] code;
    code = secded_encode({32'b0, data}, 32);
    return code[NH_CODE_W-1:0];
  endfunction

  // crc-32, reflected, over bytes least significant first
  function automatic bit [31:0] crc32_update(bit [31:0] crc, bit [7:0] value);
    crc ^= {24'b0, value};
    for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
    return crc;
  endfunction

  typedef bit [63:0] beats_t[6];

  function automatic bit [31:0] frame_crc(beats_t beats);
    bit [31:0] crc;
    crc = 32'hFFFFFFFF;
    for (int k = 0; k < FRAME_BEATS; k++)
      for (int b = 0; b < 8; b++) crc = crc32_update(crc, beats[k][8*b +: 8]);
    return ~crc;
  endfunction

  function automatic void frame_pack(frame_t frame, output beats_t beats);
    bit [FRAME_BEATS*64-1:0] flat;
    flat = frame;
    for (int k = 0; k < FRAME_BEATS; k++) beats[k] = flat[64*k +: 64];
    beats[5] = {32'b0, frame_crc(beats)};
  endfunction

  function automatic frame_t frame_unpack(beats_t beats);
    bit [FRAME_BEATS*64-1:0] flat;
    for (int k = 0; k < FRAME_BEATS; k++) flat[64*k +: 64] = beats[k];
    return frame_t'(flat);
  endfunction

  // prefixes
  typedef struct {
    bit [VRF_W-1:0] vrf;
    bit family;
    bit [127:0] addr;
    int len;
    bit ecmp;
    bit [NH_W-1:0] index;
  } prefix_s;

  typedef struct packed {
    bit [6:0] size;
    members_t members;
  } group_s;

  function automatic int family_width(bit family);
    return family ? 64 : 32;
  endfunction

  // search key, the extra bit included
  function automatic bit [65:0] address_key(bit family, bit [127:0] addr);
    return family ? {2'b0, addr[127:64]} : {34'b0, addr[31:0]};
  endfunction

  function automatic bit [127:0] key_address(bit family, bit [65:0] key);
    return family ? {key[63:0], 64'b0} : {96'b0, key[31:0]};
  endfunction

  function automatic bit [65:0] prefix_low(prefix_s p);
    return address_key(p.family, p.addr);
  endfunction

  function automatic bit [65:0] prefix_high(prefix_s p);
    return prefix_low(p) + (66'd1 << (family_width(p.family) - p.len));
  endfunction

  function automatic bit [127:0] prefix_clean(bit family, bit [127:0] addr, int len);
    bit [65:0] key;
    bit [65:0] span;
    bit [128:0] keep;
    if (family && len > 64) begin
      keep = ~((129'd1 << (128 - len)) - 1);
      return addr & keep[127:0];
    end
    key = address_key(family, addr);
    span = (66'd1 << (family_width(family) - len)) - 1;
    key &= ~span;
    return key_address(family, key);
  endfunction

  function automatic bit prefix_holds(prefix_s p, bit [127:0] addr);
    bit [128:0] differ;
    if (!p.family) differ = {97'b0, addr[31:0] ^ p.addr[31:0]} >> (32 - p.len);
    else differ = {1'b0, addr ^ p.addr} >> (128 - p.len);
    return differ == '0;
  endfunction

  // IPv4 /32 and IPv6 /65 to /128 are held in the host tables where the build has them
  function automatic bit is_host_route(prefix_s p);
    return HOST_EN && (p.family ? p.len > 64 : p.len == 32);
  endfunction

  // result source: 1 tree, 2 host table A, 3 host table B
  function automatic int route_source(prefix_s p);
    if (!is_host_route(p)) return 1;
    return (p.family && p.len < 128) ? 3 : 2;
  endfunction

  function automatic bit prefix_contains(prefix_s outer, prefix_s inner);
    return outer.vrf == inner.vrf && outer.family == inner.family && outer.len <= inner.len &&
           prefix_low(outer) <= prefix_low(inner) && prefix_high(inner) <= prefix_high(outer);
  endfunction

  function automatic string prefix_text(prefix_s p);
    return $sformatf("vrf %0d %s %h/%0d -> %s %0d", p.vrf, p.family ? "v6" : "v4",
                     p.family ? p.addr : {96'b0, p.addr[31:0]}, p.len, p.ecmp ? "group" : "nh", p.index);
  endfunction

  // acl rules, ranges, descriptors and default action of one epoch
  localparam int TUPLES = 16;
  localparam int PORT_RANGES = 32;
  localparam int RULE_WAYS = 2;
  localparam int RULE_BUCKET_ENTRIES = 4;
  localparam int RULE_BUCKETS = REDUCED ? 10 : 160;
  localparam int ACL_PORT_ANY = 0;
  localparam int ACL_PORT_EXACT = 1;
  localparam int ACL_PORT_RANGE = 2;
  localparam int ACL_DO_PERMIT = 0;
  localparam int ACL_DO_DENY = 1;
  localparam int ACL_DO_REDIRECT = 2;
  localparam bit [15:0] ACL_POLY[RULE_WAYS] = '{16'h8BB7, 16'hC867};

  typedef struct {
    bit family;
    bit vrf_exact;
    bit protocol_exact;
    int src_mode;
    int dst_mode;
    int src_len;
    int dst_len;
    bit [31:0] src_enable;
    bit [31:0] dst_enable;
  } acl_tuple_s;

  typedef struct {
    int action;
    bit ecmp;
    bit [15:0] index;
    bit [13:0] count;
  } acl_action_s;

  typedef struct packed {
    bit [11:0] vrf;
    bit [7:0] protocol;
    bit [15:0] src_port;
    bit [15:0] dst_port;
    bit [127:0] src_addr;
    bit [127:0] dst_addr;
  } acl_key_s;

  typedef struct {
    acl_key_s key;
    int rank;
    acl_action_s action;
  } acl_rule_s;

  // the len most significant bits of the family's address, every other bit 0
  function automatic bit [127:0] acl_prefix(bit family, bit [127:0] addr, int len);
    bit [128:0] keep;
    if (!family) begin
      keep = ~((129'd1 << (32 - len)) - 1);
      return {96'b0, addr[31:0] & keep[31:0]};
    end
    keep = ~((129'd1 << (128 - len)) - 1);
    return addr & keep[127:0];
  endfunction

  function automatic bit [31:0] acl_fold(bit [127:0] addr);
    return addr[31:0] ^ addr[63:32] ^ addr[95:64] ^ addr[127:96];
  endfunction

  function automatic bit [15:0] acl_crc(bit [115:0] text, bit [15:0] poly);
    bit [15:0] crc;
    crc = '0;
    for (int i = 115; i >= 0; i--) begin
      bit out;
      out = crc[15];
      crc = crc << 1;
      if (text[i] != out) crc ^= poly;
    end
    return crc;
  endfunction

  function automatic int acl_bucket(acl_key_s key, int way);
    bit [115:0] text;
    bit [31:0] product;
    text = {key.vrf, key.protocol, key.src_port, key.dst_port, acl_fold(key.src_addr), acl_fold(key.dst_addr)};
    product = 32'(acl_crc(text, ACL_POLY[way])) * 32'(RULE_BUCKETS);
    return int'(product >> 16);
  endfunction

  function automatic string acl_key_text(acl_key_s k);
    return $sformatf("vrf %0d proto %0d ports %0d/%0d src %h dst %h", k.vrf, k.protocol, k.src_port, k.dst_port,
                     k.src_addr, k.dst_addr);
  endfunction

  // the address ACL rows have in CORR_WHERE
  function automatic int acl_row_id(int tuple, int way, int bucket);
    return (tuple << 9) | (way << 8) | bucket;
  endfunction

  class bf_acl;
    bit [15:0] range_low[2][PORT_RANGES];
    bit [15:0] range_high[2][PORT_RANGES];
    acl_tuple_s tuples[TUPLES];
    acl_action_s default_action;
    acl_rule_s rules[TUPLES][$];

    // state after reset
    function new();
      for (int side = 0; side < 2; side++)
        for (int r = 0; r < PORT_RANGES; r++) begin
          range_low[side][r] = 16'hFFFF;
          range_high[side][r] = 16'h0;
        end
      foreach (tuples[t]) tuples[t] = '{default: 0};
      default_action = '{default: 0};
    endfunction

    function bf_acl copy();
      bf_acl other;
      other = new();
      other.range_low = range_low;
      other.range_high = range_high;
      other.tuples = tuples;
      other.default_action = default_action;
      foreach (rules[t]) other.rules[t] = rules[t];
      return other;
    endfunction

    // side 0 source, 1 destination
    function int label(int side, bit [31:0] enable, bit [15:0] port);
      for (int r = 0; r < PORT_RANGES; r++)
        if (enable[r] && range_low[side][r] <= port && port <= range_high[side][r]) return r;
      return -1;
    endfunction

    function bit port_key(int side, int mode, bit [31:0] enable, bit [15:0] port, output bit [15:0] value);
      int found;
      value = '0;
      if (mode == ACL_PORT_EXACT) value = port;
      if (mode == ACL_PORT_RANGE) begin
        found = label(side, enable, port);
        if (found < 0) return 1'b0;
        value = 16'(found);
      end
      return 1'b1;
    endfunction

    // a request's key in a tuple, 0 where the tuple cannot match it
    function bit request_key(int t, request_t q, output acl_key_s key);
      acl_tuple_s d;
      d = tuples[t];
      key = '{default: 0};
      if (q.family != d.family) return 1'b0;
      if (!port_key(0, d.src_mode, d.src_enable, q.src_port, key.src_port)) return 1'b0;
      if (!port_key(1, d.dst_mode, d.dst_enable, q.dst_port, key.dst_port)) return 1'b0;
      key.vrf = d.vrf_exact ? 12'(q.vrf) : 12'b0;
      key.protocol = d.protocol_exact ? q.protocol : 8'b0;
      key.src_addr = acl_prefix(d.family, q.src_addr, d.src_len);
      key.dst_addr = acl_prefix(d.family, q.dst_addr, d.dst_len);
      return 1'b1;
    endfunction

    function int find(int t, acl_key_s key);
      for (int i = 0; i < rules[t].size(); i++) if (rules[t][i].key == key) return i;
      return -1;
    endfunction

    // linear search, highest priority first and the lower tuple on a tie
    function bit search(request_t q, output acl_action_s action, output int tuple);
      int best;
      best = -1;
      tuple = -1;
      action = default_action;
      for (int t = 0; t < TUPLES; t++) begin
        acl_key_s key;
        int at;
        if (rules[t].size() == 0 || !request_key(t, q, key)) continue;
        at = find(t, key);
        if (at >= 0 && rules[t][at].rank > best) begin
          best = rules[t][at].rank;
          action = rules[t][at].action;
          tuple = t;
        end
      end
      return tuple >= 0;
    endfunction

    function void add(int t, acl_rule_s rule);
      int at;
      at = find(t, rule.key);
      if (at >= 0) rules[t][at] = rule;
      else rules[t].push_back(rule);
    endfunction

    function void remove(int t, acl_key_s key);
      int at;
      at = find(t, key);
      if (at >= 0) rules[t].delete(at);
    endfunction

    // two enabled ranges of one port that share a port
    function bit overlapping();
      foreach (tuples[t])
        for (int side = 0; side < 2; side++) begin
          bit [31:0] enable;
          enable = side ? tuples[t].dst_enable : tuples[t].src_enable;
          for (int a = 0; a < PORT_RANGES; a++)
            for (int b = a + 1; b < PORT_RANGES; b++)
              if (enable[a] && enable[b] && range_low[side][a] <= range_high[side][a] &&
                  range_low[side][b] <= range_high[side][b] && range_low[side][a] <= range_high[side][b] &&
                  range_low[side][b] <= range_high[side][a])
                return 1'b1;
        end
      return 1'b0;
    endfunction

    // the rows a lookup reads, as tuple, way and bucket
    function void rows_read(request_t q, ref int rows[$]);
      rows.delete();
      for (int t = 0; t < TUPLES; t++) begin
        acl_key_s key;
        if (!request_key(t, q, key)) continue;
        for (int w = 0; w < RULE_WAYS; w++) rows.push_back(acl_row_id(t, w, acl_bucket(key, w)));
      end
    endfunction
  endclass

  // tables of one epoch
  class bf_tables;
    prefix_s prefixes[$];
    bit [31:0] nh[int];
    group_s groups[int];
    bf_acl acl;

    // prefixes held, so that a bulk load need not scan the list for every new prefix
    bit held[string];

    // positions in the list by VRF and family, longest prefix first, rebuilt after a change
    int by_space[int][$];
    bit spaces_stale = 1'b1;
    int spaces_size = -1;

    function new();
      acl = new();
    endfunction

    function bf_tables copy();
      bf_tables other;
      other = new();
      other.prefixes = prefixes;
      other.held = held;
      other.acl = acl.copy();
      foreach (nh[i]) other.nh[i] = nh[i];
      foreach (groups[i]) other.groups[i] = groups[i];
      return other;
    endfunction

    static function string held_key(bit [VRF_W-1:0] vrf, bit family, bit [127:0] addr, int len);
      return $sformatf("%0d %0d %0d %h", vrf & VRF_MASK, family, len, prefix_clean(family, addr, len));
    endfunction

    static function int space(bit [VRF_W-1:0] vrf, bit family);
      return (int'(vrf & VRF_MASK) << 1) | int'(family);
    endfunction

    // a scan of one space stops at its first hit, which is then the longest match
    function void index_spaces();
      int by_length[129][$];
      if (!spaces_stale && spaces_size == prefixes.size()) return;
      by_space.delete();
      foreach (prefixes[i]) by_length[prefixes[i].len].push_back(i);
      for (int len = 128; len >= 0; len--)
        for (int k = 0; k < by_length[len].size(); k++)
          by_space[space(prefixes[by_length[len][k]].vrf, prefixes[by_length[len][k]].family)].push_back(by_length[len][k]);
      spaces_stale = 1'b0;
      spaces_size = prefixes.size();
    endfunction

    function int find(bit [VRF_W-1:0] vrf, bit family, bit [127:0] addr, int len);
      bit [VRF_W-1:0] index;
      index = vrf & VRF_MASK;
      // the list may have been changed around add and remove, so trust the index only while the sizes agree
      if (held.num() == prefixes.size() && !held.exists(held_key(vrf, family, addr, len))) return -1;
      foreach (prefixes[i])
        if (prefixes[i].vrf == index && prefixes[i].family == family && prefixes[i].len == len &&
            prefix_clean(family, prefixes[i].addr, len) == prefix_clean(family, addr, len))
          return i;
      return -1;
    endfunction

    function void add(prefix_s p);
      int at;
      p.vrf = p.vrf & VRF_MASK;
      p.addr = prefix_clean(p.family, p.addr, p.len);
      at = find(p.vrf, p.family, p.addr, p.len);
      spaces_stale = 1'b1;
      if (at >= 0) prefixes[at] = p;
      else begin
        if (held.num() == prefixes.size()) held[held_key(p.vrf, p.family, p.addr, p.len)] = 1'b1;
        prefixes.push_back(p);
      end
    endfunction

    function void remove(bit [VRF_W-1:0] vrf, bit family, bit [127:0] addr, int len);
      int at;
      at = find(vrf, family, addr, len);
      if (at >= 0) begin
        spaces_stale = 1'b1;
        if (held.num() == prefixes.size()) held.delete(held_key(vrf, family, addr, len));
        prefixes.delete(at);
      end
    endfunction

    // linear longest match, over the tree's routes alone if asked
    function int match(bit [VRF_W-1:0] vrf, bit family, bit [65:0] key, bit tree_only = 1'b0);
      int s;
      index_spaces();
      s = space(vrf, family);
      if (!by_space.exists(s)) return -1;
      for (int k = 0; k < by_space[s].size(); k++) begin
        int i;
        i = by_space[s][k];
        if (tree_only && is_host_route(prefixes[i])) continue;
        if (prefix_low(prefixes[i]) <= key && key < prefix_high(prefixes[i])) return i;
      end
      return -1;
    endfunction

    // linear longest match on the whole address, host routes included
    function int longest(bit [VRF_W-1:0] vrf, bit family, bit [127:0] addr);
      int s;
      index_spaces();
      s = space(vrf, family);
      if (!by_space.exists(s)) return -1;
      for (int k = 0; k < by_space[s].size(); k++) if (prefix_holds(prefixes[by_space[s][k]], addr)) return by_space[s][k];
      return -1;
    endfunction

    // longest prefix strictly containing p
    function int cover_of(prefix_s p);
      int s;
      prefix_s q;
      q = p;
      q.vrf = p.vrf & VRF_MASK;
      index_spaces();
      s = space(q.vrf, q.family);
      if (!by_space.exists(s)) return -1;
      for (int k = 0; k < by_space[s].size(); k++)
        if (prefixes[by_space[s][k]].len < q.len && prefix_contains(prefixes[by_space[s][k]], q)) return by_space[s][k];
      return -1;
    endfunction

    function int count(bit [VRF_W-1:0] vrf, bit family);
      index_spaces();
      return by_space.exists(space(vrf, family)) ? by_space[space(vrf, family)].size() : 0;
    endfunction
  endclass

  // tree image for the backdoor
  class bf_tree_node;
    bit leaf;
    bit [65:0] low;
    bit [65:0] high;
    bit [65:0] slot_low[$];
    bit [65:0] slot_high[$];
    bf_tree_node children[$];
    int level;
    int addr;
  endclass

  class bf_tree_image;
    node_t nodes[longint];
    int used[POOL_LEVELS+1][int];
    int height[int];
    string error;
    bit placed;
    int leaf_fill_min;
    int leaf_fill_max;
    int narrow_root;
    bit narrow;

    function new();
      placed = 1'b1;
      leaf_fill_min = 2;
      leaf_fill_max = 3;
      narrow_root = -1;
      narrow = 1'b0;
    endfunction

    static function longint node_key(int level, int addr);
      return (longint'(level) << 32) | longint'(addr);
    endfunction

    static function int root_addr(bit epoch, int vrf, bit family);
      return (int'(epoch) << (VRF_IDX_W + 1)) | ((vrf & VRF_MASK) << 1) | int'(family);
    endfunction

    function int allocate(int level);
      int size;
      int start;
      size = level_nodes(level);
      if (used[level].num() >= size) return -1;
      start = $urandom_range(size - 1);
      for (int k = 0; k < size; k++) begin
        int addr;
        addr = (start + k) % size;
        if (!used[level].exists(addr)) begin
          used[level][addr] = 1;
          return addr;
        end
      end
      return -1;
    endfunction

    function route_t slot_result(bf_tables t, int members[$], bit [65:0] node_low, bit [65:0] node_high,
                                 bit [65:0] slot_low, bit [65:0] slot_high, bit leaf);
      route_t best;
      best = '0;
      if (!placed && !leaf) return best;
      foreach (members[i]) begin
        prefix_s p;
        bit [65:0] low;
        bit [65:0] high;
        p = t.prefixes[members[i]];
        low = prefix_low(p);
        high = prefix_high(p);
        if (low <= slot_low && slot_high <= high) begin
          if (placed && low <= node_low && node_high <= high) continue;
          if (!best.valid || p.len > int'(best.length)) begin
            best.valid = 1'b1;
            best.ecmp = p.ecmp;
            best.index = p.index;
            best.length = PLEN_W'(p.len);
          end
        end
      end
      return best;
    endfunction

    function int chunk(int remaining, int max_children);
      int size;
      if (narrow) size = $urandom_range(leaf_fill_max, leaf_fill_min);
      else size = $urandom_range(max_children, (max_children + 1) / 2);
      if (size > max_children) size = max_children;
      if (size < 1) size = 1;
      return (size < remaining) ? size : remaining;
    endfunction

    function node_t encode_node(bf_tables t, int members[$], bf_tree_node n, bit family, int node_height);
      node_t word;
      bit [NODE_DATA_W-1:0] raw;
      int count;
      for (int w = 0; w < NODE_DATA_W / 32; w++) raw[32*w +: 32] = $urandom;
      word = node_t'(raw);
      count = n.slot_low.size() - 1;
      word.header.leaf = n.leaf;
      word.header.height = HEIGHT_W'(node_height);
      word.header.count = COUNT_W'(count);
      for (int i = 1; i <= count; i++) begin
        if (family) word.keys[65*(i-1) +: 65] = n.slot_low[i][64:0];
        else word.keys[33*(i-1) +: 33] = n.slot_low[i][32:0];
      end
      for (int i = 0; i <= count; i++) begin
        word.result[i] = slot_result(t, members, n.low, n.high, n.slot_low[i], n.slot_high[i], n.leaf);
        if (!n.leaf) word.child[i] = PTR_W'(n.children[i].addr);
      end
      return word;
    endfunction

    // one tree per vrf and family, roots written for both epochs
    function bit build(bf_tables t);
      int vrfs;
      int families;
      nodes.delete();
      height.delete();
      for (int l = 0; l <= POOL_LEVELS; l++) used[l].delete();
      error = "";
      vrfs = 1 << VRF_IDX_W;
      families = IPV6_EN ? 2 : 1;
      for (int v = 0; v < vrfs; v++)
        for (int f = 0; f < families; f++)
          if (!build_tree(t, v, f[0])) return 1'b0;
      return 1'b1;
    endfunction

    function bit build_tree(bf_tables t, int vrf, bit family);
      int members[$];
      bit [65:0] points[$];
      bit [65:0] bounds[$];
      bit [65:0] top;
      bf_tree_node row[$];
      bf_tree_node next_row[$];
      bf_tree_node all[$];
      bf_tree_node root;
      int max_children;
      int tree_height;
      int start;

      foreach (t.prefixes[i])
        if (t.prefixes[i].vrf == (vrf & VRF_MASK) && t.prefixes[i].family == family &&
            !is_host_route(t.prefixes[i]))
          members.push_back(i);
      if (members.size() == 0) return 1'b1;
      narrow = (root_addr(1'b0, vrf, family) == narrow_root);

      // interval bounds
      foreach (members[i]) begin
        points.push_back(prefix_low(t.prefixes[members[i]]));
        points.push_back(prefix_high(t.prefixes[members[i]]));
      end
      points.sort();
      bounds.push_back(66'd0);
      foreach (points[i]) if (points[i] != bounds[bounds.size()-1]) bounds.push_back(points[i]);
      top = family ? (66'd1 << 65) : (66'd1 << 33);
      max_children = (family ? KEYS6 : KEYS4) + 1;

      // leaves
      start = 0;
      while (start < bounds.size()) begin
        bf_tree_node n;
        int size;
        size = chunk(bounds.size() - start, max_children);
        n = new();
        n.leaf = 1'b1;
        for (int i = start; i < start + size; i++) begin
          n.slot_low.push_back(bounds[i]);
          n.slot_high.push_back((i + 1 < bounds.size()) ? bounds[i+1] : top);
        end
        n.low = n.slot_low[0];
        n.high = n.slot_high[n.slot_high.size()-1];
        row.push_back(n);
        start += size;
      end

      // internal rows
      tree_height = 0;
      while (row.size() > 1) begin
        next_row.delete();
        start = 0;
        while (start < row.size()) begin
          bf_tree_node n;
          int size;
          size = chunk(row.size() - start, max_children);
          n = new();
          n.leaf = 1'b0;
          for (int i = start; i < start + size; i++) begin
            n.children.push_back(row[i]);
            n.slot_low.push_back(row[i].low);
            n.slot_high.push_back(row[i].high);
          end
          n.low = n.slot_low[0];
          n.high = n.slot_high[n.slot_high.size()-1];
          next_row.push_back(n);
          start += size;
        end
        row = next_row;
        tree_height++;
      end
      if (tree_height > MAX_HEIGHT) begin
        error = $sformatf("vrf %0d family %0d needs height %0d", vrf, family, tree_height);
        return 1'b0;
      end
      root = row[0];
      root.low = 66'd0;
      root.high = top;
      height[root_addr(1'b0, vrf, family)] = tree_height;

      // levels and addresses, breadth first
      root.level = 0;
      all.push_back(root);
      for (int i = 0; i < all.size(); i++) begin
        bf_tree_node n;
        n = all[i];
        if (i > 0) begin
          n.addr = allocate(n.level);
          if (n.addr < 0) begin
            error = $sformatf("pool level %0d exhausted at vrf %0d family %0d", n.level, vrf, family);
            return 1'b0;
          end
        end
        foreach (n.children[c]) begin
          n.children[c].level = (n.level == 0) ? (LEVELS - tree_height) : (n.level + 1);
          all.push_back(n.children[c]);
        end
      end

      // node words
      foreach (all[i]) begin
        bf_tree_node n;
        node_t word;
        n = all[i];
        if (n.level == 0) begin
          word = encode_node(t, members, n, family, tree_height);
          nodes[node_key(0, root_addr(1'b0, vrf, family))] = word;
          nodes[node_key(0, root_addr(1'b1, vrf, family))] = word;
        end else begin
          word = encode_node(t, members, n, family, POOL_LEVELS - n.level);
          nodes[node_key(n.level, n.addr)] = word;
        end
      end
      return 1'b1;
    endfunction

    // independent walk of the image: result and path
    function route_t walk(bit epoch, int vrf, bit family, bit [65:0] key, ref longint path[$]);
      route_t best;
      node_t word;
      int level;
      int addr;
      int tree_height;
      path.delete();
      best = '0;
      level = 0;
      addr = root_addr(epoch, vrf, family);
      if (!nodes.exists(node_key(0, addr))) begin
        path.push_back(node_key(0, addr));
        return best;
      end
      tree_height = nodes[node_key(0, addr)].header.height;
      forever begin
        int count;
        int index;
        path.push_back(node_key(level, addr));
        word = nodes[node_key(level, addr)];
        count = word.header.count;
        index = 0;
        for (int i = 0; i < count; i++) begin
          bit [65:0] stored;
          stored = family ? {1'b0, word.keys[65*i +: 65]} : {33'b0, word.keys[33*i +: 33]};
          if (stored <= key) index++;
        end
        if (word.result[index].valid && (!best.valid || word.result[index].length > best.length))
          best = word.result[index];
        if ((level == 0 && tree_height == 0) || level == POOL_LEVELS) break;
        level = (level == 0) ? (LEVELS - tree_height) : (level + 1);
        addr = word.child[index];
        if (level > POOL_LEVELS || !nodes.exists(node_key(level, addr))) begin
          error = "walk left the image";
          break;
        end
      end
      return best;
    endfunction
  endclass

  // host rows for the backdoor, every entry valid in both epochs
  localparam int HOST_HALF_W = HOST_DATA_W + 1;
  localparam int HOST_ENTRY_A_W = HOST_A_KEY_W + 2 * HOST_HALF_W;
  localparam int HOST_ENTRY_B_W = HOST_B_KEY_W + 2 * HOST_HALF_W;
  localparam int HOST_CODE_A_W = (HOST_A_ROW_W + 63) / 64 * 72;
  localparam int HOST_CODE_B_W = (HOST_B_ROW_W + 63) / 64 * 72;
  localparam int HOST_CODE_W = (HOST_CODE_A_W > HOST_CODE_B_W) ? HOST_CODE_A_W : HOST_CODE_B_W;

  class bf_host_image;
    bit [HOST_A_ROW_W-1:0] rows_a[2][HOST_A_BUCKETS];
    bit [HOST_B_ROW_W-1:0] rows_b[2][HOST_B_BUCKETS];
    int used_a[2][HOST_A_BUCKETS];
    int used_b[2][HOST_B_BUCKETS];
    string error;

    function bit build(bf_tables t);
      error = "";
      for (int w = 0; w < 2; w++) begin
        for (int b = 0; b < HOST_A_BUCKETS; b++) begin
          rows_a[w][b] = '0;
          used_a[w][b] = 0;
        end
        for (int b = 0; b < HOST_B_BUCKETS; b++) begin
          rows_b[w][b] = '0;
          used_b[w][b] = 0;
        end
      end
      foreach (t.prefixes[i]) begin
        if (is_host_route(t.prefixes[i]) && !place(t.prefixes[i])) begin
          error = $sformatf("no free host slot for %s", prefix_text(t.prefixes[i]));
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function bit place(prefix_s p);
      bit [VRF_IDX_W-1:0] vrf;
      bit [127:0] addr;
      bit [HOST_HALF_W-1:0] half;
      bit table_b;
      bit [HOST_KEY_MAX_W-1:0] key;
      bit [HOST_KEY_MAX_W-1:0] hash_key;
      vrf = VRF_IDX_W'(p.vrf);
      addr = p.family ? p.addr : {96'b0, p.addr[31:0]};
      half = {1'b1, p.ecmp, p.index};
      table_b = p.family && p.len < 128;
      if (table_b) begin
        key = HOST_KEY_MAX_W'({vrf, addr, PLEN_W'(p.len)});
        hash_key = HOST_KEY_MAX_W'({vrf, addr[127:64], 64'b0, PLEN_W'(0)});
      end else begin
        key = HOST_KEY_MAX_W'({vrf, p.family, addr});
        hash_key = key;
      end
      for (int w = 0; w < 2; w++) begin
        int b;
        b = host_bucket(hash_key, table_b ? HOST_B_SEED : HOST_A_SEED, w, table_b ? HOST_B_BUCKETS : HOST_A_BUCKETS);
        if (!table_b && used_a[w][b] < HOST_ENTRIES) begin
          rows_a[w][b][used_a[w][b]*HOST_ENTRY_A_W+:HOST_ENTRY_A_W] = {half, half, key[HOST_A_KEY_W-1:0]};
          used_a[w][b]++;
          return 1'b1;
        end
        if (table_b && used_b[w][b] < HOST_ENTRIES) begin
          rows_b[w][b][used_b[w][b]*HOST_ENTRY_B_W+:HOST_ENTRY_B_W] = {half, half, key[HOST_B_KEY_W-1:0]};
          used_b[w][b]++;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    static function bit [HOST_CODE_W-1:0] encode(bit [HOST_CODE_W-1:0] row, int row_w);
      bit [HOST_CODE_W-1:0] code;
      code = '0;
      for (int g = 0; g < (row_w + 63) / 64; g++) begin
        code[72*g+:72] = secded_encode(row[64*g+:64], 64);
      end
      return code;
    endfunction
  endclass

  // change records
  class bf_record;
    record_kind_e kind;
    bit [VRF_W-1:0] vrf;
    bit family;
    bit [127:0] addr;
    int len;
    bit ecmp;
    bit [NH_W-1:0] index;
    bit cover_valid;
    bit cover_ecmp;
    bit [NH_W-1:0] cover_index;
    int cover_len;
    bit [NH_W-1:0] nh_index;
    bit [31:0] nh_data;
    bit [GROUP_W-1:0] group;
    int size;
    members_t members;
    bit [BATCH_W-1:0] batch;
    int count;
    int raw_kind;
    int raw_words;
    int tuple;
    acl_key_s acl_key;
    int rank;
    acl_action_s acl_action;
    int range_side;
    int range_number;
    bit [15:0] range_low;
    bit [15:0] range_high;
    acl_tuple_s descriptor;

    function new(record_kind_e k = REC_BATCH_END);
      kind = k;
      raw_kind = -1;
      raw_words = -1;
    endfunction

    function prefix_s prefix();
      prefix_s p;
      p.vrf = vrf;
      p.family = family;
      p.addr = addr;
      p.len = len;
      p.ecmp = ecmp;
      p.index = index;
      return p;
    endfunction

    function int word_count();
      case (kind)
        REC_ROUTE_ADD, REC_ROUTE_DEL: return ROUTE_WORDS;
        REC_NH_SET: return NH_SET_WORDS;
        REC_GROUP_SET: return GROUP_SET_WORDS;
        REC_ACL_ADD: return 12;
        REC_ACL_DEL: return 11;
        REC_RANGE_SET, REC_DEFAULT_SET: return 2;
        REC_TUPLE_SET: return 4;
        default: return BATCH_END_WORDS;
      endcase
    endfunction

    function void encode(ref bit [31:0] words[$]);
      bit [31:0] head;
      int n;
      n = (raw_words >= 0) ? raw_words : word_count();
      head = '0;
      head[31:28] = (raw_kind >= 0) ? 4'(raw_kind) : kind;
      head[27:22] = 6'(n);
      case (kind)
        REC_ROUTE_ADD, REC_ROUTE_DEL: begin
          head[11:0] = vrf;
          head[20:13] = 8'(len);
          head[21] = family;
          words.push_back(head);
          words.push_back(addr[31:0]);
          words.push_back(addr[63:32]);
          words.push_back(addr[95:64]);
          words.push_back(addr[127:96]);
          if (kind == REC_ROUTE_ADD)
            words.push_back({1'b1, PLEN_W'(len), 7'b0, ecmp, index});
          else
            words.push_back({cover_valid, PLEN_W'(cover_len), 7'b0, cover_ecmp, cover_index});
        end
        REC_NH_SET: begin
          head[15:0] = nh_index;
          words.push_back(head);
          words.push_back(nh_data);
        end
        REC_GROUP_SET: begin
          head[11:0] = group;
          head[18:12] = 7'(size);
          words.push_back(head);
          for (int k = 0; k < MEMBERS / 2; k++) words.push_back({members[2*k+1], members[2*k]});
        end
        REC_ACL_ADD, REC_ACL_DEL: begin
          head[3:0] = 4'(tuple);
          if (kind == REC_ACL_ADD) begin
            head[5:4] = 2'(acl_action.action);
            head[6] = acl_action.ecmp;
            head[20:7] = 14'(rank);
          end
          words.push_back(head);
          words.push_back({acl_key.dst_port, acl_key.src_port});
          words.push_back({8'b0, acl_key.protocol, 4'b0, acl_key.vrf});
          for (int k = 0; k < 4; k++) words.push_back(acl_key.src_addr[32*k +: 32]);
          for (int k = 0; k < 4; k++) words.push_back(acl_key.dst_addr[32*k +: 32]);
          if (kind == REC_ACL_ADD) words.push_back({2'b0, acl_action.count, acl_action.index});
        end
        REC_RANGE_SET: begin
          head[4:0] = 5'(range_number);
          head[5] = range_side[0];
          words.push_back(head);
          words.push_back({range_high, range_low});
        end
        REC_TUPLE_SET: begin
          head[3:0] = 4'(tuple);
          words.push_back(head);
          words.push_back({8'b0, 8'(descriptor.dst_len), 8'(descriptor.src_len), 2'(descriptor.dst_mode),
                           2'(descriptor.src_mode), 1'b0, descriptor.protocol_exact, descriptor.vrf_exact,
                           descriptor.family});
          words.push_back(descriptor.src_enable);
          words.push_back(descriptor.dst_enable);
        end
        REC_DEFAULT_SET: begin
          head[5:4] = 2'(acl_action.action);
          head[6] = acl_action.ecmp;
          words.push_back(head);
          words.push_back({2'b0, acl_action.count, acl_action.index});
        end
        default: begin
          head[15:0] = batch;
          words.push_back(head);
          words.push_back(32'(count));
          for (int k = 2; k < n; k++) words.push_back($urandom);
        end
      endcase
    endfunction
  endclass

  class bf_batch;
    bf_record records[$];
    bit [BATCH_W-1:0] number;
    int count_adjust;

    function new(bit [BATCH_W-1:0] n = 0);
      number = n;
      count_adjust = 0;
    endfunction

    function void apply(bf_tables t);
      foreach (records[i]) begin
        bf_record r;
        r = records[i];
        case (r.kind)
          REC_ROUTE_ADD: t.add(r.prefix());
          REC_ROUTE_DEL: t.remove(r.vrf, r.family, r.addr, r.len);
          REC_NH_SET: t.nh[r.nh_index & NH_MASK] = r.nh_data;
          REC_GROUP_SET: begin
            group_s g;
            g.size = 7'(r.size);
            g.members = r.members;
            t.groups[r.group & GROUP_MASK] = g;
          end
          REC_ACL_ADD: t.acl.add(r.tuple, '{key: r.acl_key, rank: r.rank, action: r.acl_action});
          REC_ACL_DEL: t.acl.remove(r.tuple, r.acl_key);
          REC_RANGE_SET: begin
            t.acl.range_low[r.range_side][r.range_number] = r.range_low;
            t.acl.range_high[r.range_side][r.range_number] = r.range_high;
          end
          REC_TUPLE_SET: t.acl.tuples[r.tuple] = r.descriptor;
          REC_DEFAULT_SET: t.acl.default_action = r.acl_action;
          default: ;
        endcase
      end
    endfunction

    // covers from the batch's final state
    function void fill_covers(bf_tables shadow);
      bf_tables final_state;
      final_state = shadow.copy();
      apply(final_state);
      foreach (records[i]) begin
        if (records[i].kind == REC_ROUTE_DEL) begin
          int at;
          at = final_state.cover_of(records[i].prefix());
          records[i].cover_valid = (at >= 0);
          records[i].cover_ecmp = (at >= 0) ? final_state.prefixes[at].ecmp : 1'b0;
          records[i].cover_index = (at >= 0) ? final_state.prefixes[at].index : '0;
          records[i].cover_len = (at >= 0) ? final_state.prefixes[at].len : 0;
        end
      end
    endfunction

    function void encode(ref bit [31:0] words[$]);
      bf_record last;
      foreach (records[i]) records[i].encode(words);
      last = new(REC_BATCH_END);
      last.batch = number;
      last.count = records.size() + count_adjust;
      last.encode(words);
    endfunction

    function int routes();
      int n;
      n = 0;
      foreach (records[i]) if (records[i].kind == REC_ROUTE_ADD || records[i].kind == REC_ROUTE_DEL) n++;
      return n;
    endfunction
  endclass

  // receive rules of one card's link layer
  class bf_link_model;
    int number;
    longint unsigned incarnation;
    longint unsigned peer_incarnation[CARDS];
    bit [SEQ_W-1:0] delivered[CARDS];
    int stale_drops;

    function new();
      reset();
    endfunction

    function void reset();
      number = 0;
      incarnation = 0;
      stale_drops = 0;
      for (int c = 0; c < CARDS; c++) begin
        peer_incarnation[c] = 0;
        delivered[c] = '0;
      end
    endfunction

    static function bit newer(bit [SEQ_W-1:0] a, bit [SEQ_W-1:0] b);
      bit [SEQ_W-1:0] diff;
      diff = a - b;
      return diff != 0 && !diff[SEQ_W-1];
    endfunction

    // 1 when the frame reaches the participant
    function bit receive(frame_t f);
      int peer;
      peer = int'(f.header.src);
      if (incarnation == 0) return 1'b0;
      if (int'(f.header.dst) != number || peer == number || f.incarnation == 0) return 1'b0;
      if (f.incarnation < peer_incarnation[peer]) begin
        stale_drops++;
        return 1'b0;
      end
      if (f.incarnation > peer_incarnation[peer]) begin
        peer_incarnation[peer] = f.incarnation;
        delivered[peer] = '0;
      end
      if (f.peer_incarnation != incarnation) return 1'b0;
      if (f.header.kind == FRM_ACK) return 1'b0;
      if (!newer(f.header.seq, delivered[peer])) return 1'b0;
      delivered[peer] = f.header.seq;
      return 1'b1;
    endfunction
  endclass

  typedef enum int {
    TAKE_ARM,
    TAKE_DISCARD,
    TAKE_HOLD,
    TAKE_REPEAT,
    TAKE_ERROR,
    TAKE_LOST,
    TAKE_STALE
  } take_e;

  // participant decision table
  // A written batch is taken as shown by the builder, so an ABORT is held only by a card without a batch or behind an
  // earlier one. A test that decides a failed batch while the builder still restores it checks the hold through
  // PART_STATUS itself, because the model's discard at once leaves the same tables.
  class bf_participant_model;
    bit open;
    bit [BATCH_W-1:0] open_batch;
    decision_e last_decision;
    bit [BATCH_W-1:0] last_batch;
    bit committed;
    bit [BATCH_W-1:0] committed_batch;
    bit held;
    bit [BATCH_W-1:0] held_batch;
    int errors;
    int repeats;
    int holds;
    int stale_decisions;

    // the coordinator's finished record, and the last batch this card voted YES on
    bit finished;
    bit [BATCH_W-1:0] finished_batch;
    decision_e finished_decision;
    longint unsigned finished_time;
    bit voted_yes;
    bit [BATCH_W-1:0] yes_batch;
    bit out_of_sync;
    bit [BATCH_W-1:0] lost_batch;

    // a COMMIT refused while the card did not hold its batch, and the time a settled batch is armed for
    bit refused;
    bit [BATCH_W-1:0] refused_batch;
    longint unsigned refused_time;
    int refusals;
    longint unsigned settle_time;

    function new();
      reset();
    endfunction

    function void reset();
      open = 1'b0;
      open_batch = '0;
      last_decision = DECISION_NONE;
      last_batch = '0;
      committed = 1'b0;
      committed_batch = '0;
      held = 1'b0;
      held_batch = '0;
      errors = 0;
      repeats = 0;
      holds = 0;
      stale_decisions = 0;
      finished = 1'b0;
      finished_batch = '0;
      finished_decision = DECISION_NONE;
      finished_time = 0;
      voted_yes = 1'b0;
      yes_batch = '0;
      out_of_sync = 1'b0;
      lost_batch = '0;
      refused = 1'b0;
      refused_batch = '0;
      refused_time = 0;
      refusals = 0;
      settle_time = 0;
    endfunction

    // 16-bit serial order of batch numbers
    static function bit earlier(bit [BATCH_W-1:0] a, bit [BATCH_W-1:0] b);
      bit [BATCH_W-1:0] diff;
      diff = b - a;
      return diff != 0 && !diff[BATCH_W-1];
    endfunction

    function void voted(bit [BATCH_W-1:0] batch);
      voted_yes = 1'b1;
      yes_batch = batch;
    endfunction

    // a held ABORT counts, because it is the last decision from its arrival
    function bit decided(bit [BATCH_W-1:0] batch);
      return last_decision != DECISION_NONE && last_batch == batch;
    endfunction

    function void learn(bit [BATCH_W-1:0] batch, decision_e decision, longint unsigned activation);
      finished = 1'b1;
      finished_batch = batch;
      finished_decision = decision;
      finished_time = activation;
    endfunction

    // the held batch against a refused COMMIT and the finished record, taken as prepared because the tests settle only
    // prepared batches
    function take_e settle();
      if (!open) return TAKE_REPEAT;
      // a held ABORT stays the last decision, which only an out-of-sync discard replaces
      if (refused && refused_batch == open_batch) begin
        refused = 1'b0;
        open = 1'b0;
        if (!held) begin
          last_batch = open_batch;
          last_decision = DECISION_COMMIT;
        end
        committed = 1'b1;
        committed_batch = open_batch;
        settle_time = refused_time;
        return TAKE_ARM;
      end
      if (!finished || earlier(finished_batch, open_batch)) return TAKE_REPEAT;
      if (open_batch == finished_batch) begin
        open = 1'b0;
        if (!held) begin
          last_batch = open_batch;
          last_decision = finished_decision;
        end
        if (finished_decision == DECISION_ABORT) return TAKE_DISCARD;
        committed = 1'b1;
        committed_batch = open_batch;
        settle_time = finished_time;
        return TAKE_ARM;
      end
      open = 1'b0;
      if (voted_yes && yes_batch == open_batch) begin
        out_of_sync = 1'b1;
        lost_batch = open_batch;
        last_batch = open_batch;
        last_decision = DECISION_NONE;
        return TAKE_LOST;
      end
      if (!held) begin
        last_batch = open_batch;
        last_decision = DECISION_ABORT;
      end
      return TAKE_DISCARD;
    endfunction

    // 1 when a held ABORT names the batch, so the builder discards it as soon as it shows it
    function bit written(bit [BATCH_W-1:0] batch);
      if (held && held_batch == batch) begin
        held = 1'b0;
        last_decision = DECISION_ABORT;
        last_batch = batch;
        return 1'b1;
      end
      open = 1'b1;
      open_batch = batch;
      return 1'b0;
    endfunction

    function take_e decide(frame_kind_e kind, bit [BATCH_W-1:0] batch, longint unsigned activation = 0);
      decision_e decision;
      decision = (kind == FRM_COMMIT) ? DECISION_COMMIT : DECISION_ABORT;
      if (last_decision == decision && last_batch == batch) begin
        repeats++;
        return TAKE_REPEAT;
      end

      if (open && open_batch == batch) begin
        open = 1'b0;
        held = 1'b0;
        last_decision = decision;
        last_batch = batch;
        if (kind == FRM_COMMIT) begin
          committed = 1'b1;
          committed_batch = batch;
        end
        return (kind == FRM_COMMIT) ? TAKE_ARM : TAKE_DISCARD;
      end

      // a decision for a batch before the last decided one, such as the COMMIT that recovery sends for a lagging card
      if (last_decision != DECISION_NONE && earlier(batch, last_batch)) begin
        stale_decisions++;
        return TAKE_STALE;
      end

      // a held ABORT is the last decision at once, also behind an earlier batch that waits to be settled
      if (kind == FRM_ABORT && ((!open && !(committed && committed_batch == batch)) || (open && earlier(open_batch, batch))))
      begin
        held = 1'b1;
        held_batch = batch;
        last_decision = DECISION_ABORT;
        last_batch = batch;
        holds++;
        return TAKE_HOLD;
      end

      // a refused COMMIT for a batch the card has not decided yet is kept until a reset, in case the batch is written
      if (kind == FRM_COMMIT &&
          !((last_decision != DECISION_NONE || out_of_sync) && (batch == last_batch || earlier(batch, last_batch)))) begin
        refused = 1'b1;
        refused_batch = batch;
        refused_time = activation;
        refusals++;
      end
      errors++;
      return TAKE_ERROR;
    endfunction
  endclass

  // the host rows a lookup reads depend on its VRF and address, and for table B on bits 127:64 alone
  function automatic string host_read_key(bit table_b, bit [VRF_W-1:0] vrf, bit family, bit [127:0] addr);
    if (table_b) return $sformatf("B %0d %h", vrf & VRF_MASK, addr[127:64]);
    return $sformatf("A %0d %0d %h", vrf & VRF_MASK, family, family ? addr : {96'b0, addr[31:0]});
  endfunction

  // reference model of one card
  class bf_card_model;
    bf_tables tables[2];
    bit active;
    bf_link_model link;
    bf_participant_model part;
    bf_tree_image image;
    bit bad_node[longint];
    bit bad_nh[int];
    bit bad_group_size[int];
    bit bad_member[longint];
    bit bad_acl_row[int];
    bit bad_host_lookup[string];
    int undefined_count;

    // next hops and groups that the open batch sets, which the restore or replay copies from the active epoch
    bit touched_nh[int];
    bit touched_group[int];

    // group entry, member and next-hop entry the last answer read, -1 where none
    int read_group;
    int read_member;
    int read_nh;

    function new();
      tables[0] = new();
      tables[1] = new();
      active = 1'b0;
      image = null;
      undefined_count = 0;
      link = new();
      part = new();
    endfunction

    // reset clears the routes, the next hops and groups stay
    function void reset();
      tables[0].prefixes.delete();
      tables[1].prefixes.delete();
      tables[0].held.delete();
      tables[1].held.delete();
      tables[0].acl = new();
      tables[1].acl = new();
      active = 1'b0;
      bad_node.delete();
      touched_nh.delete();
      touched_group.delete();
      image = null;
      link.reset();
      part.reset();
    endfunction

    function bf_tables shadow();
      return tables[!active];
    endfunction

    function void load_both(bf_tables t);
      tables[0] = t.copy();
      tables[1] = t.copy();
    endfunction

    // a builder write replaces a damaged shadow word
    function void apply_batch(bf_batch b);
      foreach (b.records[i]) begin
        if (b.records[i].kind == REC_NH_SET) begin
          int index;
          index = int'(b.records[i].nh_index & NH_MASK);
          touched_nh[index] = 1'b1;
          bad_nh.delete((int'(!active) << NH_IDX_W) | index);
        end
        if (b.records[i].kind == REC_GROUP_SET) begin
          int group;
          group = int'(b.records[i].group & GROUP_MASK);
          touched_group[group] = 1'b1;
          forget_group((int'(!active) << GROUP_IDX_W) | group);
        end
      end
      b.apply(tables[!active]);
    endfunction

    function void forget_group(int address);
      bad_group_size.delete(address);
      for (int m = 0; m < MEMBERS; m++) bad_member.delete((longint'(address) << 8) | m);
    endfunction

    // A touched entry copied from an uncorrectable active word reads uncorrectable in the shadow, a group through
    // its size code.
    function void copy_touched();
      foreach (touched_nh[index]) begin
        if (bad_nh.exists((int'(active) << NH_IDX_W) | index)) bad_nh[(int'(!active) << NH_IDX_W) | index] = 1'b1;
        else bad_nh.delete((int'(!active) << NH_IDX_W) | index);
      end
      foreach (touched_group[group]) begin
        int from;
        int to;
        bit damaged;
        from = (int'(active) << GROUP_IDX_W) | group;
        to = (int'(!active) << GROUP_IDX_W) | group;
        damaged = bad_group_size.exists(from);
        for (int m = 0; m < MEMBERS; m++) if (bad_member.exists((longint'(from) << 8) | m)) damaged = 1'b1;
        forget_group(to);
        if (damaged) bad_group_size[to] = 1'b1;
      end
      touched_nh.delete();
      touched_group.delete();
    endfunction

    function void activate();
      active = !active;
      tables[!active] = tables[active].copy();
      copy_touched();
    endfunction

    function void discard();
      tables[!active] = tables[active].copy();
      copy_touched();
    endfunction

    function result_t answer(request_t request, bit epoch);
      result_t result;
      bf_tables t;
      bit [65:0] key;
      int best;
      bit uncorrectable;
      bit [NH_W-1:0] nh_index;
      int member;
      bit [31:0] data;
      prefix_s p;
      acl_action_s action;
      bit acl_hit;
      bit acl_bad;
      bit redirect;
      bit target_ecmp;
      bit [NH_W-1:0] target_index;
      result = '0;
      result.tag = request.tag;
      result.epoch = epoch;
      read_group = -1;
      read_member = -1;
      read_nh = -1;
      if (request.family && !IPV6_EN) return result;
      t = tables[epoch];
      key = address_key(request.family, request.dst_addr);
      best = t.longest(request.vrf, request.family, request.dst_addr);
      uncorrectable = 1'b0;
      if (image != null && bad_node.num() > 0) begin
        longint path[$];
        void'(image.walk(epoch, request.vrf & VRF_MASK, request.family, key, path));
        foreach (path[i]) if (bad_node.exists(path[i])) uncorrectable = 1'b1;
      end
      if (bad_host_lookup.exists(host_read_key(1'b0, request.vrf, request.family, request.dst_addr)) ||
          (request.family && bad_host_lookup.exists(host_read_key(1'b1, request.vrf, request.family, request.dst_addr))))
        uncorrectable = 1'b1;

      // acl
      action = '{default: 0};
      acl_hit = 1'b0;
      acl_bad = 1'b0;
      if (ACL_EN) begin
        int tuple;
        int rows[$];
        acl_hit = t.acl.search(request, action, tuple);
        if (bad_acl_row.num() > 0) begin
          t.acl.rows_read(request, rows);
          foreach (rows[i]) if (bad_acl_row.exists(rows[i])) acl_bad = 1'b1;
        end
      end
      if (acl_bad) begin
        result.uncorrectable = 1'b1;
        result.acl_action = acl_action_e'(ACL_DO_DENY);
        return result;
      end
      result.acl_hit = acl_hit;
      result.acl_action = acl_action_e'(action.action);
      result.acl_count = action.count;
      redirect = ACL_EN && action.action == ACL_DO_REDIRECT;

      // next hop of the route or of the redirect
      member = 0;
      nh_index = '0;
      data = '0;
      if (best >= 0) p = t.prefixes[best];
      target_ecmp = redirect ? action.ecmp : p.ecmp;
      target_index = redirect ? action.index : p.index;
      if (best >= 0 || redirect) begin
        if (target_ecmp) begin
          int group;
          int address;
          group = target_index[GROUP_W-1:0] & GROUP_MASK;
          address = (int'(epoch) << GROUP_IDX_W) | group;
          if (!t.groups.exists(group)) undefined_count++;
          else begin
            bit [63:0] product;
            product = 64'(request.flow_hash) * 64'(t.groups[group].size);
            member = int'(product >> 32);
            nh_index = t.groups[group].members[member];
          end
          read_group = address;
          read_member = member;
          if (bad_group_size.exists(address)) uncorrectable = 1'b1;
          if (bad_member.exists((longint'(address) << 8) | member)) uncorrectable = 1'b1;
        end else nh_index = target_index;
        if (!t.nh.exists(nh_index & NH_MASK)) undefined_count++;
        else data = t.nh[nh_index & NH_MASK];
        read_nh = (int'(epoch) << NH_IDX_W) | (nh_index & NH_MASK);
        if (bad_nh.exists((int'(epoch) << NH_IDX_W) | (nh_index & NH_MASK))) uncorrectable = 1'b1;
      end
      if (uncorrectable) begin
        result.uncorrectable = 1'b1;
        return result;
      end
      if (best < 0 && !redirect) return result;
      result.route_hit = 1'b1;
      if (best >= 0) begin
        result.source = route_source_e'(route_source(p));
        result.prefix_len = 8'(p.len);
      end
      result.ecmp = target_ecmp;
      result.member = MEMBER_IDX_W'(member);
      result.nh_index = nh_index;
      result.nh_data = data;
      return result;
    endfunction
  endclass

  function automatic string result_text(result_t r);
    return $sformatf("tag %h ep %0d unc %0d hit %0d src %0d len %0d ecmp %0d mem %0d nh %0d data %h acl %0d/%0d/%0d rsv %0h",
                     r.tag, r.epoch, r.uncorrectable, r.route_hit, r.source, r.prefix_len, r.ecmp, r.member,
                     r.nh_index, r.nh_data, r.acl_hit, r.acl_action, r.acl_count, r.pad);
  endfunction

  function automatic string request_text(request_t q);
    return $sformatf("tag %h vrf %0d fam %0d dst %h hash %h", q.tag, q.vrf, q.family,
                     q.family ? q.dst_addr : {96'b0, q.dst_addr[31:0]}, q.flow_hash);
  endfunction

endpackage
