package bf_table_test_pkg;
  import bf_pkg::*;
  import bf_model_pkg::*;
  import bf_tb_stim_pkg::*;
  import bf_tb_cover_pkg::*;
  import bf_tb_pkg::*;
  import bf_test_pkg::*;
  import bf_update_test_pkg::*;
  import bf_recovery_pkg::*;

  // registers of the host tables and the acl stage
  localparam bit [15:0] REG_HOST_COUNT_A = 16'h0090;
  localparam bit [15:0] REG_HOST_COUNT_B = 16'h0094;
  localparam bit [15:0] REG_ACL_ENTRIES0 = 16'h00A0;

  // failure reasons and table codes
  localparam int REASON_MALFORMED = 3;
  localparam int REASON_LOG_OVERFLOW = 5;
  localparam int REASON_UNCORRECTABLE = 6;
  localparam int REASON_NO_ENTRY = 7;
  localparam int REASON_LONG_ROUTES = 8;
  localparam int SPEC_TOUCHED_LOG = REDUCED ? 512 : 2048;
  localparam int TABLE_CODE_GROUP = 6;
  localparam int TABLE_CODE_NH = 7;
  localparam int TABLE_CODE_HOST_A = 8;
  localparam int TABLE_CODE_HOST_B = 9;
  localparam int TABLE_CODE_ACL = 10;

  localparam int ECC_WORD_W = 4096;

  // host table sizes
  localparam int HOST_WAYS = 2;
  localparam int HOST_BUCKET_ENTRIES = 4;
  localparam int HOST_BUCKETS_A = REDUCED ? 28 : 5120;
  localparam int HOST_BUCKETS_B = REDUCED ? 12 : 512;
  localparam int HOST_SEARCH_READS = 32;
  localparam int LONG_ROUTES_PER_64 = 8;

  function automatic int host_capacity(bit table_b);
    return HOST_WAYS * HOST_BUCKET_ENTRIES * (table_b ? HOST_BUCKETS_B : HOST_BUCKETS_A);
  endfunction

  // 0 tree, 1 host table A, 2 host table B
  function automatic int host_table(prefix_s p);
    if (!is_host_route(p)) return 0;
    return (p.family && p.len < 128) ? 2 : 1;
  endfunction

  function automatic string prefix_id(prefix_s p);
    return $sformatf("%0d %0d %h %0d", p.vrf & VRF_MASK, p.family, prefix_clean(p.family, p.addr, p.len), p.len);
  endfunction

  function automatic string long_group(prefix_s p);
    return $sformatf("%0d %h", p.vrf & VRF_MASK, p.addr[127:64]);
  endfunction

  // host keys as the backdoor image stores and hashes them
  function automatic bit [HOST_KEY_MAX_W-1:0] host_entry_key(prefix_s p);
    bit [VRF_IDX_W-1:0] vrf;
    bit [127:0] addr;
    vrf = VRF_IDX_W'(p.vrf);
    addr = p.family ? p.addr : {96'b0, p.addr[31:0]};
    if (host_table(p) == 2) return HOST_KEY_MAX_W'({vrf, addr, PLEN_W'(p.len)});
    return HOST_KEY_MAX_W'({vrf, p.family, addr});
  endfunction

  // the package's hash places routes for the tests, as the backdoor image does, and is never an expected value
  function automatic int host_hash_bucket(prefix_s p, int way);
    bit [HOST_KEY_MAX_W-1:0] key;
    bit table_b;
    table_b = host_table(p) == 2;
    key = table_b ? HOST_KEY_MAX_W'({VRF_IDX_W'(p.vrf), p.addr[127:64], 64'b0, PLEN_W'(0)}) : host_entry_key(p);
    return host_bucket(key, table_b ? HOST_B_SEED : HOST_A_SEED, way, table_b ? HOST_B_BUCKETS : HOST_A_BUCKETS);
  endfunction

  // way and bucket where the image holds a route, way -1 where it holds none
  function automatic void host_spot(bf_host_image image, prefix_s p, output int way, output int bucket);
    bit [HOST_KEY_MAX_W-1:0] key;
    key = host_entry_key(p);
    way = -1;
    bucket = -1;
    for (int w = 0; w < HOST_WAYS; w++) begin
      if (host_table(p) == 1)
        for (int b = 0; b < HOST_A_BUCKETS; b++)
          for (int e = 0; e < image.used_a[w][b]; e++)
            if (image.rows_a[w][b][e*HOST_ENTRY_A_W+:HOST_A_KEY_W] == key[HOST_A_KEY_W-1:0]) begin
              way = w;
              bucket = b;
            end
      if (host_table(p) == 2)
        for (int b = 0; b < HOST_B_BUCKETS; b++)
          for (int e = 0; e < image.used_b[w][b]; e++)
            if (image.rows_b[w][b][e*HOST_ENTRY_B_W+:HOST_B_KEY_W] == key[HOST_B_KEY_W-1:0]) begin
              way = w;
              bucket = b;
            end
    end
  endfunction

  // top len bits of the family's address field
  function automatic bit [127:0] family_mask(bit family, int len);
    bit [128:0] keep;
    if (!family) begin
      keep = ~((129'd1 << (32 - len)) - 1);
      return {96'b0, keep[31:0]};
    end
    keep = ~((129'd1 << (128 - len)) - 1);
    return keep[127:0];
  endfunction

  // routes of every length, with host routes nested under tree routes and under each other
  class bf_host_route_item extends bf_route_item;
    rand bit host;
    rand int unsigned long_pick;
    rand int unsigned short_pick;
    rand int unsigned keep_low;
    int host_percent;
    int long_percent;

    // the lengths go through picks whose dists stand at the top level, because Verilator's solver failed
    // most draws with the dists nested under the host and family conditions
    constraint c_pick {
      host dist {1'b1 := host_percent, 1'b0 := 100 - host_percent};
      long_pick dist {0 := 100 - long_percent, 1 := 8, 2 := 8, 3 := long_percent - 16};
      short_pick dist {0 := 3, 1 := 12, 2 := 85};
    }

    constraint c_length {
      host && !family -> len == 32;
      host && family && !HOST_EN -> len == 64;
      host && family && HOST_EN && long_pick == 0 -> len == 128;
      host && family && HOST_EN && long_pick == 1 -> len == 65;
      host && family && HOST_EN && long_pick == 2 -> len == 127;
      host && family && HOST_EN && long_pick == 3 -> len inside {[66:126]};
      !host && short_pick == 0 -> len == 0;
      !host && short_pick == 1 && family -> len == 64;
      !host && short_pick != 0 && !family -> len inside {[1:31]};
      !host && short_pick == 2 && family -> len inside {[1:63]};
    }

    constraint c_keep_low {
      keep_low <= ((len > 64) ? len - 64 : 0);
    }

    // host table B routes get random bits below the /64 too
    function void post_randomize();
      super.post_randomize();
      if (family && len > 64) begin
        bit [127:0] noise;
        noise = bf_stimulus::random_address();
        for (int b = 0; b < 64; b++) if (63 - b >= keep_low) addr[b] = noise[b];
        addr = prefix_clean(family, addr, len);
      end
    endfunction
  endclass

  class bf_host_stimulus extends bf_stimulus;
    int host_percent;
    int long_percent;

    function new(int anchor_count = 6);
      super.new(anchor_count);
      host_percent = 40;
      long_percent = 50;
    endfunction

    virtual function bf_route_item new_route_item();
      bf_host_route_item item;
      item = new();
      return item;
    endfunction

    virtual function void setup_item(bf_route_item item, int vrf_count, bit allow_v6, int groups_set);
      bf_host_route_item host_item;
      super.setup_item(item, vrf_count, allow_v6, groups_set);
      if ($cast(host_item, item)) begin
        host_item.host_percent = host_percent;
        host_item.long_percent = long_percent;
      end
    endfunction

    // inside, at the ends of and just outside a random prefix of the vrf
    virtual function bit [127:0] random_key(bf_tables t, bit [VRF_W-1:0] vrf, bit family);
      int candidates[$];
      int roll;
      prefix_s p;
      bit [127:0] noise;
      bit [127:0] mask;
      bit [127:0] width;
      bit [127:0] first;
      bit [127:0] key;
      int pick;
      noise = random_address();
      foreach (t.prefixes[i])
        if (t.prefixes[i].vrf == (vrf & VRF_MASK) && t.prefixes[i].family == family) candidates.push_back(i);
      roll = $urandom_range(99);
      if (candidates.size() == 0 || roll < 12) return noise;
      pick = $urandom_range(candidates.size() - 1);
      p = t.prefixes[candidates[pick]];
      width = family_mask(family, family ? 128 : 32);
      mask = family_mask(family, p.len);
      first = p.addr & mask;
      if (roll < 22) key = first;
      else if (roll < 32) key = first | (width & ~mask);
      else if (roll < 40) key = (first | (width & ~mask)) + 128'd1;
      else if (roll < 48) key = first - 128'd1;
      else if (roll < 54 && p.len > 0) key = first ^ (128'd1 << ((family ? 128 : 32) - $urandom_range(p.len, 1)));
      else key = first | (noise & width & ~mask);
      key &= width;
      if (!family) return {noise[127:32], key[31:0]};
      return key;
    endfunction
  endclass

  // acl rules whose keys come from requests, so lookups can be steered onto them
  class bf_acl_stimulus;
    bf_host_stimulus routes;
    bit [15:0] slot_low[2][PORT_RANGES];
    bit [15:0] slot_high[2][PORT_RANGES];
    int vrfs[$];
    int rule_limit;
    int rank_span;

    function new(bf_host_stimulus route_stimulus, int request_vrfs[$]);
      routes = route_stimulus;
      vrfs = request_vrfs;
      rule_limit = 40;
      rank_span = 64;
      layout();
    endfunction

    // 32 disjoint slots per port, so ranges drawn inside their own slot never overlap
    function void layout();
      for (int side = 0; side < 2; side++) begin
        int bounds[$];
        while (bounds.size() < 2 * PORT_RANGES - 2) begin
          int value;
          value = $urandom_range(65534, 1);
          if (!(value inside {bounds})) bounds.push_back(value);
        end
        bounds.push_back(0);
        bounds.push_back(65535);
        bounds.sort();
        for (int r = 0; r < PORT_RANGES; r++) begin
          slot_low[side][r] = 16'(bounds[2*r]);
          slot_high[side][r] = 16'(bounds[2*r+1]);
        end
      end
    endfunction

    function bf_record range_record(int side, int number, bit whole);
      bf_record r;
      int low;
      int high;
      r = new(REC_RANGE_SET);
      r.range_side = side;
      r.range_number = number;
      low = slot_low[side][number];
      high = slot_high[side][number];
      if (!whole) begin
        int roll;
        roll = $urandom_range(9);
        if (roll == 0) begin
          r.range_low = 16'(high);
          r.range_high = 16'(low);
          if (low == high) r.range_low = (low == 65535) ? 16'd0 : 16'(low + 1);
          return r;
        end
        if (roll == 1) high = low;
        else begin
          low = $urandom_range(high, low);
          high = $urandom_range(high, low);
        end
      end
      r.range_low = 16'(low);
      r.range_high = 16'(high);
      return r;
    endfunction

    function acl_tuple_s random_descriptor();
      acl_tuple_s d;
      d.family = IPV6_EN ? 1'($urandom_range(3) == 0) : 1'b0;
      d.vrf_exact = 1'($urandom_range(1));
      d.protocol_exact = 1'($urandom_range(1));
      d.src_mode = $urandom_range(2);
      d.dst_mode = $urandom_range(2);
      d.src_len = random_length(d.family);
      d.dst_len = random_length(d.family);
      d.src_enable = $urandom;
      d.dst_enable = $urandom;
      if ($urandom_range(4) == 0) d.src_enable = 32'hFFFF_FFFF;
      return d;
    endfunction

    function int random_length(bit family);
      int width;
      int roll;
      width = family ? 128 : 32;
      roll = $urandom_range(9);
      if (roll == 0) return 0;
      if (roll == 1) return width;
      return $urandom_range(width, 1);
    endfunction

    function bf_record tuple_record(int tuple, acl_tuple_s d);
      bf_record r;
      r = new(REC_TUPLE_SET);
      r.tuple = tuple;
      r.descriptor = d;
      return r;
    endfunction

    function acl_action_s random_action(int nh_entries, int group_entries);
      acl_action_s a;
      int roll;
      roll = $urandom_range(9);
      a.action = (roll < 4) ? ACL_DO_PERMIT : (roll < 7) ? ACL_DO_DENY : ACL_DO_REDIRECT;
      a.ecmp = (group_entries > 0) && ($urandom_range(2) == 0);
      a.index = a.ecmp ? 16'($urandom_range(group_entries - 1)) : 16'($urandom_range(nh_entries - 1));
      a.count = 14'($urandom);
      return a;
    endfunction

    function bf_record default_record(int nh_entries, int group_entries);
      bf_record r;
      r = new(REC_DEFAULT_SET);
      r.acl_action = random_action(nh_entries, group_entries);
      return r;
    endfunction

    // a request whose key in the tuple is the one given, its other bits from the base request
    function request_t request_for(bf_acl acl, int tuple, acl_key_s key, request_t base);
      request_t q;
      acl_tuple_s d;
      bit [127:0] mask;
      d = acl.tuples[tuple];
      q = base;
      q.family = d.family;
      if (d.vrf_exact) q.vrf = VRF_W'(key.vrf);
      if (d.protocol_exact) q.protocol = key.protocol;
      mask = family_mask(d.family, d.src_len);
      q.src_addr = (key.src_addr & mask) | (base.src_addr & ~mask);
      mask = family_mask(d.family, d.dst_len);
      q.dst_addr = (key.dst_addr & mask) | (base.dst_addr & ~mask);
      q.src_port = port_for(acl, 0, d.src_mode, key.src_port);
      q.dst_port = port_for(acl, 1, d.dst_mode, key.dst_port);
      return q;
    endfunction

    function bit [15:0] port_for(bf_acl acl, int side, int mode, bit [15:0] value);
      int low;
      int high;
      int roll;
      if (mode == ACL_PORT_ANY) return 16'($urandom);
      if (mode == ACL_PORT_EXACT) return value;
      low = acl.range_low[side][value];
      high = acl.range_high[side][value];
      if (low > high) return 16'($urandom);
      roll = $urandom_range(3);
      if (roll == 0) return 16'(low);
      if (roll == 1) return 16'(high);
      return 16'($urandom_range(high, low));
    endfunction

    // a key of the tuple taken from a random request, 0 when the request cannot match
    function bit random_key(bf_acl acl, int tuple, bf_tables t, output acl_key_s key);
      request_t q;
      int vrf_list[$];
      acl_tuple_s d;
      d = acl.tuples[tuple];
      vrf_list = vrfs;
      for (int tries = 0; tries < 20; tries++) begin
        q = routes.random_request(t, vrf_list, 1'b0);
        q.family = d.family;
        if (d.family) q.dst_addr = routes.random_key(t, q.vrf, 1'b1);
        if (d.src_mode == ACL_PORT_RANGE) q.src_port = port_in_enabled(acl, 0, d.src_enable);
        if (d.dst_mode == ACL_PORT_RANGE) q.dst_port = port_in_enabled(acl, 1, d.dst_enable);
        if ($urandom_range(3) == 0) q.protocol = 8'($urandom_range(2) * 11 + 6);
        if (acl.request_key(tuple, q, key)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit [15:0] port_in_enabled(bf_acl acl, int side, bit [31:0] enable);
      int picks[$];
      int r;
      int pick;
      for (int n = 0; n < PORT_RANGES; n++)
        if (enable[n] && acl.range_low[side][n] <= acl.range_high[side][n]) picks.push_back(n);
      if (picks.size() == 0) return 16'($urandom);
      pick = $urandom_range(picks.size() - 1);
      r = picks[pick];
      return 16'($urandom_range(acl.range_high[side][r], acl.range_low[side][r]));
    endfunction

    function bf_record rule_record(bit add, int tuple, acl_key_s key, int nh_entries, int group_entries);
      bf_record r;
      r = new(add ? REC_ACL_ADD : REC_ACL_DEL);
      r.tuple = tuple;
      r.acl_key = key;
      r.rank = $urandom_range(rank_span - 1);
      if ($urandom_range(7) == 0) r.rank = $urandom_range(16383);
      r.acl_action = random_action(nh_entries, group_entries);
      return r;
    endfunction
  endclass

  class bf_table_tests extends bf_recovery_tests;
    bf_host_stimulus table_stim;
    bf_acl_stimulus acl_stim;
    int route_vrfs[$];
    int lookup_vrfs[$];
    int acl_steer_percent;
    longint table_lead;

    function new(bf_card_agent cards[$], bf_fabric network, bf_backdoor tables, string name);
      super.new(cards, network, tables, name);
      table_lead = 20000;
      acl_steer_percent = 0;
    endfunction

    virtual task run_more();
      case (test_name)
        "host_churn": test_host_churn();
        "host_same_address": test_host_same_address();
        "host_long_limit": test_host_long_limit();
        "host_kick_bound": test_host_kick_bound();
        "host_entry_counts": test_host_entry_counts();
        "host_move_race": test_host_move_race();
        "acl_churn": test_acl_churn();
        "acl_directed": test_acl_directed();
        "acl_kick_bound": test_acl_kick_bound();
        "acl_minimal": test_acl_minimal();
        "acl_capacity": test_acl_capacity();
        "ecc": test_ecc();
        "restore_errors": test_restore_errors();
        "log_overflow": test_log_overflow();
        default: super.run_more();
      endcase
    endtask

    // setup
    function bf_host_stimulus host_stimulus();
      bf_host_stimulus s;
      s = new();
      s.nh_entries = 16;
      s.group_entries = 8;
      if (!HOST_EN) s.host_percent = 10;
      return s;
    endfunction

    task start(int count);
      table_stim = host_stimulus();
      start_cards(count, 1'b1);
      tables_vrfs(route_vrfs, lookup_vrfs);
      acl_stim = new(table_stim, lookup_vrfs);
    endtask

    // lookups at 15 in 16, some steered onto acl rules
    task feed_mixed(int card);
      bf_card_agent a;
      a = agents[card];
      while (!feed_stop) begin
        request_t q;
        bf_tables t;
        int epoch;
        while (a.requests.size() >= 16 && !feed_stop) @(negedge clock_if.clk);
        epoch = $urandom_range(1);
        t = a.model.tables[epoch];
        q = table_stim.random_request(t, lookup_vrfs, 1'b1);
        if (ACL_EN && $urandom_range(99) < acl_steer_percent) q = steered_request(t, q);
        a.requests.push_back(q);
      end
    endtask

    function request_t steered_request(bf_tables t, request_t q);
      int tuples[$];
      int tuple;
      int pick;
      int rule_pick;
      acl_rule_s rule;
      request_t steered;
      foreach (t.acl.rules[n]) if (t.acl.rules[n].size() > 0) tuples.push_back(n);
      if (tuples.size() == 0) return q;
      pick = $urandom_range(tuples.size() - 1);
      tuple = tuples[pick];
      rule_pick = $urandom_range(t.acl.rules[tuple].size() - 1);
      rule = t.acl.rules[tuple][rule_pick];
      if (q.family != t.acl.tuples[tuple].family) q.dst_addr = table_stim.random_key(t, q.vrf, t.acl.tuples[tuple].family);
      steered = acl_stim.request_for(t.acl, tuple, rule.key, q);

      // a near miss now and then
      if ($urandom_range(7) == 0) steered.src_port ^= 16'(1 << $urandom_range(15));
      if ($urandom_range(7) == 0) steered.protocol ^= 8'(1 << $urandom_range(7));
      return steered;
    endfunction

    task mixed_traffic_on(int mask, bit full_rate = 1'b0);
      feed_stop = 1'b0;
      for (int c = 0; c < card_count; c++) begin
        if (mask[c]) begin
          fork
            automatic int card = c;
            feed_mixed(card);
            if (!full_rate) vary_gaps(card, 1 << 30);
            tally_results(card);
          join_none
        end
      end
    endtask

    // kinds of results seen, so a test can show it reached them
    task tally_results(int card);
      forever begin
        result_t r;
        @(posedge clock_if.clk);
        if (agents[card].vif.m_res_tvalid !== 1'b1) continue;
        r = result_t'(agents[card].vif.m_res_tdata);
        if (r.acl_hit) cover_hit($sformatf("result_acl_action_%0d", r.acl_action));
        if (!r.acl_hit && r.acl_action != 0) cover_hit("result_acl_default_action");
        if (r.acl_hit && r.acl_action == ACL_DO_REDIRECT && r.source == 0) cover_hit("result_redirect_without_route");
        if (r.route_hit) cover_hit($sformatf("result_source_%0d", r.source));
      end
    endtask

    // counts once the replay after the last decision has ended
    task expect_table_counts(int card);
      bit [31:0] status;
      int count_a;
      int count_b;
      bf_tables t;
      agents[card].wait_batch_state(BATCH_IDLE, 100000, status);
      check(status[2:0] == BATCH_IDLE, $sformatf("card %0d: batch state %0d long after a decision", card, status[2:0]));
      t = agents[card].model.tables[agents[card].model.active];
      if (HOST_EN) begin
        count_a = 0;
        count_b = 0;
        foreach (t.prefixes[i]) begin
          if (host_table(t.prefixes[i]) == 1) count_a++;
          if (host_table(t.prefixes[i]) == 2) count_b++;
        end
        agents[card].reg_expect(REG_HOST_COUNT_A, 32'(count_a), 32'h0000_FFFF, "HOST_COUNT_A");
        agents[card].reg_expect(REG_HOST_COUNT_B, 32'(count_b), 32'h0000_FFFF, "HOST_COUNT_B");
      end
      if (ACL_EN)
        for (int k = 0; k < TUPLES / 2; k++)
          agents[card].reg_expect(REG_ACL_ENTRIES0 + 16'(4 * k), {16'(t.acl.rules[2*k+1].size()), 16'(t.acl.rules[2*k].size())},
                                  32'hFFFF_FFFF, $sformatf("RULE_BUCKET_ENTRIES%0d", k));
    endtask

    task read_counts(int card, output bit [31:0] counts[2 + TUPLES / 2]);
      foreach (counts[i]) counts[i] = '0;
      if (HOST_EN) begin
        agents[card].reg_read(REG_HOST_COUNT_A, counts[0]);
        agents[card].reg_read(REG_HOST_COUNT_B, counts[1]);
      end
      if (ACL_EN) for (int k = 0; k < TUPLES / 2; k++) agents[card].reg_read(REG_ACL_ENTRIES0 + 16'(4 * k), counts[2 + k]);
    endtask

    // a batch that must fail with the reason given, then abort everywhere and leave every count as it was
    bit [31:0] pools_before[CARDS][POOL_LEVELS+1];
    bit [31:0] counts_before[CARDS][2 + TUPLES / 2];
    bit epoch_before[CARDS];

    task note_counts(int mask);
      for (int c = 0; c < card_count; c++) begin
        if (!mask[c]) continue;
        read_pools(c, pools_before[c]);
        read_counts(c, counts_before[c]);
        epoch_before[c] = agents[c].model.active;
      end
    endtask

    task failing_round(int mask, bf_batch b, int reason);
      note_counts(mask);
      deliver_batch(mask, b, BATCH_FAILED);
      failed_batch_done(mask, b, reason);
    endtask

    task failed_batch_done(int mask, bf_batch b, int reason);
      bit [31:0] pools_after[POOL_LEVELS+1];
      bit [31:0] counts_after[2 + TUPLES / 2];
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      for (int c = 0; c < card_count; c++) begin
        if (!mask[c]) continue;
        agents[c].reg_read(REG_BATCH_STATUS, status);
        check(status[7:4] == 4'(reason), $sformatf("card %0d: batch %0d failure reason %0d, expected %0d", c, b.number,
                                                   status[7:4], reason));
        agents[c].reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_FAILED), 32'(1 << IRQ_FAILED), "IRQ_STATUS batch failed");
      end
      coordinate(mask, b.number, table_lead, 400000, 600000, outcome);
      if (COORD_EN) agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, {16'(mask), 16'b0}, 32'hFFFF_FFFF, "COORD_VOTES of a failed batch");
      for (int c = 0; c < card_count; c++) begin
        if (!mask[c]) continue;
        check(outcome[c][IRQ_ABORT] && !outcome[c][IRQ_COMMIT], $sformatf("card %0d: outcome %h, expected abort", c, outcome[c]));
        // the supervisor alone sends no ABORT frame, so the model learns of its own abort from the interrupt
        if (outcome[c][IRQ_ABORT]) agents[c].abort_delivered(b.number);
      end
      settle(mask, 200000);
      for (int c = 0; c < card_count; c++) begin
        if (!mask[c]) continue;
        check(agents[c].model.active == epoch_before[c], $sformatf("card %0d: epoch changed by a failed batch", c));
        expect_table_counts(c);
        read_pools(c, pools_after);
        read_counts(c, counts_after);
        for (int l = 1; l <= POOL_LEVELS; l++)
          check(pools_after[l] == pools_before[c][l], $sformatf("card %0d: POOL_FREE%0d %0d after the abort, %0d before", c, l,
                                                                pools_after[l], pools_before[c][l]));
        foreach (counts_after[i])
          check(counts_after[i] == counts_before[c][i], $sformatf("card %0d: table count %0d reads %h after the abort, %h before", c,
                                                                  i, counts_after[i], counts_before[c][i]));
      end
      check_epochs(mask);
      clear_irqs(mask);
    endtask

    // a batch of next-hop sets only, to flip the epoch and show the old shadow
    function bf_batch quiet_batch(bit [BATCH_W-1:0] number);
      bf_batch b;
      bf_record r;
      b = new(number);
      r = new(REC_NH_SET);
      r.nh_index = NH_W'($urandom_range(table_stim.nh_entries - 1));
      r.nh_data = $urandom;
      b.records.push_back(r);
      return b;
    endfunction

    // route changes that keep the host tables below the load given, counting entries as the installer does
    function bf_batch host_batch(bf_card_model model, int routes, int percent, bit [BATCH_W-1:0] number);
      bf_batch b;
      bf_tables state;
      bf_tables active;
      bit in_use[2][string];
      int long_count[string];
      b = new(number);
      active = model.tables[model.active];
      state = model.shadow().copy();
      foreach (active.prefixes[i]) begin
        prefix_s p;
        p = active.prefixes[i];
        if (host_table(p) != 0) in_use[host_table(p) - 1][prefix_id(p)] = 1'b1;
        if (host_table(p) == 2) long_count[long_group(p)] = long_count.exists(long_group(p)) ? long_count[long_group(p)] + 1 : 1;
      end
      for (int i = 0; i < routes; i++) begin
        int roll;
        prefix_s p;
        int pick;
        roll = $urandom_range(99);
        if (roll < 25 && state.prefixes.size() > 0) begin
          pick = $urandom_range(state.prefixes.size() - 1);
          p = state.prefixes[pick];
          b.records.push_back(table_stim.route_delete(p));
          state.remove(p.vrf, p.family, p.addr, p.len);
          // an entry added in this batch is freed at once
          if (host_table(p) != 0 && active.find(p.vrf, p.family, p.addr, p.len) < 0) begin
            in_use[host_table(p) - 1].delete(prefix_id(p));
            if (host_table(p) == 2) long_count[long_group(p)]--;
          end
        end else if (roll < 40 && state.prefixes.size() > 0) begin
          pick = $urandom_range(state.prefixes.size() - 1);
          p = state.prefixes[pick];
          p.ecmp = $urandom_range(3) == 0;
          p.index = p.ecmp ? NH_W'($urandom_range(table_stim.group_entries - 1)) : NH_W'($urandom_range(table_stim.nh_entries - 1));
          b.records.push_back(table_stim.route_add(p));
          state.add(p);
        end else begin
          int table_index;
          bit family;
          int vrf_pick;
          family = IPV6_EN ? 1'($urandom_range(1)) : 1'b0;
          vrf_pick = $urandom_range(route_vrfs.size() - 1);
          p = table_stim.random_prefix(VRF_W'(route_vrfs[vrf_pick]), family, table_stim.group_entries);
          table_index = host_table(p);
          if (table_index != 0 && state.find(p.vrf, p.family, p.addr, p.len) < 0 &&
              !in_use[table_index - 1].exists(prefix_id(p))) begin
            if (in_use[table_index - 1].num() + 1 > host_capacity(table_index == 2) * percent / 100) continue;
            if (table_index == 2 && long_count.exists(long_group(p)) && long_count[long_group(p)] >= LONG_ROUTES_PER_64) continue;
            in_use[table_index - 1][prefix_id(p)] = 1'b1;
            if (table_index == 2) long_count[long_group(p)] = long_count.exists(long_group(p)) ? long_count[long_group(p)] + 1 : 1;
          end
          b.records.push_back(table_stim.route_add(p));
          state.add(p);
        end
        if ($urandom_range(49) == 0) begin
          bf_record r;
          r = new(REC_NH_SET);
          r.nh_index = NH_W'($urandom_range(table_stim.nh_entries - 1));
          r.nh_data = $urandom;
          b.records.push_back(r);
        end
      end
      b.fill_covers(model.shadow());
      return b;
    endfunction

    function bf_batch routes_batch(prefix_s adds[$], prefix_s deletes[$], bf_tables shadow, bit [BATCH_W-1:0] number);
      bf_batch b;
      b = new(number);
      foreach (deletes[i]) b.records.push_back(table_stim.route_delete(deletes[i]));
      foreach (adds[i]) b.records.push_back(table_stim.route_add(adds[i]));
      b.fill_covers(shadow);
      return b;
    endfunction

    // host tests
    task test_host_churn();
      int mask;
      int cards;
      cards = 1;
      mask = (1 << cards) - 1;
      min_results = 20000;
      start(cards);
      fabric.drop_percent = 3;
      fabric.duplicate_percent = 3;
      mixed_traffic_on(mask, 1'b1);
      commit_round(mask, first_batch(table_stim, 16'd1), table_lead, 1'b1);
      for (int n = 2; n <= 11; n++) begin
        commit_round(mask, host_batch(agents[0].model, 40, 60, 16'(n)), table_lead, 1'b1);
        for (int c = 0; c < cards; c++) begin
          check_reachable(c);
          expect_table_counts(c);
        end
      end
      traffic_off(mask);
      if (HOST_EN)
        for (int source = 1; source <= 3; source++)
          check(cover_count($sformatf("result_source_%0d", source)) >= 100,
                $sformatf("only %0d results from route source %0d", cover_count($sformatf("result_source_%0d", source)), source));
    endtask

    // a host route and a tree route over one address, each deleted in turn
    task test_host_same_address();
      prefix_s pairs[$];
      prefix_s none[$];
      prefix_s hosts[$];
      prefix_s trees[$];
      int number;
      min_results = 10000;
      start(1);
      mixed_traffic_on(1);
      commit_round(1, first_batch(table_stim, 16'd1), table_lead, 1'b1);
      pairs.push_back('{vrf: 1, family: 0, addr: 128'h0A01_0203, len: 32, ecmp: 0, index: 3});
      pairs.push_back('{vrf: 1, family: 0, addr: 128'h0A01_0200, len: 24, ecmp: 0, index: 4});
      pairs.push_back('{vrf: 2, family: 0, addr: 128'hC0A8_0001, len: 32, ecmp: 1, index: 2});
      pairs.push_back('{vrf: 2, family: 0, addr: 128'hC0A8_0000, len: 31, ecmp: 0, index: 5});
      pairs.push_back('{vrf: 3, family: 0, addr: 128'hFFFF_FFFF, len: 32, ecmp: 0, index: 6});
      pairs.push_back('{vrf: 3, family: 0, addr: 128'h0, len: 0, ecmp: 0, index: 7});
      if (IPV6_EN) begin
        pairs.push_back('{vrf: 1, family: 1, addr: 128'h2001_0DB8_0000_0001_0000_0000_0000_0001, len: 128, ecmp: 0, index: 8});
        pairs.push_back('{vrf: 1, family: 1, addr: 128'h2001_0DB8_0000_0001_0000_0000_0000_0000, len: 64, ecmp: 0, index: 9});
        pairs.push_back('{vrf: 4, family: 1, addr: 128'h2001_0DB8_0000_0002_8000_0000_0000_0000, len: 65, ecmp: 1, index: 3});
        pairs.push_back('{vrf: 4, family: 1, addr: 128'h2001_0DB8_0000_0002_0000_0000_0000_0000, len: 63, ecmp: 0, index: 10});
        pairs.push_back('{vrf: 5, family: 1, addr: 128'h2001_0DB8_0000_0003_FFFF_FFFF_FFFF_FFFE, len: 127, ecmp: 0, index: 11});
        pairs.push_back('{vrf: 5, family: 1, addr: 128'h2001_0DB8_0000_0003_FFFF_FFFF_FFFF_FFF0, len: 124, ecmp: 0, index: 12});
        pairs.push_back('{vrf: 5, family: 1, addr: 128'h2001_0DB8_0000_0003_0000_0000_0000_0000, len: 48, ecmp: 0, index: 13});
        pairs.push_back('{vrf: 6, family: 1, addr: {64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF}, len: 128, ecmp: 0, index: 14});
        pairs.push_back('{vrf: 6, family: 1, addr: {64'hFFFF_FFFF_FFFF_FFFF, 64'h0}, len: 64, ecmp: 0, index: 15});
      end
      foreach (pairs[i]) begin
        pairs[i].addr = prefix_clean(pairs[i].family, pairs[i].addr, pairs[i].len);
        if (is_host_route(pairs[i]) || (!pairs[i].family && pairs[i].len == 32)) hosts.push_back(pairs[i]);
        else trees.push_back(pairs[i]);
      end
      number = 2;
      if (!HOST_EN) begin
        bit [31:0] data;
        bit [1:0] resp;
        agents[0].axil_read(REG_HOST_COUNT_A, data, resp);
        check(resp == RESP_SLVERR, $sformatf("HOST_COUNT_A answered %0d in the build without host tables", resp));
      end
      for (int round = 0; round < 2; round++) begin
        prefix_s removed[$];
        if (round == 0) removed = hosts;
        else removed = trees;

        // both, then one of them deleted, then both again
        commit_round(1, routes_batch(pairs, none, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
        probe_pairs(pairs);
        commit_round(1, routes_batch(none, removed, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
        probe_pairs(pairs);
        expect_table_counts(0);
      end
      commit_round(1, routes_batch(pairs, none, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
      probe_pairs(pairs);
      expect_table_counts(0);
      traffic_off(1);
      for (int source = 1; source <= (HOST_EN ? 3 : 1); source++)
        check(cover_count($sformatf("result_source_%0d", source)) >= 20,
              $sformatf("only %0d results from route source %0d", cover_count($sformatf("result_source_%0d", source)), source));
    endtask

    // lookups at the ends of every prefix of the pairs, mixed into the running traffic
    task probe_pairs(prefix_s pairs[$]);
      bf_card_agent a;
      a = agents[0];
      repeat (4) begin
        foreach (pairs[i]) begin
          request_t q;
          bit [127:0] mask;
          bit [127:0] width;
          q = table_stim.random_request(a.model.tables[a.model.active], lookup_vrfs, 1'b1);
          q.vrf = pairs[i].vrf;
          q.family = pairs[i].family;
          mask = family_mask(pairs[i].family, pairs[i].len);
          width = family_mask(pairs[i].family, pairs[i].family ? 128 : 32);
          q.dst_addr = pairs[i].addr & mask;
          if ($urandom_range(1)) q.dst_addr |= width & ~mask;
          if (!pairs[i].family) q.dst_addr[127:32] = {$urandom, $urandom, $urandom};
          a.requests.push_back(q);
        end
      end
      hold_traffic(3000);
    endtask

    task hold_traffic(int cycles);
      repeat (cycles) @(negedge clock_if.clk);
    endtask

    // eight long routes of one vrf and /64 fill their bucket pair, and a ninth fails its batch
    task test_host_long_limit();
      prefix_s group[$];
      prefix_s none[$];
      prefix_s ninth[$];
      prefix_s gone[$];
      bit [127:0] base;
      bf_batch b;
      int number;
      min_results = 8000;
      start(1);
      if (!HOST_EN) begin
        check(1'b0, "host_long_limit needs a build with host tables");
        return;
      end
      mixed_traffic_on(1);
      commit_round(1, first_batch(table_stim, 16'd1), table_lead, 1'b1);
      base = {64'h2001_0DB8_00AB_0000 ^ 64'($urandom), 64'h0};
      while (group.size() < LONG_ROUTES_PER_64) begin
        prefix_s p;
        bit duplicate;
        p.vrf = 3;
        p.family = 1'b1;
        p.len = $urandom_range(127, 65);
        p.addr = prefix_clean(1'b1, {base[127:64], $urandom, $urandom}, p.len);
        p.ecmp = 1'b0;
        p.index = NH_W'($urandom_range(table_stim.nh_entries - 1));
        duplicate = 1'b0;
        foreach (group[i]) if (prefix_id(group[i]) == prefix_id(p)) duplicate = 1'b1;
        if (!duplicate) group.push_back(p);
      end
      number = 2;
      commit_round(1, routes_batch(group, none, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
      hold_traffic(2000);
      expect_table_counts(0);

      // a new next hop for one route and then for all eight, in place in the full pair
      for (int round = 0; round < 2; round++) begin
        prefix_s changed[$];
        foreach (group[i]) begin
          if (round == 0 && i != 3) continue;
          group[i].index = NH_W'((group[i].index + 1 + $urandom_range(table_stim.nh_entries - 2)) % table_stim.nh_entries);
          changed.push_back(group[i]);
        end
        commit_round(1, routes_batch(changed, none, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
        hold_traffic(2000);
        expect_table_counts(0);
      end
      cover_hit("host_full_pair_changed");

      // a ninth route of the /64, alone and beside a delete of one of the eight
      begin
        prefix_s p;
        p = group[0];
        p.len = 96;
        p.addr = prefix_clean(1'b1, {base[127:64], 64'hFEDC_BA98_0000_0000}, 96);
        foreach (group[i]) if (prefix_id(group[i]) == prefix_id(p)) p.len = 97;
        p.addr = prefix_clean(1'b1, p.addr, p.len);
        ninth.push_back(p);
      end
      b = routes_batch(ninth, none, agents[0].model.shadow(), 16'(number++));
      failing_round(1, b, REASON_LONG_ROUTES);
      gone.push_back(group[5]);
      b = routes_batch(ninth, gone, agents[0].model.shadow(), 16'(number++));
      failing_round(1, b, REASON_LONG_ROUTES);
      hold_traffic(2000);

      // the delete alone, then the ninth fits
      commit_round(1, routes_batch(none, gone, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
      commit_round(1, routes_batch(ninth, none, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
      hold_traffic(2000);
      expect_table_counts(0);
      traffic_off(1);
    endtask

    // entries in use through adds, changes and deletes within and across batches
    // next-hop records that take more entries of the touched log than it holds, then a batch that fits
    task test_log_overflow();
      bf_batch b;
      int number;
      int restore_start;
      int restore_end;
      bit [31:0] status;
      min_results = 4000;
      start(1);
      mixed_traffic_on(1);
      commit_round(1, first_batch(table_stim, 16'd1), table_lead, 1'b1);
      number = 2;

      // five next hops in turn, so that every write is four entries past its last one and takes a new entry
      b = new(16'(number++));
      for (int i = 0; i < SPEC_TOUCHED_LOG + 8; i++) begin
        bf_record r;
        r = new(REC_NH_SET);
        r.nh_index = NH_W'(i % 5);
        r.nh_data = $urandom;
        b.records.push_back(r);
      end

      // the overflow makes the restore copy every next hop, so its length is measured from the
      // first read of state replaying to the first read of state failed
      note_counts(1);
      agents[0].send_batch(b);
      restore_start = -1;
      restore_end = -1;
      for (int n = 0; n < 800000; n += 8) begin
        agents[0].reg_read(REG_BATCH_STATUS, status);
        if (status[2:0] == BATCH_REPLAY && restore_start < 0) restore_start = agents[0].cycle();
        if (status[2:0] == BATCH_FAILED) begin
          restore_end = agents[0].cycle();
          break;
        end
        agents[0].wait_cycles(8);
      end
      check(restore_start >= 0 && restore_end > restore_start,
            $sformatf("restore after the overflow not seen (replaying from %0d, failed from %0d)", restore_start, restore_end));
      check(status[31:16] == b.number, $sformatf("batch status names batch %0d, expected %0d", status[31:16], b.number));
      $display("MEASURE log_overflow: restore after the touched-log overflow %0d cycles for %0d next hops", restore_end - restore_start,
               NH_ENTRIES);
      failed_batch_done(1, b, REASON_LOG_OVERFLOW);
      hold_traffic(2000);

      b = new(16'(number++));
      for (int i = 0; i < 5; i++) begin
        bf_record r;
        r = new(REC_NH_SET);
        r.nh_index = NH_W'(i);
        r.nh_data = $urandom;
        b.records.push_back(r);
      end
      commit_round(1, b, table_lead, 1'b1);
      hold_traffic(2000);
      traffic_off(1);
    endtask

    task test_host_entry_counts();
      prefix_s routes[$];
      prefix_s none[$];
      prefix_s one[$];
      bf_batch b;
      int number;
      min_results = 4000;
      start(1);
      if (!HOST_EN) begin
        check(1'b0, "host_entry_counts needs a build with host tables");
        return;
      end
      mixed_traffic_on(1);
      commit_round(1, first_batch(table_stim, 16'd1), table_lead, 1'b1);
      number = 2;
      routes.push_back('{vrf: 1, family: 0, addr: 128'h0A00_0001, len: 32, ecmp: 0, index: 1});
      routes.push_back('{vrf: 1, family: 1, addr: 128'h2001_0DB8_0000_0000_0000_0000_0000_0001, len: 128, ecmp: 0, index: 2});
      routes.push_back('{vrf: 1, family: 1, addr: 128'h2001_0DB8_0000_0000_8000_0000_0000_0000, len: 65, ecmp: 0, index: 3});

      // added and deleted in one batch
      foreach (routes[i]) begin
        one.delete();
        one.push_back(routes[i]);
        b = routes_batch(one, none, agents[0].model.shadow(), 16'(number++));
        b.records.push_back(table_stim.route_delete(routes[i]));
        commit_round(1, b, table_lead, 1'b1);
        expect_table_counts(0);
        cover_hit("host_count_add_delete_one_batch");
      end

      // added, then deleted in a later batch
      commit_round(1, routes_batch(routes, none, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
      expect_table_counts(0);
      commit_round(1, routes_batch(none, routes, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
      expect_table_counts(0);
      cover_hit("host_count_delete_later");

      // changed in place, then deleted and added again in one batch
      commit_round(1, routes_batch(routes, none, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
      foreach (routes[i]) routes[i].index = routes[i].index + 4;
      commit_round(1, routes_batch(routes, none, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
      expect_table_counts(0);
      cover_hit("host_count_change");
      b = routes_batch(none, routes, agents[0].model.shadow(), 16'(number++));
      foreach (routes[i]) b.records.push_back(table_stim.route_add(routes[i]));
      commit_round(1, b, table_lead, 1'b1);
      expect_table_counts(0);
      cover_hit("host_count_delete_add");

      // a failed batch leaves the counts as they were
      b = routes_batch(none, routes, agents[0].model.shadow(), 16'(number++));
      begin
        bf_record r;
        r = new(REC_BATCH_END);
        r.raw_kind = 13;
        r.raw_words = 2;
        b.records.push_back(r);
      end
      failing_round(1, b, REASON_MALFORMED);
      hold_traffic(1000);
      traffic_off(1);
    endtask

    // table A filled until an add finds no free entry within the search bound
    task test_host_kick_bound();
      int number;
      int placed;
      bit failed;
      min_results = 8000;
      start(1);
      if (!HOST_EN) begin
        check(1'b0, "host_kick_bound needs a build with host tables");
        return;
      end
      mixed_traffic_on(1);
      commit_round(1, first_batch(table_stim, 16'd1), table_lead, 1'b1);
      number = 2;
      placed = 0;
      failed = 1'b0;
      while (!failed && placed < host_capacity(1'b0)) begin
        bf_batch b;
        bf_tables state;
        bit [31:0] status;
        bit [31:0] outcome[CARDS];
        state = agents[0].model.shadow().copy();
        note_counts(1);
        b = new(16'(number++));
        while (b.records.size() < 8) begin
          prefix_s p;
          int vrf_pick;
          vrf_pick = $urandom_range(route_vrfs.size() - 1);
          p.vrf = VRF_W'(route_vrfs[vrf_pick]);
          p.family = IPV6_EN ? 1'($urandom_range(3) == 0) : 1'b0;
          p.len = p.family ? 128 : 32;
          p.addr = p.family ? table_stim.random_address() : {96'b0, $urandom};
          p.ecmp = 1'b0;
          p.index = NH_W'($urandom_range(table_stim.nh_entries - 1));
          if (state.find(p.vrf, p.family, p.addr, p.len) >= 0) continue;
          state.add(p);
          b.records.push_back(table_stim.route_add(p));
        end
        agents[0].send_batch(b);
        agents[0].wait_batch_state(BATCH_PREPARED, 800000, status);
        if (status[2:0] == BATCH_FAILED) begin
          failed = 1'b1;
          $display("MEASURE host_kick_bound: first failure with %0d of %0d entries of table A in use (%0d %%), reason %0d",
                   placed, host_capacity(1'b0), placed * 100 / host_capacity(1'b0), status[7:4]);
          failed_batch_done(1, b, REASON_NO_ENTRY);
          if (status[7:4] == REASON_NO_ENTRY) coverage().sample_corner(CORNER_KICK_BOUND_HOST);
        end else begin
          check(status[2:0] == BATCH_PREPARED, $sformatf("batch %0d state %0d", b.number, status[2:0]));
          coordinate(1, b.number, table_lead, 400000, 600000, outcome);
          check(outcome[0][IRQ_COMMIT], $sformatf("batch %0d not committed", b.number));
          settle(1, 200000);
          clear_irqs(1);
          placed += 8;
          expect_table_counts(0);
        end
      end
      check(failed, $sformatf("table A took %0d routes without a failed add", placed));
      check(placed >= host_capacity(1'b0) / 2, $sformatf("first failed add with table A %0d %% full", placed * 100 / host_capacity(1'b0)));

      // the old tables answer in both epochs
      commit_round(1, quiet_batch(16'(number++)), table_lead, 1'b1);
      hold_traffic(3000);
      commit_round(1, quiet_batch(16'(number++)), table_lead, 1'b1);
      hold_traffic(3000);
      expect_table_counts(0);
      traffic_off(1);
    endtask

    // a host route that must move to make room, looked up in every cycle while it moves
    bit race_window;
    prefix_s race_route;
    int race_accepted;
    int race_strays;
    int race_bubbles;

    function request_t race_request(prefix_s p);
      request_t q;
      bit [127:0] noise;
      q = table_stim.random_request(agents[0].model.tables[agents[0].model.active], lookup_vrfs, 1'b1);
      noise = table_stim.random_address();
      q.vrf = p.vrf;
      q.family = p.family;
      q.dst_addr = (p.addr & family_mask(p.family, p.len)) | (noise & ~family_mask(p.family, p.len));
      if (!p.family) q.dst_addr[127:32] = noise[127:32];
      return q;
    endfunction

    task race_feed();
      bf_card_agent a;
      a = agents[0];
      while (!feed_stop) begin
        while (a.requests.size() >= 16 && !feed_stop) @(negedge clock_if.clk);
        a.requests.push_back(race_request(race_route));
      end
    endtask

    // every cycle of the window that takes a lookup must take one of the moving route
    task race_watch();
      bf_card_agent a;
      a = agents[0];
      forever begin
        @(posedge clock_if.clk);
        if (!race_window) continue;
        if (a.vif.s_req_tready && !a.vif.s_req_tvalid) race_bubbles++;
        if (a.vif.s_req_tready && a.vif.s_req_tvalid) begin
          request_t q;
          q = request_t'(a.vif.s_req_tdata);
          if ((q.vrf & VRF_MASK) == race_route.vrf && q.family == race_route.family &&
              ((q.dst_addr ^ race_route.addr) & family_mask(race_route.family, race_route.len)) == '0)
            race_accepted++;
          else race_strays++;
        end
      end
    endtask

    function prefix_s host_route_in(bit table_b, bit [VRF_W-1:0] vrf, bit [63:0] upper);
      prefix_s p;
      p.vrf = vrf;
      p.ecmp = 1'b0;
      p.index = NH_W'($urandom_range(table_stim.nh_entries - 1));
      if (table_b) begin
        p.family = 1'b1;
        p.len = $urandom_range(127, 65);
        p.addr = prefix_clean(1'b1, {upper, $urandom, $urandom}, p.len);
      end else begin
        p.family = IPV6_EN ? 1'($urandom_range(1)) : 1'b0;
        p.len = p.family ? 128 : 32;
        p.addr = p.family ? table_stim.random_address() : {96'b0, $urandom};
      end
      return p;
    endfunction

    // a route with the buckets wanted and without those to avoid, -1 for none
    function bit host_route_with(bit table_b, bit [VRF_W-1:0] vrf, bit [63:0] upper, int want0, int want1, int avoid0, int avoid1,
                                 output prefix_s p);
      for (int tries = 0; tries < 40000; tries++) begin
        int b0;
        int b1;
        p = host_route_in(table_b, vrf, table_b && upper == '0 ? {$urandom, $urandom} : upper);
        b0 = host_hash_bucket(p, 0);
        b1 = host_hash_bucket(p, 1);
        if ((want0 >= 0 && b0 != want0) || (want1 >= 0 && b1 != want1) || b0 == avoid0 || b1 == avoid1) continue;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit [HOST_CODE_W-1:0] host_row_now(bit table_b, int way, int bucket);
      bit [HOST_CODE_W-1:0] code;
      backdoor.host(0, table_b, way, bucket, 1'b0, code);
      return code;
    endfunction

    task race_round(bit table_b, bit [VRF_W-1:0] vrf, ref int number);
      prefix_s pair_routes[$];
      prefix_s rivals[$];
      prefix_s outside[$];
      prefix_s none[$];
      prefix_s last;
      prefix_s p;
      bit [HOST_CODE_W-1:0] pair_before[2];
      bit [HOST_CODE_W-1:0] alternate_before;
      bit [63:0] upper;
      int a0;
      int b1;
      int alternate_way;
      int alternate_bucket;
      int mover;
      int fill;

      // a bucket pair, and one rival sharing each of its two buckets
      if (!host_route_with(table_b, vrf, '0, -1, -1, -1, -1, p)) return;
      upper = p.addr[127:64];
      a0 = host_hash_bucket(p, 0);
      b1 = host_hash_bucket(p, 1);
      pair_routes.push_back(p);
      for (int w = 0; w < 2; w++) begin
        prefix_s rival;
        if (!host_route_with(table_b, vrf, '0, w == 0 ? a0 : -1, w == 0 ? -1 : b1, w == 0 ? -1 : a0, w == 0 ? b1 : -1, rival)) begin
          check(1'b0, "no rival route found for a bucket pair");
          return;
        end
        rivals.push_back(rival);
      end
      pair_before[0] = host_row_now(table_b, 0, a0);
      pair_before[1] = host_row_now(table_b, 1, b1);
      commit_round(1, routes_batch(rivals, none, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
      expect_table_counts(0);

      // the rival written into the pair is the one that must move
      mover = -1;
      if (host_row_now(table_b, 0, a0) != pair_before[0]) mover = 0;
      if (host_row_now(table_b, 1, b1) != pair_before[1]) mover = (mover < 0) ? 1 : 2;
      if (mover < 0 || mover > 1) begin
        $display("NOTE host_move_race: %0d rivals placed in the pair, round skipped", mover < 0 ? 0 : 2);
        commit_round(1, routes_batch(none, rivals, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
        return;
      end
      alternate_way = mover == 0 ? 1 : 0;
      alternate_bucket = host_hash_bucket(rivals[mover], alternate_way);
      outside.push_back(rivals[1 - mover]);
      commit_round(1, routes_batch(none, outside, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);

      // seven more keys of the pair fill it
      fill = 2 * HOST_BUCKET_ENTRIES - 1;
      while (pair_routes.size() < fill + 1) begin
        bit duplicate;
        if (!host_route_with(table_b, vrf, table_b ? upper : '0, a0, b1, -1, -1, p)) begin
          check(1'b0, "no further key found for a bucket pair");
          return;
        end
        duplicate = 1'b0;
        foreach (pair_routes[i]) if (prefix_id(pair_routes[i]) == prefix_id(p)) duplicate = 1'b1;
        if (!duplicate) pair_routes.push_back(p);
      end
      last = pair_routes.pop_back();
      commit_round(1, routes_batch(pair_routes, none, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
      expect_table_counts(0);

      // the last key forces the rival out, under lookups of the rival alone
      race_route = rivals[mover];
      alternate_before = host_row_now(table_b, alternate_way, alternate_bucket);
      agents[0].drain();
      agents[0].gap_percent = 0;
      feed_stop = 1'b0;
      fork
        race_feed();
      join_none
      repeat (64) @(negedge clock_if.clk);
      race_window = 1'b1;
      begin
        prefix_s adds[$];
        bit [31:0] status;
        adds.push_back(last);
        commit_round(1, routes_batch(adds, none, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
        agents[0].wait_batch_state(BATCH_IDLE, 100000, status);
      end
      race_window = 1'b0;
      feed_stop = 1'b1;
      agents[0].drain();
      check(host_row_now(table_b, alternate_way, alternate_bucket) != alternate_before,
            $sformatf("table %s: the rival was not moved to way %0d bucket %0d", table_b ? "B" : "A", alternate_way, alternate_bucket));
      cover_hit($sformatf("host_move_raced_table_%s", table_b ? "B" : "A"));
      expect_table_counts(0);

      // empty the table for the next round
      pair_routes.push_back(last);
      pair_routes.push_back(rivals[mover]);
      commit_round(1, routes_batch(none, pair_routes, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);
      expect_table_counts(0);
    endtask

    task test_host_move_race();
      int number;
      min_results = 4000;
      start(1);
      if (!HOST_EN) begin
        check(1'b0, "host_move_race needs a build with host tables");
        return;
      end
      race_window = 1'b0;
      race_accepted = 0;
      race_strays = 0;
      race_bubbles = 0;
      fork
        race_watch();
      join_none
      commit_round(1, first_batch(table_stim, 16'd1), table_lead, 1'b1);
      number = 2;
      for (int round = 0; round < 6; round++)
        race_round(round % 2 == 0, VRF_W'(route_vrfs[round % route_vrfs.size()]), number);
      check(race_strays == 0 && race_bubbles == 0,
            $sformatf("%0d lookups of other routes and %0d idle cycles while a route moved", race_strays, race_bubbles));
      for (int t = 0; t < 2; t++)
        check(cover_count($sformatf("host_move_raced_table_%s", t ? "B" : "A")) >= 2,
              $sformatf("fewer than two moves raced in table %s", t ? "B" : "A"));
      $display("MEASURE host_move_race: %0d lookups of moving routes", race_accepted);
    endtask

    // memory errors, one damaged word at a time
    typedef struct {
      int table_id;
      int level;
      int addr;
      int member;
      int way;
      int bucket;
      int tuple;
      acl_key_s key;
      string name;
    } target_s;

    bf_tree_image ecc_image;
    bf_tables ecc_tables;
    bf_host_image ecc_host;

    // bucket in the damaged way of every host key whose place there is known, by host_read_key
    int host_way_bucket[string];

    // whether a lookup reads and counts the target, -1 where that is not known from the specification
    function int reads_target(request_t q, target_s target);
      bf_card_model model;
      bit epoch;
      result_t r;
      model = agents[0].model;
      epoch = model.active;
      if (q.family && !IPV6_EN) return 0;
      r = model.answer(q, epoch);
      case (target.table_id)
        0, 1, 2, 3, 4, 5: begin
          longint path[$];
          void'(ecc_image.walk(epoch, q.vrf & VRF_MASK, q.family, address_key(q.family, q.dst_addr), path));
          foreach (path[i]) if (path[i] == bf_tree_image::node_key(target.level, target.addr)) return 1;
          return 0;
        end
        TABLE_CODE_GROUP: return model.read_group == target.addr && (target.member < 0 || model.read_member == target.member);
        TABLE_CODE_NH: return model.read_nh == target.addr;
        TABLE_CODE_HOST_A, TABLE_CODE_HOST_B: begin
          string key;
          if (target.table_id == TABLE_CODE_HOST_B && !q.family) return 0;
          key = host_read_key(target.table_id == TABLE_CODE_HOST_B, q.vrf, q.family, q.dst_addr);
          if (!host_way_bucket.exists(key)) return -1;
          return host_way_bucket[key] == target.bucket;
        end
        default: begin
          int rows[$];
          model.tables[epoch].acl.rows_read(q, rows);
          foreach (rows[i]) if (rows[i] == acl_row_id(target.tuple, target.way, target.bucket)) return 1;
          return 0;
        end
      endcase
    endfunction

    // lookups found to read the target when it was picked, and lookups known to miss it
    request_t onto_pool[$];
    request_t off_pool[$];

    function request_t sample_request();
      request_t q;
      bf_tables t;
      t = agents[0].model.tables[agents[0].model.active];
      q = table_stim.random_request(t, lookup_vrfs, IPV6_EN);
      if (ACL_EN && $urandom_range(1) == 0) q = steered_request(t, q);
      return q;
    endfunction

    // a lookup that reads the target, or any lookup whose reads of it are known
    function request_t window_request(target_s target, bit onto, output int counted);
      request_t q;
      int pick;
      // with no lookup known to miss a host row, every lookup reads it
      if ((onto || (target.table_id inside {TABLE_CODE_HOST_A, TABLE_CODE_HOST_B} && off_pool.size() == 0)) && onto_pool.size() > 0) begin
        pick = $urandom_range(onto_pool.size() - 1);
        q = onto_pool[pick];
        q.tag = table_stim.next_tag++;
        counted = reads_target(q, target);
        return q;
      end
      if (!onto && off_pool.size() > 0) begin
        pick = $urandom_range(off_pool.size() - 1);
        q = off_pool[pick];
        q.tag = table_stim.next_tag++;
        counted = reads_target(q, target);
        return q;
      end
      for (int tries = 0; tries < 400; tries++) begin
        q = table_stim.random_request(agents[0].model.tables[agents[0].model.active], lookup_vrfs, IPV6_EN);
        if (target.table_id == TABLE_CODE_ACL && (onto || $urandom_range(1) == 0))
          q = acl_stim.request_for(agents[0].model.tables[agents[0].model.active].acl, target.tuple, target.key, q);
        counted = reads_target(q, target);
        if (counted >= 0 && (counted == 1 || !onto)) return q;
      end
      counted = -1;
      return q;
    endfunction

    function target_s pick_target(int table_id);
      target_s target;
      bf_card_model model;
      bit epoch;
      model = agents[0].model;
      epoch = model.active;
      target = '{table_id: table_id, level: 0, addr: 0, member: -1, way: 0, bucket: 0, tuple: 0, key: '{default: 0}, name: ""};
      onto_pool.delete();
      off_pool.delete();
      host_way_bucket.delete();
      case (table_id)
        0, 1, 2, 3, 4, 5: begin
          longint keys[$];
          int pick;
          for (int tries = 0; tries < 3000 && keys.size() == 0; tries++) begin
            request_t q;
            longint path[$];
            q = sample_request();
            if (q.family && !IPV6_EN) continue;
            void'(ecc_image.walk(epoch, q.vrf & VRF_MASK, q.family, address_key(q.family, q.dst_addr), path));
            foreach (path[i]) if (int'(path[i] >> 32) == table_id && ecc_image.nodes.exists(path[i])) keys.push_back(path[i]);
          end
          if (keys.size() == 0) begin
            target.table_id = -1;
            return target;
          end
          target.level = table_id;
          pick = $urandom_range(keys.size() - 1);
          target.addr = int'(keys[pick] & 64'hFFFF_FFFF);
        end
        TABLE_CODE_GROUP, TABLE_CODE_NH: begin
          for (int tries = 0; tries < 1000; tries++) begin
            request_t q;
            q = sample_request();
            void'(model.answer(q, epoch));
            if (table_id == TABLE_CODE_GROUP && model.read_group >= 0) begin
              target.addr = model.read_group;
              if ($urandom_range(1) == 0) target.member = model.read_member;
              onto_pool.push_back(q);
              break;
            end
            if (table_id == TABLE_CODE_NH && model.read_nh >= 0) begin
              target.addr = model.read_nh;
              onto_pool.push_back(q);
              break;
            end
          end
        end
        TABLE_CODE_HOST_A, TABLE_CODE_HOST_B: begin
          prefix_s held[$];
          int ways[$];
          int buckets[$];
          int pick;
          foreach (ecc_tables.prefixes[i]) begin
            int way;
            int bucket;
            if (host_table(ecc_tables.prefixes[i]) != table_id - TABLE_CODE_HOST_A + 1) continue;
            host_spot(ecc_host, ecc_tables.prefixes[i], way, bucket);
            if (way < 0) continue;
            held.push_back(ecc_tables.prefixes[i]);
            ways.push_back(way);
            buckets.push_back(bucket);
          end
          if (held.size() == 0) begin
            target.table_id = -1;
            return target;
          end
          pick = $urandom_range(held.size() - 1);
          target.way = ways[pick];
          target.bucket = buckets[pick];
          target.addr = (target.way << 16) | target.bucket;

          // every route held in the damaged way tells the bucket its key reads there
          foreach (held[i]) begin
            string key;
            if (ways[i] != target.way) continue;
            key = host_read_key(table_id == TABLE_CODE_HOST_B, held[i].vrf, held[i].family, held[i].addr);
            host_way_bucket[key] = buckets[i];
          end
          for (int n = 0; n < 128; n++) begin
            request_t q;
            int i;
            i = (n == 0) ? pick : $urandom_range(held.size() - 1);
            if (ways[i] != target.way) continue;
            q = table_stim.random_request(model.tables[epoch], lookup_vrfs, 1'b1);
            q.vrf = held[i].vrf;
            q.family = held[i].family;
            q.dst_addr = table_id == TABLE_CODE_HOST_B ? {held[i].addr[127:64], 64'($urandom) << 32 | 64'($urandom)} : held[i].addr;
            if (!held[i].family) q.dst_addr[127:32] = {$urandom, $urandom, $urandom};
            if (buckets[i] == target.bucket) onto_pool.push_back(q);
            else off_pool.push_back(q);
          end
        end
        default: begin
          bf_tables t;
          int tuples[$];
          acl_rule_s rule;
          int pick;
          int rule_pick;
          t = model.tables[epoch];
          foreach (t.acl.rules[n]) if (t.acl.rules[n].size() > 0) tuples.push_back(n);
          if (tuples.size() == 0) begin
            target.table_id = -1;
            return target;
          end
          pick = $urandom_range(tuples.size() - 1);
          target.tuple = tuples[pick];
          rule_pick = $urandom_range(t.acl.rules[target.tuple].size() - 1);
          rule = t.acl.rules[target.tuple][rule_pick];
          target.way = $urandom_range(1);
          target.key = rule.key;
          target.bucket = acl_bucket(rule.key, target.way);
          target.addr = acl_row_id(target.tuple, target.way, target.bucket);
        end
      endcase
      if (table_id < TABLE_CODE_HOST_A || table_id > TABLE_CODE_HOST_B)
        for (int tries = 0; tries < 4000 && onto_pool.size() < 64; tries++) begin
          request_t q;
          q = sample_request();
          if (table_id == TABLE_CODE_ACL) q = acl_stim.request_for(model.tables[epoch].acl, target.tuple, target.key, q);
          if (reads_target(q, target) == 1) onto_pool.push_back(q);
        end
      return target;
    endfunction

    function void flip_granule(ref bit [ECC_WORD_W-1:0] code, input int width, input int bits);
      int granule;
      int first;
      int second;
      granule = $urandom_range(width / 72 - 1);
      first = $urandom_range(71);
      second = (first + $urandom_range(71, 1)) % 72;
      code[72 * granule + first] ^= 1'b1;
      if (bits == 2) code[72 * granule + second] ^= 1'b1;
    endfunction

    // flips bits of the target word, marks the model and returns the clean word
    task inject(target_s target, int bits, output bit [ECC_WORD_W-1:0] clean);
      bf_card_model model;
      bit [ECC_WORD_W-1:0] code;
      model = agents[0].model;
      code = '0;
      case (target.table_id)
        0, 1, 2, 3, 4, 5: begin
          bit [NODE_CODE_W-1:0] node_code;
          backdoor.node(0, target.level, target.addr, 1'b0, node_code);
          clean = ECC_WORD_W'(node_code);
          code = clean;
          flip_granule(code, NODE_CODE_W, bits);
          node_code = code[NODE_CODE_W-1:0];
          backdoor.node(0, target.level, target.addr, 1'b1, node_code);
          if (bits == 2) model.bad_node[bf_tree_image::node_key(target.level, target.addr)] = 1'b1;
        end
        TABLE_CODE_GROUP: begin
          bit [GROUP_WORD_W-1:0] group_code;
          int base;
          int width;
          int first;
          int offset;
          backdoor.group(0, target.addr, 1'b0, group_code);
          clean = ECC_WORD_W'(group_code);
          base = (target.member < 0) ? 0 : 13 + 22 * target.member;
          width = (target.member < 0) ? SIZE_CODE_W : MEMBER_CODE_W;
          first = $urandom_range(width - 1);
          group_code[base + first] ^= 1'b1;
          if (bits == 2) begin
            offset = $urandom_range(width - 1, 1);
            group_code[base + (first + offset) % width] ^= 1'b1;
          end
          backdoor.group(0, target.addr, 1'b1, group_code);
          if (bits == 2 && target.member < 0) model.bad_group_size[target.addr] = 1'b1;
          if (bits == 2 && target.member >= 0) model.bad_member[(longint'(target.addr) << 8) | target.member] = 1'b1;
        end
        TABLE_CODE_NH: begin
          bit [NH_CODE_W-1:0] nh_code;
          int first;
          int offset;
          backdoor.nh(0, target.addr, 1'b0, nh_code);
          clean = ECC_WORD_W'(nh_code);
          first = $urandom_range(NH_CODE_W - 1);
          nh_code[first] ^= 1'b1;
          if (bits == 2) begin
            offset = $urandom_range(NH_CODE_W - 1, 1);
            nh_code[(first + offset) % NH_CODE_W] ^= 1'b1;
          end
          backdoor.nh(0, target.addr, 1'b1, nh_code);
          if (bits == 2) model.bad_nh[target.addr] = 1'b1;
        end
        TABLE_CODE_HOST_A, TABLE_CODE_HOST_B: begin
          bit [HOST_CODE_W-1:0] host_code;
          bit table_b;
          table_b = target.table_id == TABLE_CODE_HOST_B;
          backdoor.host(0, table_b, target.way, target.bucket, 1'b0, host_code);
          clean = ECC_WORD_W'(host_code);
          code = clean;
          flip_granule(code, table_b ? HOST_CODE_B_W : HOST_CODE_A_W, bits);
          host_code = code[HOST_CODE_W-1:0];
          backdoor.host(0, table_b, target.way, target.bucket, 1'b1, host_code);
          if (bits == 2) foreach (host_way_bucket[key]) if (host_way_bucket[key] == target.bucket) model.bad_host_lookup[key] = 1'b1;
        end
        default: begin
          backdoor.acl_row(0, target.tuple, target.way, target.bucket, 1'b0, code);
          clean = code;
          flip_granule(code, backdoor.acl_row_width(), bits);
          backdoor.acl_row(0, target.tuple, target.way, target.bucket, 1'b1, code);
          if (bits == 2) model.bad_acl_row[target.addr] = 1'b1;
        end
      endcase
    endtask

    task restore(target_s target, bit [ECC_WORD_W-1:0] clean);
      bf_card_model model;
      model = agents[0].model;
      case (target.table_id)
        0, 1, 2, 3, 4, 5: begin
          bit [NODE_CODE_W-1:0] node_code;
          node_code = clean[NODE_CODE_W-1:0];
          backdoor.node(0, target.level, target.addr, 1'b1, node_code);
        end
        TABLE_CODE_GROUP: begin
          bit [GROUP_WORD_W-1:0] group_code;
          group_code = clean[GROUP_WORD_W-1:0];
          backdoor.group(0, target.addr, 1'b1, group_code);
        end
        TABLE_CODE_NH: begin
          bit [NH_CODE_W-1:0] nh_code;
          nh_code = clean[NH_CODE_W-1:0];
          backdoor.nh(0, target.addr, 1'b1, nh_code);
        end
        TABLE_CODE_HOST_A, TABLE_CODE_HOST_B: begin
          bit [HOST_CODE_W-1:0] host_code;
          host_code = clean[HOST_CODE_W-1:0];
          backdoor.host(0, target.table_id == TABLE_CODE_HOST_B, target.way, target.bucket, 1'b1, host_code);
        end
        default: backdoor.acl_row(0, target.tuple, target.way, target.bucket, 1'b1, clean);
      endcase
      model.bad_node.delete();
      model.bad_nh.delete();
      model.bad_group_size.delete();
      model.bad_member.delete();
      model.bad_host_lookup.delete();
      model.bad_acl_row.delete();
    endtask

    task ecc_trial(target_s target, int bits, int lookups);
      bf_card_agent a;
      bit [ECC_WORD_W-1:0] clean;
      bit [31:0] corr_before;
      bit [31:0] uncorr_before;
      bit [31:0] corr_after;
      bit [31:0] uncorr_after;
      bit [31:0] where;
      bit [31:0] status;
      int expected;
      int unknown;
      a = agents[0];
      a.drain();
      repeat (64) @(negedge clock_if.clk);
      a.reg_write(REG_IRQ_STATUS, 32'hFF);
      a.reg_read(REG_CORR_COUNT, corr_before);
      a.reg_read(REG_UNCORR_COUNT, uncorr_before);
      inject(target, bits, clean);

      // lookups at 15 in 16, a third of them onto the damaged word
      expected = 0;
      unknown = 0;
      a.gap_percent = 0;
      for (int n = 0; n < lookups; n++) begin
        request_t q;
        int counted;
        q = window_request(target, n % 3 == 0, counted);
        if (counted < 0) begin
          unknown++;
          continue;
        end
        expected += counted;
        while (a.requests.size() >= 8) @(negedge clock_if.clk);
        a.requests.push_back(q);
      end
      a.drain();
      repeat (64) @(negedge clock_if.clk);
      check(unknown == 0, $sformatf("%s: %0d lookups of unknown reads were left out", target.name, unknown));
      check(expected > 0, $sformatf("%s: no lookup read the damaged word", target.name));

      a.reg_read(REG_CORR_COUNT, corr_after);
      a.reg_read(REG_UNCORR_COUNT, uncorr_after);
      check(corr_after - corr_before == 32'(bits == 1 ? expected : 0) && uncorr_after - uncorr_before == 32'(bits == 2 ? expected : 0),
            $sformatf("%s, %0d-bit error: CORR_COUNT rose by %0d and UNCORR_COUNT by %0d, %0d lookups read the word", target.name,
                      bits, corr_after - corr_before, uncorr_after - uncorr_before, expected));
      if (expected > 0) begin
        a.reg_read(bits == 1 ? REG_CORR_WHERE : REG_UNCORR_WHERE, where);
        check(where == {4'(target.table_id), 28'(target.addr)},
              $sformatf("%s, %0d-bit error: %s_WHERE %h, expected table %0d address %h", target.name, bits, bits == 1 ? "CORR" : "UNCORR",
                        where, target.table_id, target.addr));
        cover_hit($sformatf("ecc_%0d_bit_table_%0d", bits, target.table_id));
        coverage().sample_ecc(bits, target.table_id);
      end
      a.reg_read(REG_IRQ_STATUS, status);
      check(status[IRQ_UNCORRECTABLE] == (bits == 2 && expected > 0),
            $sformatf("%s, %0d-bit error: IRQ_STATUS %h", target.name, bits, status));
      if (bits == 2) check(a.vif.irq === (expected > 0), $sformatf("%s: irq %b with the uncorrectable interrupt enabled", target.name, a.vif.irq));
      restore(target, clean);
    endtask

    task test_ecc();
      bf_card_agent a;
      bf_batch b;
      bf_tree_image image;
      int tables[$];
      min_results = 3000;
      a = agents[0];
      start(1);
      table_stim.host_percent = 25;
      table_stim.nh_entries = 64;
      table_stim.group_entries = 16;

      // tree, host tables, next hops and groups through the backdoor, one narrow tree for the deep levels
      ecc_tables = random_tables(table_stim, route_vrfs, 6, 16);
      for (int n = 0; n < 60; n++) ecc_tables.add(table_stim.random_prefix(VRF_W'(route_vrfs[0]), 1'b0, table_stim.group_entries));
      image = new();
      image.narrow_root = bf_tree_image::root_addr(1'b0, route_vrfs[0], 1'b0);
      if (!image.build(ecc_tables)) check(1'b0, $sformatf("image build failed: %s", image.error));
      ecc_image = image;
      load_tables(0, image, ecc_tables);
      a.model.image = image;
      if (HOST_EN) begin
        ecc_host = new();
        if (!ecc_host.build(ecc_tables)) check(1'b0, $sformatf("host image build failed: %s", ecc_host.error));
      end
      a.reg_write(REG_SCRUB, 32'h0);
      a.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_UNCORRECTABLE));

      // acl rules through the front door
      acl_steer_percent = 30;
      if (ACL_EN) begin
        b = new(16'd1);
        for (int side = 0; side < 2; side++)
          for (int r = 0; r < PORT_RANGES; r++) b.records.push_back(acl_stim.range_record(side, r, 1'b1));
        for (int t = 0; t < TUPLES; t++) b.records.push_back(acl_stim.tuple_record(t, acl_stim.random_descriptor()));
        commit_round(1, b, table_lead, 1'b1);
        commit_round(1, acl_batch(a.model, 60, 1'b0, 16'd2), table_lead, 1'b1);
      end

      tables = '{0, 1, 2, 3, 4, 5, TABLE_CODE_GROUP, TABLE_CODE_GROUP, TABLE_CODE_NH};
      if (HOST_EN) tables = {tables, TABLE_CODE_HOST_A, TABLE_CODE_HOST_B};
      if (ACL_EN) tables = {tables, TABLE_CODE_ACL};
      for (int round = 0; round < 2; round++)
        foreach (tables[i])
          for (int bits = 1; bits <= 2; bits++) begin
            target_s target;
            target = pick_target(tables[i]);
            if (target.table_id < 0) continue;
            target.name = $sformatf("table %0d address %h", target.table_id, target.addr);
            ecc_trial(target, bits, 150);
          end
      begin
        bit levels[int];
        foreach (ecc_image.nodes[key]) levels[int'(key >> 32)] = 1'b1;
        foreach (levels[l]) check(cover_count($sformatf("ecc_2_bit_table_%0d", l)) > 0, $sformatf("no error met in node level %0d", l));
        if (HOST_EN)
          for (int code = TABLE_CODE_HOST_A; code <= TABLE_CODE_HOST_B; code++)
            for (int bits = 1; bits <= 2; bits++)
              check(cover_count($sformatf("ecc_%0d_bit_table_%0d", bits, code)) > 0, $sformatf("no %0d-bit error met in host table %s",
                                                                                           bits, code == TABLE_CODE_HOST_A ? "A" : "B"));
      end

      // the scrubber counts a single-bit error once and writes it back, between batches
      begin
        target_s target;
        int number;
        int codes[$];
        target = '{table_id: 0, level: 0, addr: 0, member: -1, way: 0, bucket: 0, tuple: 0, key: '{default: 0},
                   name: "scrubbed root slot"};
        target.addr = bf_tree_image::root_addr(a.model.active, (1 << VRF_IDX_W) - 1, 1'b0);
        scrub_trial(target);
        number = 3;
        if (HOST_EN) codes = {TABLE_CODE_HOST_A, TABLE_CODE_HOST_B};
        if (ACL_EN) codes.push_back(TABLE_CODE_ACL);
        foreach (codes[i]) begin
          commit_round(1, quiet_batch(16'(number++)), table_lead, 1'b1);
          target = pick_target(codes[i]);
          if (target.table_id < 0) begin
            check(1'b0, $sformatf("no word of table %0d to scrub", codes[i]));
            continue;
          end
          target.name = $sformatf("scrubbed row of table %0d address %h", target.table_id, target.addr);
          scrub_trial(target);
        end
      end
    endtask

    // the stored codeword of a target, as inject reads it
    task stored_word(target_s target, output bit [ECC_WORD_W-1:0] code);
      code = '0;
      case (target.table_id)
        0, 1, 2, 3, 4, 5: begin
          bit [NODE_CODE_W-1:0] node_code;
          backdoor.node(0, target.level, target.addr, 1'b0, node_code);
          code = ECC_WORD_W'(node_code);
        end
        TABLE_CODE_HOST_A, TABLE_CODE_HOST_B: begin
          bit [HOST_CODE_W-1:0] host_code;
          backdoor.host(0, target.table_id == TABLE_CODE_HOST_B, target.way, target.bucket, 1'b0, host_code);
          code = ECC_WORD_W'(host_code);
        end
        TABLE_CODE_ACL: backdoor.acl_row(0, target.tuple, target.way, target.bucket, 1'b0, code);
        default: check(1'b0, $sformatf("no scrubbed word in table %0d", target.table_id));
      endcase
    endtask

    // a single-bit error the scrubber must count once and write back within two passes, with no batch open
    task scrub_trial(target_s target);
      bf_card_agent a;
      bit [ECC_WORD_W-1:0] clean;
      bit [ECC_WORD_W-1:0] now_code;
      bit [31:0] corr_before;
      bit [31:0] corr_after;
      bit [31:0] where;
      bit [31:0] passes;
      bit [31:0] passes_start;
      a = agents[0];
      a.drain();
      repeat (64) @(negedge clock_if.clk);
      a.reg_read(REG_CORR_COUNT, corr_before);
      inject(target, 1, clean);
      a.reg_read(REG_SCRUB_PASSES, passes_start);
      a.reg_write(REG_SCRUB, 32'h1);
      for (int n = 0; n < 2000; n++) begin
        a.reg_read(REG_SCRUB_PASSES, passes);
        if (passes - passes_start >= 2) break;
        repeat (64) @(negedge clock_if.clk);
      end
      a.reg_write(REG_SCRUB, 32'h0);
      check(passes - passes_start >= 2, $sformatf("%s: the scrubber did not finish two passes", target.name));
      a.reg_read(REG_CORR_COUNT, corr_after);
      check(corr_after - corr_before == 1, $sformatf("%s: CORR_COUNT rose by %0d under the scrubber, expected 1", target.name,
                                                     corr_after - corr_before));
      a.reg_read(REG_CORR_WHERE, where);
      check(where == {4'(target.table_id), 28'(target.addr)},
            $sformatf("%s: CORR_WHERE %h after the scrubber, expected table %0d address %h", target.name, where, target.table_id,
                      target.addr));
      stored_word(target, now_code);
      check(now_code == clean, $sformatf("%s: the scrubber did not write the corrected word back", target.name));
      if (now_code == clean) cover_hit($sformatf("ecc_scrub_write_back_table_%0d", target.table_id));
      restore(target, clean);
    endtask

    // restore after an abort or a failure
    localparam int ABSENT_CARD = 1;

    // a next hop or group number that no batch of the test commits
    function int unset_next_hop();
      return $urandom_range((1 << NH_IDX_W) - 1, table_stim.nh_entries);
    endfunction

    function int unset_group();
      return $urandom_range((1 << GROUP_IDX_W) - 1, table_stim.group_entries);
    endfunction

    function bf_record next_hop_record(int index);
      bf_record r;
      r = new(REC_NH_SET);
      r.nh_index = NH_W'(index);
      r.nh_data = $urandom;
      return r;
    endfunction

    function bf_record group_record(int group, int members[$]);
      bf_record r;
      r = new(REC_GROUP_SET);
      r.group = GROUP_W'(group);
      r.size = $urandom_range(MEMBERS, 1);
      for (int m = 0; m < MEMBERS; m++) r.members[m] = 16'(members[$urandom_range(members.size() - 1)]);
      return r;
    endfunction

    function bf_record route_through(bit ecmp, int index);
      prefix_s p;
      p = table_stim.random_prefix(VRF_W'(route_vrfs[$urandom_range(route_vrfs.size() - 1)]), 1'b0, table_stim.group_entries);
      p.ecmp = ecmp;
      p.index = NH_W'(index);
      return table_stim.route_add(p);
    endfunction

    // next hops and groups that were never set, with a route through each group
    function void add_unset(bf_batch b, int next_hops, int groups);
      int indices[$];
      for (int i = 0; i < next_hops; i++) begin
        indices.push_back(unset_next_hop());
        b.records.push_back(next_hop_record(indices[i]));
      end
      for (int g = 0; g < groups; g++) begin
        int group;
        group = unset_group();
        b.records.push_back(group_record(group, indices));
        b.records.push_back(route_through(1'b1, group));
      end
    endfunction

    // interrupt bits of the decision and the error counters once the builder is idle
    task expect_errors(int irq_bits, int corrected, int uncorrectable, string when);
      bit [31:0] status;
      bit [31:0] keep;
      agents[0].wait_batch_state(BATCH_IDLE, 100000, status);
      check(status[2:0] == BATCH_IDLE, $sformatf("%s: batch state %0d", when, status[2:0]));

      // the coordinator build also raises the vote and acknowledgement timeouts of the absent card
      keep = COORD_EN ? 32'h4F : 32'h7FF;
      agents[0].reg_read(REG_IRQ_STATUS, status);
      check((status & keep) == 32'(irq_bits), $sformatf("%s: IRQ_STATUS %h, expected %h under %h", when, status, irq_bits, keep));
      agents[0].reg_expect(REG_CORR_COUNT, 32'(corrected), 32'hFFFF_FFFF, $sformatf("CORR_COUNT %s", when));
      agents[0].reg_expect(REG_UNCORR_COUNT, 32'(uncorrectable), 32'hFFFF_FFFF, $sformatf("UNCORR_COUNT %s", when));
      clear_irqs(1);
    endtask

    task commit_checked(bf_batch b, int uncorrectable, string when);
      bit [31:0] outcome[CARDS];
      deliver_batch(1, b, BATCH_PREPARED);
      coordinate(1, b.number, table_lead, 400000, 600000, outcome);
      check(outcome[0][IRQ_COMMIT] && !outcome[0][IRQ_ABORT], $sformatf("%s: batch %0d outcome %h, expected commit", when,
                                                                        b.number, outcome[0]));
      settle(1, 400000);
      check_epochs(1);
      expect_errors((1 << IRQ_PREPARED) | (1 << IRQ_COMMIT), 0, uncorrectable, when);
    endtask

    // software aborts a batch that the card prepared and voted YES on
    task abort_checked(bf_batch b, int uncorrectable, string when);
      bit [31:0] outcome[CARDS];
      deliver_batch(1, b, BATCH_PREPARED);
      if (COORD_EN) begin
        bf_card_agent s;
        bit [31:0] status;
        int n;
        s = agents[SUPERVISOR];
        fabric.clear_decisions();

        // no card answers to the absent card's number, so the vote times out, or the card lags from an earlier
        // abort and counts as a NACK
        s.reg_write(REG_COORD_BATCH, 32'(b.number));
        s.reg_write(REG_COORD_MASK, 32'((1 << SUPERVISOR) | (1 << ABSENT_CARD)));
        s.reg_write(REG_COORD_TIMEOUT, 32'd2000);
        s.reg_write(REG_COORD_ACK_WAIT, 32'd2000);
        s.reg_write(REG_COORD_LEAD_LO, 32'(table_lead));
        s.reg_write(REG_COORD_LEAD_HI, 32'd0);
        s.reg_write(REG_COORD_START, 32'd1);
        s.wait_irq((1 << IRQ_COMMIT) | (1 << IRQ_ABORT), 100000, outcome[SUPERVISOR]);
        n = 0;
        do begin
          s.wait_cycles(64);
          s.reg_read(REG_COORD_STATUS, status);
          n += 64;
        end while (status[2:0] != 0 && n < 100000);
        check(status[2:0] == 0, $sformatf("%s: COORD_STATUS %h long after the abort of batch %0d", when, status, b.number));
      end else begin
        need_coordinator();
        fabric.coordinator.force_abort = 1'b1;
        coordinate(1, b.number, table_lead, 400000, 600000, outcome);
        fabric.coordinator.force_abort = 1'b0;
      end
      check(outcome[0][IRQ_ABORT] && !outcome[0][IRQ_COMMIT], $sformatf("%s: batch %0d outcome %h, expected abort", when,
                                                                        b.number, outcome[0]));
      agents[0].abort_delivered(b.number);
      settle(1, 200000);
      check_epochs(1);
      expect_errors((1 << IRQ_PREPARED) | (1 << IRQ_ABORT), 0, uncorrectable, when);
    endtask

    // lookups through one group or next hop of the active epoch, all of them uncorrectable or none
    task lookups_through(int table_id, int index, int count, bit damaged, output int counted);
      bf_card_agent a;
      int address;
      int made;
      a = agents[0];
      address = (table_id == TABLE_CODE_GROUP) ? ((int'(a.model.active) << GROUP_IDX_W) | index) :
                                                 ((int'(a.model.active) << NH_IDX_W) | index);
      counted = 0;
      made = 0;
      for (int tries = 0; tries < 20000 && made < count; tries++) begin
        request_t q;
        result_t r;
        q = table_stim.random_request(a.model.tables[a.model.active], route_vrfs, 1'b0);
        r = a.model.answer(q, a.model.active);
        if (table_id == TABLE_CODE_GROUP && a.model.read_group != address) continue;
        if (table_id == TABLE_CODE_NH && (a.model.read_group >= 0 || a.model.read_nh != address)) continue;
        check(r.uncorrectable == damaged, $sformatf("model: lookup through table %0d entry %h gives uncorrectable %0d",
                                                    table_id, address, r.uncorrectable));
        if (r.uncorrectable) counted++;
        a.requests.push_back(q);
        made++;
      end
      check(made == count, $sformatf("%0d of %0d lookups found through table %0d entry %h", made, count, table_id, address));
      a.drain();
      repeat (64) @(negedge clock_if.clk);
    endtask

    task test_restore_errors();
      bf_card_agent a;
      bf_batch b;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      bit [31:0] where;
      bit [ECC_WORD_W-1:0] clean;
      target_s target;
      int number;
      int first_hops[$];
      int next_hop;
      int group;
      int counted;
      int total;
      a = agents[0];
      min_results = 2000;
      start(1);
      mixed_traffic_on(1);
      number = 1;

      // the coordinator's first start runs recovery, which would wait for ever for the absent card
      if (COORD_EN) commit_checked(quiet_batch(16'(number++)), 0, "after the first commit");

      // the reported case: next hops 100 to 107 and group 9 set and aborted on a fresh card
      b = new(16'(number++));
      for (int i = 100; i <= 107; i++) begin
        first_hops.push_back(i);
        b.records.push_back(next_hop_record(i));
      end
      b.records.push_back(group_record(9, first_hops));
      b.records.push_back(route_through(1'b1, 9));
      abort_checked(b, 0, $sformatf("after the abort of batch %0d", b.number));

      b = new(16'(number++));
      add_unset(b, 6, 3);
      abort_checked(b, 0, $sformatf("after the abort of batch %0d", b.number));

      // routes of the later steps, through entries that this batch sets
      next_hop = $urandom_range(table_stim.nh_entries - 1);
      group = $urandom_range(table_stim.group_entries - 1);
      b = first_batch(table_stim, 16'(number++));
      b.records.push_back(route_through(1'b1, group));
      b.records.push_back(route_through(1'b0, next_hop));
      for (int n = 0; n < 12; n++)
        b.records.push_back(table_stim.route_add(table_stim.random_prefix(VRF_W'(route_vrfs[$urandom_range(route_vrfs.size() - 1)]),
                                                                           IPV6_EN ? 1'($urandom_range(1)) : 1'b0,
                                                                           table_stim.group_entries)));
      commit_checked(b, 0, $sformatf("after the commit of batch %0d", b.number));

      // a malformed record fails the batch after unset entries, and more unset entries follow it
      b = new(16'(number++));
      add_unset(b, 5, 2);
      begin
        bf_record r;
        r = new(REC_BATCH_END);
        r.raw_kind = REC_ACL_ADD;
        r.raw_words = 2;
        b.records.push_back(r);
      end
      add_unset(b, 3, 1);
      deliver_batch(1, b, BATCH_FAILED);
      a.reg_read(REG_BATCH_STATUS, status);
      check(status[7:4] == 4'(REASON_MALFORMED), $sformatf("batch %0d failure reason %0d, expected malformed", b.number, status[7:4]));
      a.reg_read(REG_IRQ_STATUS, status);
      check(!status[IRQ_UNCORRECTABLE], $sformatf("IRQ_STATUS %h once failed batch %0d is restored", status, b.number));
      a.reg_expect(REG_CORR_COUNT, 32'h0, 32'hFFFF_FFFF, "CORR_COUNT once the failed batch is restored");
      a.reg_expect(REG_UNCORR_COUNT, 32'h0, 32'hFFFF_FFFF, "UNCORR_COUNT once the failed batch is restored");
      coordinate(1, b.number, table_lead, 400000, 600000, outcome);
      check(outcome[0][IRQ_ABORT] && !outcome[0][IRQ_COMMIT], $sformatf("batch %0d outcome %h, expected abort", b.number, outcome[0]));
      a.abort_delivered(b.number);
      settle(1, 200000);
      check_epochs(1);
      expect_errors((1 << IRQ_FAILED) | (1 << IRQ_ABORT), 0, 0, $sformatf("after the abort of failed batch %0d", b.number));

      // set entries and unset ones in one aborted batch
      b = new(16'(number++));
      add_unset(b, 4, 2);
      b.records.push_back(next_hop_record($urandom_range(table_stim.nh_entries - 1)));
      b.records.push_back(table_stim.random_group($urandom_range(table_stim.group_entries - 1)));
      b.records.push_back(route_through(1'b0, $urandom_range(table_stim.nh_entries - 1)));
      abort_checked(b, 0, $sformatf("after the abort of batch %0d", b.number));
      traffic_off(1);

      // Double-bit errors in the active copies of a next hop and a group. An aborted batch that sets both makes the
      // restore copy them, and once a batch that leaves them alone commits, lookups through them are uncorrectable.
      target = '{table_id: TABLE_CODE_NH, level: 0, addr: (int'(a.model.active) << NH_IDX_W) | next_hop, member: -1, way: 0,
                 bucket: 0, tuple: 0, key: '{default: 0}, name: "next hop"};
      inject(target, 2, clean);
      target.table_id = TABLE_CODE_GROUP;
      target.addr = (int'(a.model.active) << GROUP_IDX_W) | group;
      target.name = "group";
      inject(target, 2, clean);
      b = new(16'(number++));
      b.records.push_back(next_hop_record(next_hop));
      b.records.push_back(table_stim.random_group(group));
      abort_checked(b, 0, $sformatf("after the abort of batch %0d over damaged words", b.number));

      b = new(16'(number++));
      b.records.push_back(next_hop_record((next_hop + 1) % table_stim.nh_entries));
      commit_checked(b, 0, $sformatf("after the commit of batch %0d", b.number));

      lookups_through(TABLE_CODE_GROUP, group, 24, 1'b1, counted);
      check(counted == 24, $sformatf("the model expects %0d of 24 lookups through group %0d uncorrectable", counted, group));
      total = counted;
      a.reg_expect(REG_UNCORR_COUNT, 32'(total), 32'hFFFF_FFFF, "UNCORR_COUNT after lookups through the restored group");
      a.reg_read(REG_UNCORR_WHERE, where);
      check(where == {4'(TABLE_CODE_GROUP), 28'((int'(a.model.active) << GROUP_IDX_W) | group)},
            $sformatf("UNCORR_WHERE %h after lookups through group %0d of epoch %0d", where, group, a.model.active));
      lookups_through(TABLE_CODE_NH, next_hop, 24, 1'b1, counted);
      check(counted == 24, $sformatf("the model expects %0d of 24 lookups through next hop %0d uncorrectable", counted, next_hop));
      total += counted;
      a.reg_expect(REG_UNCORR_COUNT, 32'(total), 32'hFFFF_FFFF, "UNCORR_COUNT after lookups through the restored next hop");
      a.reg_read(REG_UNCORR_WHERE, where);
      check(where == {4'(TABLE_CODE_NH), 28'((int'(a.model.active) << NH_IDX_W) | next_hop)},
            $sformatf("UNCORR_WHERE %h after lookups through next hop %0d of epoch %0d", where, next_hop, a.model.active));
      a.reg_read(REG_IRQ_STATUS, status);
      check(status[IRQ_UNCORRECTABLE], $sformatf("IRQ_STATUS %h after uncorrectable lookups", status));
      a.reg_expect(REG_CORR_COUNT, 32'h0, 32'hFFFF_FFFF, "CORR_COUNT after uncorrectable lookups");
      clear_irqs(1);

      // a batch that sets both again replaces the damaged words in both epochs
      b = new(16'(number++));
      b.records.push_back(next_hop_record(next_hop));
      b.records.push_back(table_stim.random_group(group));
      commit_checked(b, total, $sformatf("after the commit of batch %0d", b.number));
      b = new(16'(number++));
      b.records.push_back(next_hop_record((next_hop + 1) % table_stim.nh_entries));
      commit_checked(b, total, $sformatf("after the commit of batch %0d", b.number));
      lookups_through(TABLE_CODE_GROUP, group, 16, 1'b0, counted);
      lookups_through(TABLE_CODE_NH, next_hop, 16, 1'b0, counted);
      mixed_traffic_on(1);
      hold_traffic(3000);
      traffic_off(1);
      expect_errors(0, 0, total, "at the end");
    endtask

    // acl tests
    function bf_batch acl_setup_batch(bit [BATCH_W-1:0] number);
      bf_batch b;
      b = first_batch(table_stim, number);
      for (int side = 0; side < 2; side++)
        for (int r = 0; r < PORT_RANGES; r++) b.records.push_back(acl_stim.range_record(side, r, $urandom_range(3) == 0));
      for (int t = 0; t < TUPLES; t++) b.records.push_back(acl_stim.tuple_record(t, acl_stim.random_descriptor()));
      b.records.push_back(acl_stim.default_record(table_stim.nh_entries, table_stim.group_entries));
      return b;
    endfunction

    // rule changes, ranges inside their slots, descriptors of empty tuples and route changes
    function bf_batch acl_batch(bf_card_model model, int changes, bit with_routes, bit [BATCH_W-1:0] number);
      bf_batch b;
      bf_batch routes;
      bf_tables state;
      bf_tables active;
      bit touched[TUPLES];
      b = new(number);
      active = model.tables[model.active];
      state = model.shadow().copy();
      foreach (touched[t]) touched[t] = 1'b0;
      for (int i = 0; i < changes; i++) begin
        int roll;
        int tuple;
        bf_record r;
        int pick;
        roll = $urandom_range(99);
        tuple = $urandom_range(TUPLES - 1);
        if (roll < 45) begin
          acl_key_s key;
          if (active.acl.rules[tuple].size() + state.acl.rules[tuple].size() >= acl_stim.rule_limit) continue;
          if (!acl_stim.random_key(state.acl, tuple, state, key)) continue;
          r = acl_stim.rule_record(1'b1, tuple, key, table_stim.nh_entries, table_stim.group_entries);
          touched[tuple] = 1'b1;
        end else if (roll < 65) begin
          if (state.acl.rules[tuple].size() == 0) continue;
          pick = $urandom_range(state.acl.rules[tuple].size() - 1);
          r = acl_stim.rule_record(1'b0, tuple, state.acl.rules[tuple][pick].key,
                                   table_stim.nh_entries, table_stim.group_entries);
          if ($urandom_range(3) == 0 && state.acl.tuples[tuple].src_mode == ACL_PORT_EXACT) r.acl_key.src_port ^= 16'h0100;
        end else if (roll < 80) begin
          if (state.acl.rules[tuple].size() == 0) continue;
          pick = $urandom_range(state.acl.rules[tuple].size() - 1);
          r = acl_stim.rule_record(1'b1, tuple, state.acl.rules[tuple][pick].key,
                                   table_stim.nh_entries, table_stim.group_entries);
        end else if (roll < 86) begin
          r = acl_stim.range_record($urandom_range(1), $urandom_range(PORT_RANGES - 1), 1'b0);
        end else if (roll < 90) begin
          if (active.acl.rules[tuple].size() != 0 || state.acl.rules[tuple].size() != 0 || touched[tuple]) continue;
          r = acl_stim.tuple_record(tuple, acl_stim.random_descriptor());
        end else if (roll < 92) begin
          r = acl_stim.default_record(table_stim.nh_entries, table_stim.group_entries);
        end else if (with_routes) begin
          routes = host_batch(model, 4, 40, number);
          foreach (routes.records[k]) b.records.push_back(routes.records[k]);
          begin
            bf_batch step;
            step = new(number);
            step.records = routes.records;
            step.apply(state);
          end
          continue;
        end else continue;
        b.records.push_back(r);
        begin
          bf_batch step;
          step = new(number);
          step.records.push_back(r);
          step.apply(state);
        end
      end
      b.fill_covers(model.shadow());
      return b;
    endfunction

    task test_acl_churn();
      int mask;
      int cards;
      cards = 1;
      mask = (1 << cards) - 1;
      min_results = 20000;
      start(cards);
      if (!ACL_EN) begin
        check(1'b0, "acl_churn needs a build with the acl stage");
        return;
      end
      acl_steer_percent = 60;
      fabric.drop_percent = 3;
      fabric.duplicate_percent = 3;
      mixed_traffic_on(mask);
      commit_round(mask, acl_setup_batch(16'd1), table_lead, 1'b1);
      for (int n = 2; n <= 11; n++) begin
        commit_round(mask, acl_batch(agents[0].model, 48, 1'b1, 16'(n)), table_lead, 1'b1);
        for (int c = 0; c < cards; c++) expect_table_counts(c);
      end
      traffic_off(mask);
      for (int action = 0; action < 3; action++)
        check(cover_count($sformatf("result_acl_action_%0d", action)) >= 100,
              $sformatf("only %0d results with ACL action %0d", cover_count($sformatf("result_acl_action_%0d", action)), action));
      check(cover_count("result_redirect_without_route") > 0, "no redirect of a lookup without a route");
    endtask

    // the minimal build answers permit with count 0 and refuses every acl record
    task test_acl_minimal();
      bf_batch b;
      int kinds[$];
      min_results = 4000;
      start(1);
      if (ACL_EN) begin
        check(1'b0, "acl_minimal needs the build without the acl stage");
        return;
      end
      mixed_traffic_on(1);
      commit_round(1, first_batch(table_stim, 16'd1), table_lead, 1'b1);
      commit_round(1, host_batch(agents[0].model, 30, 40, 16'd2), table_lead, 1'b1);
      kinds = '{REC_ACL_ADD, REC_ACL_DEL, REC_RANGE_SET, REC_TUPLE_SET, REC_DEFAULT_SET};
      foreach (kinds[i]) begin
        bf_record r;
        acl_key_s key;
        b = host_batch(agents[0].model, 6, 40, 16'(3 + i));
        key = '{default: 0};
        case (kinds[i])
          REC_ACL_ADD, REC_ACL_DEL: r = acl_stim.rule_record(kinds[i] == REC_ACL_ADD, 0, key, table_stim.nh_entries, table_stim.group_entries);
          REC_RANGE_SET: r = acl_stim.range_record(0, 0, 1'b1);
          REC_TUPLE_SET: r = acl_stim.tuple_record(0, acl_stim.random_descriptor());
          default: r = acl_stim.default_record(table_stim.nh_entries, table_stim.group_entries);
        endcase
        b.records.insert($urandom_range(b.records.size()), r);
        failing_round(1, b, REASON_MALFORMED);
      end
      hold_traffic(2000);
      traffic_off(1);
    endtask

    // hand-written expectation of a directed lookup, checked against the model before the design sees it
    task expect_lookup(request_t q, bit acl_hit, int action, int count, bit route_hit, int nh_index, string what);
      result_t r;
      q.tag = table_stim.next_tag++;
      r = agents[0].model.answer(q, agents[0].model.active);
      check(r.acl_hit == acl_hit && int'(r.acl_action) == action && int'(r.acl_count) == count && r.route_hit == route_hit &&
            (!route_hit || nh_index < 0 || int'(r.nh_index) == nh_index),
            $sformatf("%s: model gives %s, written expectation acl %0d/%0d/%0d hit %0d nh %0d", what, result_text(r), acl_hit,
                      action, count, route_hit, nh_index));
      agents[0].requests.push_back(q);
      cover_hit($sformatf("acl_case_%s", what));
    endtask

    function request_t base_request(int vrf, bit family, bit [127:0] src, bit [127:0] dst, int protocol, int src_port,
                                    int dst_port);
      request_t q;
      int vrf_list[$];
      vrf_list = '{vrf};
      q = table_stim.random_request(agents[0].model.tables[0], vrf_list, 1'b0);
      q.vrf = VRF_W'(vrf);
      q.family = family;
      q.src_addr = src;
      q.dst_addr = dst;
      q.protocol = 8'(protocol);
      q.src_port = 16'(src_port);
      q.dst_port = 16'(dst_port);
      return q;
    endfunction

    function bf_record rule(int tuple, int rank, int action, bit ecmp, int index, int count, int vrf, int protocol,
                            int src_port, int dst_port, bit [127:0] src, bit [127:0] dst);
      bf_record r;
      r = new(REC_ACL_ADD);
      r.tuple = tuple;
      r.rank = rank;
      r.acl_action = '{action: action, ecmp: ecmp, index: 16'(index), count: 14'(count)};
      r.acl_key = '{vrf: 12'(vrf), protocol: 8'(protocol), src_port: 16'(src_port), dst_port: 16'(dst_port), src_addr: src,
                    dst_addr: dst};
      return r;
    endfunction

    function bf_record unrule(bf_record added);
      bf_record r;
      r = new(REC_ACL_DEL);
      r.tuple = added.tuple;
      r.acl_key = added.acl_key;
      return r;
    endfunction

    function bf_record tuple_set(int tuple, bit family, bit vrf_exact, bit protocol_exact, int src_mode, int dst_mode,
                                 int src_len, int dst_len, bit [31:0] src_enable, bit [31:0] dst_enable);
      return acl_stim.tuple_record(tuple, '{family: family, vrf_exact: vrf_exact, protocol_exact: protocol_exact,
                                            src_mode: src_mode, dst_mode: dst_mode, src_len: src_len, dst_len: dst_len,
                                            src_enable: src_enable, dst_enable: dst_enable});
    endfunction

    function bf_record range_set(int side, int number, int low, int high);
      bf_record r;
      r = new(REC_RANGE_SET);
      r.range_side = side;
      r.range_number = number;
      r.range_low = 16'(low);
      r.range_high = 16'(high);
      return r;
    endfunction

    function bf_batch batch_of(bf_record records[$], bit [BATCH_W-1:0] number);
      bf_batch b;
      b = new(number);
      b.records = records;
      return b;
    endfunction

    task test_acl_directed();
      bf_record records[$];
      bf_record tie_low;
      bf_record tie_high;
      bf_record deny_rule;
      bf_batch b;
      prefix_s routes[$];
      prefix_s none[$];
      int number;
      bit [127:0] net;
      min_results = 6000;
      start(1);
      if (!ACL_EN) begin
        check(1'b0, "acl_directed needs a build with the acl stage");
        return;
      end
      acl_steer_percent = 40;
      mixed_traffic_on(1);
      commit_round(1, first_batch(table_stim, 16'd1), table_lead, 1'b1);
      number = 2;

      // routes in vrf 1, none in vrf 2
      routes.push_back('{vrf: 1, family: 0, addr: 128'h0A09_0000, len: 16, ecmp: 0, index: 1});
      routes.push_back('{vrf: 1, family: 0, addr: 128'h0A09_0800, len: 24, ecmp: 1, index: 2});
      commit_round(1, routes_batch(routes, none, agents[0].model.shadow(), 16'(number++)), table_lead, 1'b1);

      // ranges and descriptors
      records.push_back(range_set(0, 7, 1000, 2000));
      records.push_back(range_set(0, 1, 1500, 1600));
      records.push_back(range_set(0, 2, 0, 999));
      records.push_back(range_set(1, 3, 443, 443));
      records.push_back(range_set(1, 4, 65535, 65535));
      records.push_back(range_set(1, 5, 9, 3));
      records.push_back(tuple_set(2, 0, 1, 0, ACL_PORT_ANY, ACL_PORT_ANY, 0, 24, 0, 0));
      records.push_back(tuple_set(9, 0, 1, 0, ACL_PORT_ANY, ACL_PORT_ANY, 0, 16, 0, 0));
      records.push_back(tuple_set(12, 0, 0, 0, ACL_PORT_ANY, ACL_PORT_ANY, 8, 0, 0, 0));
      records.push_back(tuple_set(4, 0, 0, 1, ACL_PORT_RANGE, ACL_PORT_RANGE, 0, 0, 32'h80, 32'h38));
      records.push_back(tuple_set(6, 0, 0, 1, ACL_PORT_RANGE, ACL_PORT_EXACT, 0, 0, 32'h6, 32'h0));
      records.push_back(tuple_set(13, 0, 1, 0, ACL_PORT_ANY, ACL_PORT_ANY, 0, 32, 0, 0));
      if (IPV6_EN) records.push_back(tuple_set(15, 1, 1, 1, ACL_PORT_ANY, ACL_PORT_EXACT, 48, 128, 0, 0));

      // rules for ties, range ends, redirects and a deny on a miss
      tie_low = rule(2, 100, ACL_DO_DENY, 0, 0, 11, 1, 0, 0, 0, 128'h0, 128'h0A09_0800);
      tie_high = rule(9, 100, ACL_DO_REDIRECT, 0, 5, 22, 1, 0, 0, 0, 128'h0, 128'h0A09_0000);
      records.push_back(tie_high);
      records.push_back(tie_low);
      records.push_back(rule(12, 101, ACL_DO_PERMIT, 0, 0, 33, 0, 0, 0, 0, 128'hC600_0000, 128'h0));
      records.push_back(rule(4, 50, ACL_DO_PERMIT, 0, 0, 44, 0, 6, 7, 3, 128'h0, 128'h0));
      records.push_back(rule(4, 51, ACL_DO_DENY, 0, 0, 45, 0, 17, 7, 4, 128'h0, 128'h0));
      records.push_back(rule(6, 60, ACL_DO_REDIRECT, 1, 3, 55, 0, 6, 1, 8080, 128'h0, 128'h0));
      records.push_back(rule(6, 40, ACL_DO_REDIRECT, 0, 9, 66, 0, 6, 2, 8080, 128'h0, 128'h0));
      deny_rule = rule(13, 7, ACL_DO_DENY, 0, 0, 77, 2, 0, 0, 0, 128'h0, 128'h0B00_0001);
      records.push_back(deny_rule);
      if (IPV6_EN)
        records.push_back(rule(15, 90, ACL_DO_REDIRECT, 1, 1, 88, 3, 58, 0, 128, {48'h2001_0DB8_0001, 80'h0},
                               128'h2001_0DB8_0000_0000_0000_0000_0000_0042));
      commit_round(1, batch_of(records, 16'(number++)), table_lead, 1'b1);
      hold_traffic(500);
      expect_table_counts(0);

      // lookups with written expectations
      net = 128'h0A09_0800;
      expect_lookup(base_request(1, 0, 128'h1, net | 128'h7, 17, 5, 5), 1, ACL_DO_DENY, 11, 1, -1, "equal_priority_lower_tuple");
      expect_lookup(base_request(1, 0, 128'h1, 128'h0A09_1234, 17, 5, 5), 1, ACL_DO_REDIRECT, 22, 1, 5, "redirect_next_hop");
      expect_lookup(base_request(1, 0, 128'hC6AB_0001, net | 128'h9, 17, 5, 5), 1, ACL_DO_PERMIT, 33, 1, -1, "higher_priority");
      expect_lookup(base_request(2, 0, 128'h1, 128'h0B00_0001, 1, 5, 5), 1, ACL_DO_DENY, 77, 0, -1, "deny_on_miss");
      expect_lookup(base_request(2, 0, 128'h1, 128'h0B00_0002, 1, 5, 5), 0, 0, 0, 0, -1, "default_on_miss");
      for (int port = 998; port <= 2002; port++) begin
        int src[$];
        src = '{999, 1000, 1001, 1499, 1500, 1600, 1601, 1999, 2000, 2001};
        if (!(port inside {src})) continue;
        expect_lookup(base_request(0, 0, 128'h5, 128'h6, 6, port, 443), port >= 1000 && port <= 2000, 0,
                      (port >= 1000 && port <= 2000) ? 44 : 0, 0, -1, $sformatf("range_end_src_%0d", port));
      end
      expect_lookup(base_request(0, 0, 128'h5, 128'h6, 6, 1000, 442), 0, 0, 0, 0, -1, "range_below_dst");
      expect_lookup(base_request(0, 0, 128'h5, 128'h6, 6, 2000, 444), 0, 0, 0, 0, -1, "range_above_dst");
      expect_lookup(base_request(0, 0, 128'h5, 128'h6, 17, 1000, 65535), 1, ACL_DO_DENY, 45, 0, -1, "range_top_port");
      expect_lookup(base_request(0, 0, 128'h5, 128'h6, 6, 1550, 8080), 1, ACL_DO_REDIRECT, 55, 1, -1, "overlap_other_tuple");
      expect_lookup(base_request(0, 0, 128'h5, 128'h6, 6, 900, 8080), 1, ACL_DO_REDIRECT, 66, 1, 9, "redirect_miss");
      expect_lookup(base_request(0, 0, 128'h5, 128'h6, 6, 5, 4), 0, 0, 0, 0, -1, "empty_range");
      if (IPV6_EN)
        expect_lookup(base_request(3, 1, 128'h2001_0DB8_0001_FFFF_0000_0000_0000_0001, 128'h2001_0DB8_0000_0000_0000_0000_0000_0042,
                                   58, 7, 128), 1, ACL_DO_REDIRECT, 88, 1, -1, "redirect_group_v6");
      hold_traffic(2000);

      // a descriptor change is refused while its tuple holds an entry in either epoch
      records.delete();
      records.push_back(tuple_set(2, 0, 0, 0, ACL_PORT_ANY, ACL_PORT_ANY, 0, 8, 0, 0));
      failing_round(1, batch_of(records, 16'(number++)), REASON_MALFORMED);
      records.push_front(unrule(tie_low));
      failing_round(1, batch_of(records, 16'(number++)), REASON_MALFORMED);
      records.delete();
      records.push_back(unrule(tie_low));
      commit_round(1, batch_of(records, 16'(number++)), table_lead, 1'b1);
      records.delete();
      records.push_back(tuple_set(2, 0, 0, 0, ACL_PORT_ANY, ACL_PORT_ANY, 0, 8, 0, 0));
      records.push_back(rule(2, 100, ACL_DO_DENY, 0, 0, 12, 0, 0, 0, 0, 128'h0, 128'h0A00_0000));
      commit_round(1, batch_of(records, 16'(number++)), table_lead, 1'b1);
      cover_hit("acl_descriptor_changed_when_empty");
      expect_lookup(base_request(1, 0, 128'h1, net | 128'h7, 17, 5, 5), 1, ACL_DO_DENY, 12, 1, -1, "changed_descriptor");
      hold_traffic(1000);

      // overlapping enabled ranges of one tuple are refused, however they arise
      records.delete();
      records.push_back(range_set(0, 8, 1900, 2100));
      records.push_back(tuple_set(10, 0, 0, 0, ACL_PORT_RANGE, ACL_PORT_ANY, 0, 0, 32'h180, 32'h0));
      failing_round(1, batch_of(records, 16'(number++)), REASON_MALFORMED);
      records.delete();
      records.push_back(range_set(0, 2, 1400, 1500));
      failing_round(1, batch_of(records, 16'(number++)), REASON_MALFORMED);
      records.delete();
      records.push_back(range_set(1, 30, 0, 65535));
      records.push_back(tuple_set(11, 0, 0, 0, ACL_PORT_ANY, ACL_PORT_RANGE, 0, 0, 32'h0, 32'h4000_0008));
      failing_round(1, batch_of(records, 16'(number++)), REASON_MALFORMED);

      // overlap in passing, gone by the batch end
      records.delete();
      records.push_back(range_set(0, 8, 1900, 2100));
      records.push_back(tuple_set(10, 0, 0, 0, ACL_PORT_RANGE, ACL_PORT_ANY, 0, 0, 32'h180, 32'h0));
      records.push_back(range_set(0, 8, 2001, 2100));
      records.push_back(rule(10, 5, ACL_DO_DENY, 0, 0, 99, 0, 0, 8, 0, 128'h0, 128'h0));
      commit_round(1, batch_of(records, 16'(number++)), table_lead, 1'b1);
      expect_lookup(base_request(4, 0, 128'h1, 128'h2, 1, 2001, 1), 1, ACL_DO_DENY, 99, 0, -1, "overlap_in_passing");
      expect_lookup(base_request(4, 0, 128'h1, 128'h2, 1, 2000, 1), 0, 0, 0, 0, -1, "next_to_range");

      // malformed rule records
      records.delete();
      records.push_back(rule(4, 1, ACL_DO_DENY, 0, 0, 1, 0, 6, 32, 3, 128'h0, 128'h0));
      failing_round(1, batch_of(records, 16'(number++)), REASON_MALFORMED);
      records.delete();
      records.push_back(rule(9, 1, ACL_DO_DENY, 0, 0, 1, 1, 0, 0, 0, 128'h0, 128'h0A09_0100));
      failing_round(1, batch_of(records, 16'(number++)), REASON_MALFORMED);
      records.delete();
      records.push_back(rule(9, 1, 3, 0, 0, 1, 1, 0, 0, 0, 128'h0, 128'h0A08_0000));
      failing_round(1, batch_of(records, 16'(number++)), REASON_MALFORMED);

      // the default action redirects to a group
      records.delete();
      b = new(16'(number++));
      begin
        bf_record r;
        r = new(REC_DEFAULT_SET);
        r.acl_action = '{action: ACL_DO_REDIRECT, ecmp: 1, index: 16'd4, count: 14'd123};
        b.records.push_back(r);
      end
      commit_round(1, b, table_lead, 1'b1);
      expect_lookup(base_request(2, 0, 128'h1, 128'h0B00_0002, 1, 5, 5), 0, ACL_DO_REDIRECT, 123, 1, -1, "default_redirect");
      expect_lookup(base_request(2, 0, 128'h1, 128'h0B00_0001, 1, 5, 5), 1, ACL_DO_DENY, 77, 0, -1, "rule_over_default");
      hold_traffic(2000);
      expect_table_counts(0);
      traffic_off(1);
    endtask

    // every tuple at its rated load of 80 %
    task test_acl_capacity();
      int per_tuple;
      int number;
      bf_batch b;
      min_results = 10000;
      start(1);
      if (!ACL_EN) begin
        check(1'b0, "acl_capacity needs a build with the acl stage");
        return;
      end
      per_tuple = RULE_WAYS * RULE_BUCKETS * RULE_BUCKET_ENTRIES * 8 / 10;
      acl_steer_percent = 70;
      mixed_traffic_on(1);
      b = first_batch(table_stim, 16'd1);
      for (int side = 0; side < 2; side++)
        for (int r = 0; r < PORT_RANGES; r++) b.records.push_back(acl_stim.range_record(side, r, 1'b1));
      for (int t = 0; t < TUPLES; t++) begin
        acl_tuple_s d;
        d = acl_stim.random_descriptor();
        d.src_len = d.family ? $urandom_range(128, 24) : $urandom_range(32, 24);
        b.records.push_back(acl_stim.tuple_record(t, d));
      end
      commit_round(1, b, table_lead, 1'b1);
      number = 2;
      for (int round = 0; round < 8; round++) begin
        bf_tables state;
        state = agents[0].model.shadow().copy();
        b = new(16'(number++));
        for (int t = 0; t < TUPLES; t++) begin
          int goal;
          goal = per_tuple * (round + 1) / 8;
          while (state.acl.rules[t].size() < goal) begin
            acl_key_s key;
            bf_record r;
            if (!acl_stim.random_key(state.acl, t, state, key) || state.acl.find(t, key) >= 0) continue;
            r = acl_stim.rule_record(1'b1, t, key, table_stim.nh_entries, table_stim.group_entries);
            state.acl.add(t, '{key: r.acl_key, rank: r.rank, action: r.acl_action});
            b.records.push_back(r);
          end
        end
        commit_round(1, b, table_lead, 1'b1);
        expect_table_counts(0);
      end
      $display("MEASURE acl_capacity: %0d rules placed, %0d in each of %0d tuples of %0d entries", per_tuple * TUPLES,
               per_tuple, TUPLES, RULE_WAYS * RULE_BUCKETS * RULE_BUCKET_ENTRIES);
      hold_traffic(5000);
      traffic_off(1);
    endtask

    // nine keys of one tuple on one bucket pair, of which the ninth has nowhere to go
    task test_acl_kick_bound();
      bf_record records[$];
      acl_key_s keys[$];
      int buckets[RULE_WAYS];
      int number;
      int tries;
      min_results = 4000;
      start(1);
      if (!ACL_EN) begin
        check(1'b0, "acl_kick_bound needs a build with the acl stage");
        return;
      end
      acl_steer_percent = 70;
      mixed_traffic_on(1);
      records.push_back(tuple_set(5, 0, 0, 0, ACL_PORT_ANY, ACL_PORT_ANY, 32, 0, 0, 0));
      records.push_back(tuple_set(6, 0, 1, 1, ACL_PORT_EXACT, ACL_PORT_EXACT, 24, 24, 0, 0));
      begin
        bf_batch b;
        b = first_batch(table_stim, 16'd1);
        foreach (records[i]) b.records.push_back(records[i]);
        commit_round(1, b, table_lead, 1'b1);
      end
      number = 2;

      tries = 0;
      while (keys.size() < 2 * RULE_BUCKET_ENTRIES + 1 && tries < 1000000) begin
        acl_key_s key;
        bit fresh;
        key = '{default: 0};
        key.src_addr = {96'b0, $urandom};
        tries++;
        if (keys.size() == 0) foreach (buckets[w]) buckets[w] = acl_bucket(key, w);
        fresh = 1'b1;
        foreach (keys[i]) if (keys[i] == key) fresh = 1'b0;
        for (int w = 0; w < RULE_WAYS; w++) if (acl_bucket(key, w) != buckets[w]) fresh = 1'b0;
        if (fresh) keys.push_back(key);
      end
      check(keys.size() == 2 * RULE_BUCKET_ENTRIES + 1, "no nine keys on one bucket pair");

      // rules of other tuples alongside
      records.delete();
      for (int i = 0; i < 20; i++) begin
        acl_key_s key;
        if (acl_stim.random_key(agents[0].model.shadow().acl, 6, agents[0].model.shadow(), key))
          records.push_back(acl_stim.rule_record(1'b1, 6, key, table_stim.nh_entries, table_stim.group_entries));
      end
      for (int i = 0; i < 2 * RULE_BUCKET_ENTRIES; i++)
        records.push_back(acl_stim.rule_record(1'b1, 5, keys[i], table_stim.nh_entries, table_stim.group_entries));
      commit_round(1, batch_of(records, 16'(number++)), table_lead, 1'b1);
      hold_traffic(2000);
      expect_table_counts(0);
      records.delete();
      records.push_back(acl_stim.rule_record(1'b1, 5, keys[2 * RULE_BUCKET_ENTRIES], table_stim.nh_entries, table_stim.group_entries));
      failing_round(1, batch_of(records, 16'(number++)), REASON_NO_ENTRY);
      cover_hit("acl_search_bound");
      coverage().sample_corner(CORNER_KICK_BOUND_ACL);
      hold_traffic(2000);

      // a delete of one of the eight makes room
      records.delete();
      records.push_back(unrule(acl_stim.rule_record(1'b1, 5, keys[2], table_stim.nh_entries, table_stim.group_entries)));
      commit_round(1, batch_of(records, 16'(number++)), table_lead, 1'b1);
      records.delete();
      records.push_back(acl_stim.rule_record(1'b1, 5, keys[2 * RULE_BUCKET_ENTRIES], table_stim.nh_entries, table_stim.group_entries));
      commit_round(1, batch_of(records, 16'(number++)), table_lead, 1'b1);
      hold_traffic(2000);
      expect_table_counts(0);
      traffic_off(1);
    endtask
  endclass

endpackage
