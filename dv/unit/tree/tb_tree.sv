module tb_tree;
  import bf_pkg::*;

  // key-space values, wide enough for the open top of an IPv6 tree
  typedef logic [65:0] span_t;

  typedef enum int {
    PLACE_RULE,
    PLACE_LEAVES,
    PLACE_COVER
  } placement_e;

  typedef enum int {
    TOKEN_NONE,
    TOKEN_LOOKUP,
    TOKEN_SLOT,
    TOKEN_PROBE
  } token_kind_e;

  localparam span_t TOP = span_t'(1) << 65;
  localparam int SLOTS = ROOT_SLOTS;
  localparam int MAX_NODES = REDUCED ? ROOT_SLOTS + L1_NODES + L2_NODES + L3_NODES + L4_NODES + L5_NODES : 1;
  localparam int MAX_PREFIXES = 64;
  localparam int MAX_KEYS = 160;
  localparam int WINDOW = 64;
  localparam int PHASES = 10;
  localparam int PHASE_CYCLES = 1200;
  localparam int DRAIN_CYCLES = 40;
  localparam int RESET_PHASE = 4;
  localparam int WATCHDOG_CYCLES = PHASES * (PHASE_CYCLES + DRAIN_CYCLES + 16) + 200;
  localparam int ERROR_LIMIT = 20;

  logic clk = 1'b0;
  logic rst_n;
  token_t key_tree_token_c1;
  logic [LEVELS-1:0] tree_mem_read;
  logic [LEVELS-1:0][PTR_W-1:0] tree_mem_addr;
  logic [LEVELS-1:0] tree_mem_slot;
  node_t [LEVELS-1:0] mem_tree_word;
  logic [LEVELS-1:0] mem_tree_uncorrectable;
  tree_result_t tree_nh_result_c25;
  probe_return_t [LEVELS-1:0] tree_build_probe_return;

  bf_tree u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .key_tree_token_c1(key_tree_token_c1),
      .tree_mem_read(tree_mem_read),
      .tree_mem_addr(tree_mem_addr),
      .tree_mem_slot(tree_mem_slot),
      .mem_tree_word(mem_tree_word),
      .mem_tree_uncorrectable(mem_tree_uncorrectable),
      .tree_nh_result_c25(tree_nh_result_c25),
      .tree_build_probe_return(tree_build_probe_return)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int watchdog = 0;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $finish;
    end
  end

  function automatic void fail(input string what);
    errors++;
    $error("%s", what);
    if (errors >= ERROR_LIMIT) begin
      $display("RESULT: FAIL tb_tree");
      $finish;
    end
  endfunction

  function automatic int pick(input int low, input int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic node_t random_word();
    logic [NODE_DATA_W-1:0] bits;
    for (int i = 0; i < NODE_DATA_W / 32; i++) begin
      bits[32*i+:32] = $urandom;
    end
    return node_t'(bits);
  endfunction

  function automatic span_t random_span(input int width);
    span_t value;
    value = {2'b0, $urandom, $urandom};
    if (width < 64) value = value & ((span_t'(1) << width) - 1);
    return value;
  endfunction

  // node banks answer two cycles after the read, with random data when nothing was read
  node_t bank_word[longint];
  bit bank_uncorrectable[longint];
  bit bank_corrupt[longint];
  node_t read_word_q[LEVELS];
  logic read_uncorrectable_q[LEVELS];

  function automatic longint bank_key(input int level, input longint index);
    return longint'(level) * 64'h100000 + index;
  endfunction

  always @(posedge clk) begin
    longint key;
    for (int level = 0; level < LEVELS; level++) begin
      key = bank_key(level, longint'(tree_mem_addr[level]));
      if (tree_mem_read[level] && bank_word.exists(key)) begin
        read_word_q[level] <= bank_word[key];
        read_uncorrectable_q[level] <= bank_uncorrectable.exists(key);
      end else begin
        read_word_q[level] <= random_word();
        read_uncorrectable_q[level] <= 1'($urandom);
      end
      mem_tree_word[level] <= read_word_q[level];
      mem_tree_uncorrectable[level] <= read_uncorrectable_q[level];
    end
  end

  // tree images of the current phase
  int node_total;
  int node_level[MAX_NODES];
  int node_index[MAX_NODES];
  int node_height[MAX_NODES];
  int node_count[MAX_NODES];
  int node_root[MAX_NODES];
  span_t node_key[MAX_NODES][FANOUT];
  int node_child[MAX_NODES][FANOUT];
  route_t node_result[MAX_NODES][FANOUT];
  span_t node_low[MAX_NODES];
  span_t node_high[MAX_NODES];

  int root_node[SLOTS];
  span_t prefix_low[SLOTS][MAX_PREFIXES];
  int prefix_length[SLOTS][MAX_PREFIXES];
  route_t prefix_route[SLOTS][MAX_PREFIXES];
  int prefix_total[SLOTS];
  span_t slot_key[SLOTS][MAX_KEYS];
  int slot_key_total[SLOTS];
  logic [31:0] slot_upper[SLOTS];

  int level_used[LEVELS];
  int level_promised[LEVELS];
  int level_offset[LEVELS];

  function automatic bit slot_ipv6(input int r);
    return r % 2 == 1;
  endfunction

  function automatic int slot_width(input int r);
    return slot_ipv6(r) ? 64 : 32;
  endfunction

  function automatic int pool_free(input int level);
    return level_nodes(level) - level_used[level] - level_promised[level];
  endfunction

  // pool indices are handed out in a scrambled order
  function automatic int take_index(input int level);
    int index;
    index = int'((longint'(level_used[level]) * 5 + level_offset[level]) % level_nodes(level));
    level_used[level]++;
    return index;
  endfunction

  function automatic int new_node(input int r, input int level, input int index, input int height);
    int n;
    n = node_total;
    if (n >= MAX_NODES) $fatal(1, "testbench node table full");
    node_total++;
    node_level[n]  = level;
    node_index[n]  = index;
    node_height[n] = height;
    node_count[n]  = 0;
    node_root[n]   = r;
    for (int i = 0; i < FANOUT; i++) begin
      node_child[n][i] = -1;
      node_result[n][i] = '0;
      node_key[n][i] = '0;
    end
    return n;
  endfunction

  function automatic int pick_count(input int style, input int most, input int keys_left);
    if (most > keys_left) most = keys_left;
    if (most <= 0) return 0;
    case (style)
      0: return pick(0, most < 2 ? most : 2);
      1: return pick(0, most);
      default: return ($urandom % 5 == 0) ? pick(0, most) : most;
    endcase
  endfunction

  // every pending subtree keeps one node reserved on each level down to the leaves
  function automatic bit build_shape(input int r, input int height, input int style,
                                     input int key_limit);
    int pending[$];
    int most_keys;
    int keys_left;
    int n;
    int count;
    int most;
    int first;
    int child;

    most_keys = slot_ipv6(r) ? KEYS6 : KEYS4;
    keys_left = key_limit;
    for (int level = LEVELS - height; level < LEVELS; level++) begin
      if (pool_free(level) < 1) return 0;
    end
    for (int level = LEVELS - height; level < LEVELS; level++) level_promised[level]++;

    n = new_node(r, 0, r, height);
    root_node[r] = n;
    pending.push_back(n);

    while (pending.size() > 0) begin
      n = pending.pop_front();
      if (node_height[n] == 0) begin
        count = pick_count(style, most_keys, keys_left);
      end else begin
        first = node_level[n] == 0 ? LEVELS - height : node_level[n] + 1;
        for (int level = first; level < LEVELS; level++) level_promised[level]--;
        most = most_keys;
        for (int level = first; level < LEVELS; level++) begin
          if (pool_free(level) - 1 < most) most = pool_free(level) - 1;
        end
        count = pick_count(style, most, keys_left);
        for (int i = 0; i <= count; i++) begin
          child = new_node(r, first, take_index(first), node_height[n] - 1);
          for (int level = first + 1; level < LEVELS; level++) level_promised[level]++;
          node_child[n][i] = child;
          pending.push_back(child);
        end
      end
      node_count[n] = count;
      keys_left -= count;
    end
    return 1;
  endfunction

  function automatic bit has_key(input int r, input span_t key);
    for (int i = 0; i < slot_key_total[r]; i++) begin
      if (slot_key[r][i] == key) return 1;
    end
    return 0;
  endfunction

  function automatic void add_key(input int r, input span_t key);
    slot_key[r][slot_key_total[r]] = key;
    slot_key_total[r]++;
  endfunction

  function automatic bit try_prefix(input int r, input span_t base, input int length,
                                    input int capacity);
    int width;
    span_t size;
    span_t low;
    span_t high;
    int need;
    route_t route;

    width = slot_width(r);
    size  = span_t'(1) << (width - length);
    low   = base & ~(size - 1);
    high  = low + size;
    if (prefix_total[r] >= MAX_PREFIXES) return 0;
    for (int i = 0; i < prefix_total[r]; i++) begin
      if (prefix_low[r][i] == low && prefix_length[r][i] == length) return 0;
    end

    // the first address needs no key when it is the bottom of the key space
    need = 0;
    if (low != 0 && !has_key(r, low)) need++;
    if (!has_key(r, high)) need++;
    if (slot_key_total[r] + need > capacity) return 0;
    if (low != 0 && !has_key(r, low)) add_key(r, low);
    if (!has_key(r, high)) add_key(r, high);

    route = route_t'(ROUTE_W'($urandom));
    route.valid = 1'b1;
    route.length = PLEN_W'(length);
    prefix_low[r][prefix_total[r]] = low;
    prefix_length[r][prefix_total[r]] = length;
    prefix_route[r][prefix_total[r]] = route;
    prefix_total[r]++;
    return 1;
  endfunction

  function automatic void make_prefixes(input int r, input int capacity, input bit edges);
    int width;
    int length;
    int parent;
    int choice;
    span_t base;
    span_t key;
    span_t limit;
    span_t swap;

    width = slot_width(r);
    limit = span_t'(1) << (width + 1);
    slot_upper[r] = $urandom;

    if (edges) begin
      void'(try_prefix(r, '0, 0, capacity));
      void'(try_prefix(r, (span_t'(1) << width) - 1, width, capacity));
    end

    for (int attempt = 0; attempt < 4 * MAX_PREFIXES; attempt++) begin
      choice = pick(0, 9);
      if (choice < 3 && prefix_total[r] > 0) begin
        parent = pick(0, prefix_total[r] - 1);
        if (prefix_length[r][parent] < width) begin
          length = pick(prefix_length[r][parent] + 1, width);
          base = prefix_low[r][parent] +
              (random_span(width) & ((span_t'(1) << (width - prefix_length[r][parent])) - 1));
          void'(try_prefix(r, base, length, capacity));
        end
      end else if (slot_ipv6(r) && choice < 8) begin
        // same upper half, told apart by the lower half only
        length = pick(33, 64);
        base   = {2'b0, slot_upper[r], $urandom};
        void'(try_prefix(r, base, length, capacity));
      end else begin
        length = slot_ipv6(r) ? pick(0, 64) : (choice < 4 ? pick(0, 7) : pick(8, 32));
        void'(try_prefix(r, random_span(width), length, capacity));
      end
    end

    // keys that end no prefix split intervals without changing any answer
    for (int attempt = 0; slot_key_total[r] < capacity && attempt < 100000; attempt++) begin
      choice = pick(0, 9);
      if (choice < 5 && slot_key_total[r] > 0) begin
        key = slot_key[r][pick(0, slot_key_total[r]-1)];
        key = (choice < 3) ? key + span_t'(pick(1, 3)) : key - span_t'(pick(1, 3));
      end else if (choice < 9) begin
        key = random_span(width);
        if (slot_ipv6(r) && choice < 7) key[63:32] = slot_upper[r];
      end else begin
        key = (span_t'(1) << width) + random_span(width);
      end
      if (key < limit && !has_key(r, key)) add_key(r, key);
    end
    if (slot_key_total[r] != capacity)
      $fatal(1, "testbench could not fill the keys of slot %0d", r);

    for (int i = 1; i < slot_key_total[r]; i++) begin
      for (int j = i; j > 0 && slot_key[r][j-1] > slot_key[r][j]; j--) begin
        swap = slot_key[r][j];
        slot_key[r][j] = slot_key[r][j-1];
        slot_key[r][j-1] = swap;
      end
    end
  endfunction

  // sorted keys go to the nodes in order: child 0, key 0, child 1, ...
  function automatic void assign_keys(input int r);
    int stack_node[LEVELS+1];
    int stack_step[LEVELS+1];
    int depth;
    int n;
    int step;
    int next;

    next = 0;
    depth = 1;
    stack_node[0] = root_node[r];
    stack_step[0] = 0;
    while (depth > 0) begin
      n = stack_node[depth-1];
      if (node_height[n] == 0) begin
        for (int i = 0; i < node_count[n]; i++) begin
          node_key[n][i] = slot_key[r][next];
          next++;
        end
        depth--;
      end else begin
        step = stack_step[depth-1];
        if (step > 2 * node_count[n]) begin
          depth--;
        end else begin
          stack_step[depth-1] = step + 1;
          if (step % 2 == 0) begin
            stack_node[depth] = node_child[n][step/2];
            stack_step[depth] = 0;
            depth++;
          end else begin
            node_key[n][step/2] = slot_key[r][next];
            next++;
          end
        end
      end
    end
    if (next != slot_key_total[r]) $fatal(1, "testbench key placement lost keys");
  endfunction

  function automatic bit covers(input int r, input int i, input span_t low, input span_t high);
    span_t size;
    size = span_t'(1) << (slot_width(r) - prefix_length[r][i]);
    return prefix_low[r][i] <= low && high <= prefix_low[r][i] + size;
  endfunction

  function automatic route_t slot_result(input int r, input int n, input span_t low,
                                         input span_t high, input placement_e mode);
    route_t best;
    int best_length;
    best = '0;
    best_length = -1;
    if (mode == PLACE_LEAVES && node_height[n] != 0) return best;
    for (int i = 0; i < prefix_total[r]; i++) begin
      if (covers(r, i, low, high) && prefix_length[r][i] > best_length) begin
        if (mode != PLACE_RULE || !covers(r, i, node_low[n], node_high[n])) begin
          best = prefix_route[r][i];
          best_length = prefix_length[r][i];
        end
      end
    end
    return best;
  endfunction

  // nodes were made parents first, so spans flow down in one pass
  function automatic void place_results(input int r, input placement_e mode);
    span_t low;
    span_t high;
    int n;
    n = root_node[r];
    node_low[n] = '0;
    node_high[n] = TOP;
    for (n = root_node[r]; n < node_total; n++) begin
      if (node_root[n] == r) begin
        for (int i = 0; i <= node_count[n]; i++) begin
          low  = (i == 0) ? node_low[n] : node_key[n][i-1];
          high = (i == node_count[n]) ? node_high[n] : node_key[n][i];
          if (node_height[n] != 0) begin
            node_low[node_child[n][i]]  = low;
            node_high[node_child[n][i]] = high;
          end
          node_result[n][i] = slot_result(r, n, low, high, mode);
        end
      end
    end
  endfunction

  function automatic node_t encode(input int n);
    node_t  word;
    route_t garbage;
    word = random_word();
    word.header.leaf = node_height[n] == 0;
    word.header.height = HEIGHT_W'(node_height[n]);
    word.header.count = COUNT_W'(node_count[n]);
    for (int i = 0; i < node_count[n]; i++) begin
      if (slot_ipv6(node_root[n])) begin
        if (IPV6_EN) word.keys[KEY6_W*i+:KEY6_W] = node_key[n][i][KEY6_W-1:0];
      end else begin
        word.keys[KEY4_W*i+:KEY4_W] = node_key[n][i][KEY4_W-1:0];
      end
    end
    for (int i = 0; i <= node_count[n]; i++) begin
      if (node_height[n] != 0) word.child[i] = PTR_W'(node_index[node_child[n][i]]);
      if (node_result[n][i].valid) begin
        word.result[i] = node_result[n][i];
      end else begin
        garbage = route_t'(ROUTE_W'($urandom));
        garbage.valid = 1'b0;
        word.result[i] = garbage;
      end
    end
    return word;
  endfunction

  int phase_unc_mode;
  int cover_height[LEVELS];
  int cover_lower_half;
  int cover_default;
  int cover_top_host;
  int cover_above_top;
  int cover_full_node;
  int cover_last_child;
  int cover_uncorrectable;
  int cover_corrupt;
  int cover_probe_leaf;
  int cover_probe_root_only;
  int cover_miss;
  int cover_v6_family;
  int cover_v6_absent;
  int cover_full_frames;
  int cover_mode[3];
  int lookups;
  int probes;

  function automatic void build_phase(input int phase);
    int order[SLOTS];
    int swap;
    int r;
    int height;
    int style;
    int key_limit;
    int total;
    bit edges_done;
    placement_e mode;
    longint key;
    longint keys[$];

    bank_word.delete();
    bank_uncorrectable.delete();
    bank_corrupt.delete();
    node_total = 0;
    for (int level = 0; level < LEVELS; level++) begin
      level_used[level] = 0;
      level_promised[level] = 0;
      level_offset[level] = pick(0, level_nodes(level) - 1);
    end
    for (int s = 0; s < SLOTS; s++) begin
      root_node[s] = -1;
      prefix_total[s] = 0;
      slot_key_total[s] = 0;
      slot_upper[s] = '0;
      order[s] = s;
    end
    for (int s = SLOTS - 1; s > 0; s--) begin
      swap = pick(0, s);
      {order[s], order[swap]} = {order[swap], order[s]};
    end

    // tall trees first, while the small upper levels have room
    edges_done = 0;
    for (int s = 0; s < SLOTS; s++) begin
      r = order[s];
      if (s >= SLOTS * 3 / 4) begin
        bank_word[bank_key(0, r)] = '0;
      end else if (!IPV6_EN && slot_ipv6(r)) begin
        // never read in the build without IPv6
        bank_word[bank_key(0, r)] = random_word();
      end else begin
        height = (s < 3) ? 5 - s : pick(0, 5);
        style = pick(0, 2);
        key_limit = pick(0, 3) == 0 ? pick(0, 16) : pick(16, MAX_KEYS);
        while (!build_shape(r, height, style, key_limit)) height--;
        total = 0;
        for (int n = root_node[r]; n < node_total; n++) total += node_count[n];
        make_prefixes(r, total, !slot_ipv6(r) && (!edges_done || pick(0, 1) == 1));
        if (!slot_ipv6(r) && total >= 2) edges_done = 1;
        assign_keys(r);
        mode = placement_e'(pick(0, 2));
        cover_mode[mode]++;
        place_results(r, mode);
      end
    end

    for (int n = 0; n < node_total; n++) begin
      key = bank_key(node_level[n], node_index[n]);
      bank_word[key] = encode(n);
    end

    // uncorrectable words, half of them on roots in use, and in every other such phase the data destroyed too
    phase_unc_mode = (phase % 3 == 2) ? (phase / 3) % 2 + 1 : 0;
    if (phase_unc_mode != 0) begin
      foreach (bank_word[k]) keys.push_back(k);
      for (int i = 0; i < 8; i++) begin
        if (i % 2 == 0) begin
          key = keys[pick(0, keys.size() - 1)];
        end else begin
          key = bank_key(0, pick_slot());
        end
        bank_uncorrectable[key] = 1'b1;
        if (phase_unc_mode == 2 && i % 4 < 2) begin
          bank_corrupt[key] = 1'b1;
          bank_word[key] = random_word();
        end
      end
    end
  endfunction

  // reference longest-prefix scan
  function automatic route_t longest_match(input int r, input span_t search);
    route_t best;
    int best_length;
    int shift;
    best = '0;
    best_length = -1;
    if (!IPV6_EN && slot_ipv6(r)) return best;
    for (int i = 0; i < prefix_total[r]; i++) begin
      shift = slot_width(r) - prefix_length[r][i];
      if ((search >> shift) == (prefix_low[r][i] >> shift) && prefix_length[r][i] > best_length) begin
        best = prefix_route[r][i];
        best_length = prefix_length[r][i];
      end
    end
    return best;
  endfunction

  // path through the testbench's own tree, for read addresses and probe words
  bit walk_read[LEVELS];
  bit walk_known[LEVELS];
  int walk_addr[LEVELS];
  bit walk_uncorrectable;
  bit walk_route_known;
  route_t walk_route;
  int walk_height;
  bit walk_full_node;
  bit walk_last_child;

  function automatic bit flagged(input int level, input int index);
    return bank_uncorrectable.exists(bank_key(level, index));
  endfunction

  function automatic bit corrupt(input int level, input int index);
    return bank_corrupt.exists(bank_key(level, index));
  endfunction

  function automatic void unknown_below(input int level);
    for (int l = level + 1; l < LEVELS; l++) walk_known[l] = 0;
    walk_route_known = 0;
  endfunction

  function automatic void walk(input int r, input span_t search);
    int n;
    int level;
    int index;
    int most_keys;

    for (int l = 0; l < LEVELS; l++) begin
      walk_read[l]  = 0;
      walk_known[l] = 1;
      walk_addr[l]  = 0;
    end
    walk_uncorrectable = 0;
    walk_route_known = 1;
    walk_route = '0;
    walk_height = -1;
    walk_full_node = 0;
    walk_last_child = 0;
    if (!IPV6_EN && slot_ipv6(r)) return;

    walk_read[0] = 1;
    walk_addr[0] = r;
    walk_uncorrectable = flagged(0, r);
    if (corrupt(0, r)) begin
      unknown_below(0);
      return;
    end
    n = root_node[r];
    if (n < 0) return;
    walk_height = node_height[n];
    most_keys = slot_ipv6(r) ? KEYS6 : KEYS4;
    level = 0;
    while (1) begin
      index = 0;
      for (int i = 0; i < node_count[n]; i++) begin
        if (node_key[n][i] <= search) index++;
      end
      if (node_result[n][index].valid && (!walk_route.valid || node_result[n][index].length > walk_route.length)) begin
        walk_route = node_result[n][index];
      end
      if (node_count[n] == most_keys) walk_full_node = 1;
      if (node_count[n] == most_keys && index == most_keys) walk_last_child = 1;
      if (node_height[n] == 0) break;
      level = (level == 0) ? LEVELS - walk_height : level + 1;
      n = node_child[n][index];
      walk_read[level] = 1;
      walk_addr[level] = node_index[n];
      if (flagged(level, node_index[n])) walk_uncorrectable = 1;
      if (corrupt(level, node_index[n])) begin
        unknown_below(level);
        break;
      end
    end
  endfunction

  function automatic span_t pick_search(input int r);
    int width;
    int choice;
    span_t limit;
    span_t value;
    width  = slot_width(r);
    limit  = (span_t'(1) << width) - 1;
    choice = pick(0, 19);
    if (choice < 9 && slot_key_total[r] > 0) begin
      value = slot_key[r][pick(0, slot_key_total[r]-1)];
      if (pick(0, 1) == 1 && value != 0) value = value - 1;
    end else if (choice < 13 && prefix_total[r] > 0) begin
      value = prefix_low[r][pick(0, prefix_total[r]-1)];
      if (pick(0, 1) == 1 && value != 0) value = value - 1;
    end else if (choice < 15) begin
      value = pick(0, 1) == 1 ? limit : '0;
    end else if (choice < 18 && width == 64) begin
      value = {2'b0, slot_upper[r], $urandom};
    end else begin
      value = random_span(width);
    end
    if (value > limit) value = limit;
    return value;
  endfunction

  function automatic int pick_slot();
    int r;
    for (int attempt = 0; attempt < 8; attempt++) begin
      r = pick(0, SLOTS - 1);
      if (root_node[r] >= 0) return r;
    end
    return r;
  endfunction

  // expectations by due cycle
  bit exp_read[LEVELS][WINDOW];
  bit exp_read_known[LEVELS][WINDOW];
  int exp_read_addr[LEVELS][WINDOW];
  bit exp_slot[LEVELS][WINDOW];
  bit exp_probe[LEVELS][WINDOW];
  bit exp_probe_known[LEVELS][WINDOW];
  int exp_probe_addr[LEVELS][WINDOW];
  node_t exp_probe_word[LEVELS][WINDOW];
  bit exp_probe_uncorrectable[LEVELS][WINDOW];
  bit exp_valid[WINDOW];
  bit exp_result_slot[WINDOW];
  bit exp_result_probe[WINDOW];
  bit exp_epoch[WINDOW];
  logic [TAG_W-1:0] exp_tag[WINDOW];
  logic [HASH_W-1:0] exp_hash[WINDOW];
  bit exp_route_known[WINDOW];
  route_t exp_route[WINDOW];
  bit exp_uncorrectable_known[WINDOW];
  bit exp_uncorrectable[WINDOW];

  function automatic void clear_entry(input int w);
    for (int l = 0; l < LEVELS; l++) begin
      exp_read[l][w] = 0;
      exp_read_known[l][w] = 1;
      exp_slot[l][w] = 0;
      exp_probe[l][w] = 0;
      exp_probe_known[l][w] = 1;
    end
    exp_valid[w] = 0;
    exp_result_slot[w] = 0;
    exp_result_probe[w] = 0;
    exp_route_known[w] = 0;
    exp_uncorrectable_known[w] = 0;
  endfunction

  function automatic void clear_all();
    for (int w = 0; w < WINDOW; w++) clear_entry(w);
  endfunction

  function automatic bit same_route(input route_t a, input route_t b);
    if (!a.valid || !b.valid) return a.valid == b.valid;
    return a == b;
  endfunction

  function automatic void issue(input int cycle, input token_kind_e kind);
    token_t token;
    logic [159:0] bits;
    int r;
    int w;
    span_t search;
    route_t expected;
    bit reads;
    longint key;

    bits = {$urandom, $urandom, $urandom, $urandom, $urandom};
    token = token_t'(bits[$bits(token_t)-1:0]);
    token.valid = kind == TOKEN_LOOKUP;
    token.slot = kind == TOKEN_SLOT || kind == TOKEN_PROBE;
    token.probe = kind == TOKEN_PROBE;
    reads = kind == TOKEN_LOOKUP || kind == TOKEN_PROBE;

    r = pick_slot();
    search = pick_search(r);
    if (reads) begin
      token.family = slot_ipv6(r);
      token.vrf[VRF_IDX_W-1:0] = VRF_IDX_W'(r >> 1);
      token.epoch = 1'(r >> (VRF_IDX_W + 1));
      token.key = slot_ipv6(r) ? {1'b0, search[63:0]} : {32'b0, 1'b0, search[31:0]};
    end
    key_tree_token_c1 = token;

    for (int l = 0; l < LEVELS; l++) begin
      w = (cycle + LEVEL_CYCLES * l) % WINDOW;
      exp_slot[l][w] = token.slot;
    end
    w = (cycle + LEVELS * LEVEL_CYCLES) % WINDOW;
    exp_valid[w] = token.valid;
    exp_result_slot[w] = token.slot;
    exp_result_probe[w] = token.probe;
    exp_epoch[w] = token.epoch;
    exp_tag[w] = token.tag;
    exp_hash[w] = token.hash;
    if (!reads) return;

    walk(r, search);
    expected = longest_match(r, search);
    if (walk_route_known && !same_route(walk_route, expected)) begin
      fail($sformatf("testbench image of slot %0d disagrees with the prefix scan at %h", r, search
           ));
    end
    exp_route_known[w] = walk_route_known;
    exp_route[w] = expected;
    exp_uncorrectable_known[w] = 1;
    exp_uncorrectable[w] = walk_uncorrectable;

    for (int l = 0; l < LEVELS; l++) begin
      w = (cycle + LEVEL_CYCLES * l) % WINDOW;
      exp_read[l][w] = walk_read[l];
      exp_read_known[l][w] = walk_known[l];
      exp_read_addr[l][w] = walk_addr[l];
      if (token.probe) begin
        w = (cycle + LEVEL_CYCLES * l + 2) % WINDOW;
        exp_probe[l][w] = walk_read[l];
        exp_probe_known[l][w] = walk_known[l];
        if (walk_read[l]) begin
          key = bank_key(l, walk_addr[l]);
          exp_probe_addr[l][w] = walk_addr[l];
          exp_probe_word[l][w] = bank_word[key];
          exp_probe_uncorrectable[l][w] = bank_uncorrectable.exists(key);
        end
      end
    end

    if (token.valid) lookups++;
    if (token.probe) probes++;
    if (token.probe && walk_read[LEVELS-1] && walk_known[LEVELS-1]) cover_probe_leaf++;
    if (token.probe && walk_read[0] && walk_height == 0) cover_probe_root_only++;
    if (walk_route_known && expected.valid && walk_height >= 0) cover_height[walk_height]++;
    if (walk_route_known && !expected.valid) cover_miss++;
    if (slot_ipv6(r) && expected.valid) cover_v6_family++;
    if (slot_ipv6(r) && !IPV6_EN) cover_v6_absent++;
    if (slot_ipv6(r) && expected.valid && expected.length > 32) cover_lower_half++;
    if (!slot_ipv6(r) && expected.valid && expected.length == 0) cover_default++;
    if (!slot_ipv6(r) && expected.valid && expected.length == 32 && search == 66'hffff_ffff)
      cover_top_host++;
    if (walk_route_known && walk_full_node) cover_full_node++;
    if (walk_route_known && walk_last_child) cover_last_child++;
    if (walk_uncorrectable) cover_uncorrectable++;
    if (!walk_route_known) cover_corrupt++;
    for (int i = 0; i < slot_key_total[r]; i++) begin
      if (slot_key[r][i] > (span_t'(1) << slot_width(r)) && walk_route_known) begin
        cover_above_top++;
        break;
      end
    end
  endfunction

  function automatic void check(input int cycle);
    int w;
    tree_result_t result;
    w = cycle % WINDOW;
    for (int l = 0; l < LEVELS; l++) begin
      if (exp_read_known[l][w]) begin
        if (tree_mem_read[l] !== exp_read[l][w]) begin
          fail(
              $sformatf(
              "cycle %0d level %0d read %b, expected %b", cycle, l, tree_mem_read[l], exp_read[l][w]
              ));
        end else if (exp_read[l][w] && tree_mem_addr[l] !== PTR_W'(exp_read_addr[l][w])) begin
          fail($sformatf(
               "cycle %0d level %0d address %0d, expected %0d",
               cycle,
               l,
               tree_mem_addr[l],
               exp_read_addr[l][w]
               ));
        end
      end
      if (tree_mem_slot[l] !== exp_slot[l][w]) begin
        fail($sformatf(
             "cycle %0d level %0d slot %b, expected %b", cycle, l, tree_mem_slot[l], exp_slot[l][w]
             ));
      end
      if (exp_probe_known[l][w]) begin
        if (tree_build_probe_return[l].valid !== exp_probe[l][w]) begin
          fail($sformatf(
               "cycle %0d level %0d probe return %b, expected %b",
               cycle,
               l,
               tree_build_probe_return[l].valid,
               exp_probe[l][w]
               ));
        end else if (exp_probe[l][w]) begin
          if (tree_build_probe_return[l].addr !== PTR_W'(exp_probe_addr[l][w])) begin
            fail($sformatf(
                 "cycle %0d level %0d probe address %0d, expected %0d",
                 cycle,
                 l,
                 tree_build_probe_return[l].addr,
                 exp_probe_addr[l][w]
                 ));
          end
          if (tree_build_probe_return[l].word !== exp_probe_word[l][w]) begin
            fail($sformatf("cycle %0d level %0d probe word differs", cycle, l));
          end
          if (tree_build_probe_return[l].uncorrectable !== exp_probe_uncorrectable[l][w]) begin
            fail($sformatf(
                 "cycle %0d level %0d probe uncorrectable %b, expected %b",
                 cycle,
                 l,
                 tree_build_probe_return[l].uncorrectable,
                 exp_probe_uncorrectable[l][w]
                 ));
          end
        end
      end
    end

    result = tree_nh_result_c25;
    if ({result.valid, result.slot, result.probe} !== {exp_valid[w], exp_result_slot[w], exp_result_probe[w]}) begin
      fail($sformatf(
           "cycle %0d result valid/slot/probe %b%b%b, expected %b%b%b",
           cycle,
           result.valid,
           result.slot,
           result.probe,
           exp_valid[w],
           exp_result_slot[w],
           exp_result_probe[w]
           ));
    end else if (result.valid || result.probe) begin
      if (result.tag !== exp_tag[w] || result.hash !== exp_hash[w] || result.epoch !== exp_epoch[w]) begin
        fail($sformatf("cycle %0d result tag, hash or epoch differs", cycle));
      end
      if (exp_route_known[w]) begin
        if (exp_route[w].valid ? result.route !== exp_route[w] : result.route.valid !== 1'b0) begin
          fail($sformatf("cycle %0d route %h, expected %h", cycle, result.route, exp_route[w]));
        end
      end
      if (exp_uncorrectable_known[w] && result.uncorrectable !== exp_uncorrectable[w]) begin
        fail($sformatf(
             "cycle %0d uncorrectable %b, expected %b",
             cycle,
             result.uncorrectable,
             exp_uncorrectable[w]
             ));
      end
    end
    clear_entry(w);
  endfunction

  int cycle;
  int frame_position;
  int frame_lookups;

  task automatic step(input token_kind_e kind);
    @(posedge clk);
    #1;
    cycle++;
    issue(cycle, kind);
    @(negedge clk);
    check(cycle);
  endtask

  // slot token in the last cycle of each frame, else a lookup or a bubble
  task automatic frame_step(input int density, input bit probes_on);
    token_kind_e kind;
    if (frame_position == FRAME_CYCLES - 1) begin
      kind = (probes_on && pick(0, 1) == 1) ? TOKEN_PROBE : TOKEN_SLOT;
      if (frame_lookups == FRAME_CYCLES - 1) cover_full_frames++;
      frame_lookups = 0;
    end else begin
      kind = (pick(1, 100) <= density) ? TOKEN_LOOKUP : TOKEN_NONE;
      if (kind == TOKEN_LOOKUP) frame_lookups++;
    end
    frame_position = (frame_position + 1) % FRAME_CYCLES;
    step(kind);
  endtask

  task automatic reset_for(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      #1;
      cycle++;
      rst_n = 1'b0;
      key_tree_token_c1 = '0;
      clear_all();
      @(negedge clk);
      check(cycle);
    end
    @(posedge clk);
    #1;
    cycle++;
    rst_n = 1'b1;
    key_tree_token_c1 = '0;
    @(negedge clk);
    check(cycle);
    frame_position = 0;
    frame_lookups  = 0;
  endtask

  function automatic void require(input string what, input int count);
    $display("  %s: %0d", what, count);
    if (count == 0) fail($sformatf("no case of: %s", what));
  endfunction

  initial begin
    int density;

    if (!REDUCED) $fatal(1, "tb_tree runs with the reduced table sizes only");
    rst_n = 1'b0;
    key_tree_token_c1 = '0;
    cycle = 0;
    clear_all();
    reset_for(4);

    for (int phase = 0; phase < PHASES; phase++) begin
      build_phase(phase);
      density = (phase % 3 == 1) ? 60 : 100;
      for (int i = 0; i < PHASE_CYCLES; i++) begin
        if (phase == RESET_PHASE && i == PHASE_CYCLES / 2) reset_for(3);
        frame_step(density, 1'b1);
      end
      for (int i = 0; i < DRAIN_CYCLES; i++) frame_step(0, 1'b0);
    end

    $display("tb_tree: %0d lookups, %0d probes, %0d cycles", lookups, probes, cycle);
    for (int h = 0; h < LEVELS; h++)
    require($sformatf("hits in trees of height %0d", h), cover_height[h]);
    require("misses", cover_miss);
    require("default route hits", cover_default);
    require("255.255.255.255/32 hits", cover_top_host);
    require("paths beside keys above the address range", cover_above_top);
    require("paths through full nodes", cover_full_node);
    require("last child of a full node", cover_last_child);
    require("uncorrectable words on the path", cover_uncorrectable);
    require("destroyed words on the path", cover_corrupt);
    require("probes reaching a leaf at level 5", cover_probe_leaf);
    require("probes of a single-node tree", cover_probe_root_only);
    require("frames with 15 lookups", cover_full_frames);
    require("trees under the placement rule", cover_mode[PLACE_RULE]);
    require("trees with results in the leaves only", cover_mode[PLACE_LEAVES]);
    require("trees with results in every covering slot", cover_mode[PLACE_COVER]);
    if (IPV6_EN) begin
      require("IPv6 hits", cover_v6_family);
      require("IPv6 hits longer than /32", cover_lower_half);
    end else begin
      require("IPv6 lookups in the build without IPv6", cover_v6_absent);
    end

    if (errors == 0) begin
      $display("RESULT: PASS tb_tree");
    end else begin
      $display("RESULT: FAIL tb_tree");
    end
    $finish;
  end

endmodule
