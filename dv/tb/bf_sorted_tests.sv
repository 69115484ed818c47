package bf_sorted_test_pkg;
  import bf_pkg::*;
  import bf_model_pkg::*;
  import bf_tb_stim_pkg::*;
  import bf_tb_pkg::*;
  import bf_test_pkg::*;
  import bf_update_test_pkg::*;
  import bf_recovery_pkg::*;
  import bf_table_test_pkg::*;

  localparam int CHUNK_ROUTES = 64;

  // changes to one prefix, in the order they are written
  class bf_script;
    bf_record records[$];
  endclass

  class bf_sorted_tests extends bf_table_tests;
    int sorted_cards;
    int sorted_mask;
    int filler_vrfs[$];

    // two and three changes to one prefix: a add, m add with another result, d delete
    string scripts[$] = '{"am", "ad", "da", "md", "amd", "dam", "ada", "dad", "mmm", "dd", "mdm", "ddm"};

    function new(bf_card_agent cards[$], bf_fabric network, bf_backdoor tables, string name);
      super.new(cards, network, tables, name);
      sorted_cards = 2;
      filler_vrfs = '{1, 2, 3, 4, 5};
    endfunction

    virtual task run_more();
      case (test_name)
        "sorted_same_prefix": test_sorted_same_prefix();
        "sorted_interleaved": test_sorted_interleaved();
        "sorted_extremes": test_sorted_extremes();
        "sorted_vrf_refill": test_sorted_vrf_refill();
        "sorted_height": test_sorted_height();
        "sorted_pool": test_sorted_pool();
        "sorted_nested_delete": test_sorted_nested_delete();
        default: super.run_more();
      endcase
    endtask

    // cards up with every lookup slot used, next hops and groups committed
    task sorted_start(int cards);
      sorted_cards = cards;
      sorted_mask = (1 << cards) - 1;
      full_load = 1'b1;
      lead_ns = 4000;
      bring_up(cards);
      stim = front_door_stimulus();
    endtask

    // results
    function prefix_s with_result(prefix_s p);
      prefix_s q;
      q = p;
      do begin
        q.ecmp = ($urandom_range(3) == 0);
        q.index = q.ecmp ? NH_W'($urandom_range(stim.group_entries - 1)) : NH_W'($urandom_range(stim.nh_entries - 1));
      end while (q.ecmp == p.ecmp && q.index == p.index);
      return q;
    endfunction

    // a tree route of random length, never a host route
    function prefix_s filler(int vrf, bit family);
      prefix_s p;
      if (family) p = route6(vrf, {$urandom, $urandom}, $urandom_range(64, 16), 0);
      else p = route4(vrf, $urandom, $urandom_range(31, 8), 0);
      return with_result(p);
    endfunction

    function prefix_s random_filler();
      int pick;
      pick = $urandom_range(filler_vrfs.size() - 1);
      return filler(filler_vrfs[pick], IPV6_EN ? 1'($urandom_range(1)) : 1'b0);
    endfunction

    function bf_record add_record(prefix_s p);
      focus.push_back(p);
      return stim.route_add(p);
    endfunction

    function bf_record delete_record(prefix_s p);
      return stim.route_delete(p);
    endfunction

    function bf_script script_of(prefix_s p, string ops);
      bf_script s;
      prefix_s q;
      s = new();
      q = p;
      for (int i = 0; i < ops.len(); i++) begin
        if (ops[i] == "d") s.records.push_back(delete_record(q));
        else begin
          q = with_result(q);
          s.records.push_back(add_record(q));
        end
      end
      return s;
    endfunction

    function bf_script random_script(prefix_s p);
      int pick;
      pick = $urandom_range(scripts.size() - 1);
      return script_of(p, scripts[pick]);
    endfunction

    // scripts merged at random, each keeping its own order
    function void merge_scripts(bf_script parts[$], ref bf_record merged[$]);
      int at[$];
      foreach (parts[i]) at.push_back(0);
      forever begin
        int open[$];
        int pick;
        int slot;
        foreach (parts[i]) if (at[i] < parts[i].records.size()) open.push_back(i);
        if (open.size() == 0) break;
        slot = $urandom_range(open.size() - 1);
        pick = open[slot];
        merged.push_back(parts[pick].records[at[pick]]);
        at[pick]++;
      end
    endfunction

    function bit listed(int values[$], int value);
      foreach (values[i]) if (values[i] == value) return 1'b1;
      return 1'b0;
    endfunction

    function int route_records(bf_record records[$]);
      int n;
      n = 0;
      foreach (records[i]) if (records[i].kind == REC_ROUTE_ADD || records[i].kind == REC_ROUTE_DEL) n++;
      return n;
    endfunction

    // distinct prefixes that a batch adds or deletes
    function void batch_prefixes(bf_batch b, ref prefix_s touched[$]);
      bit seen[string];
      touched.delete();
      foreach (b.records[i]) begin
        prefix_s p;
        if (b.records[i].kind != REC_ROUTE_ADD && b.records[i].kind != REC_ROUTE_DEL) continue;
        p = b.records[i].prefix();
        if (seen.exists(prefix_id(p))) continue;
        seen[prefix_id(p)] = 1'b1;
        touched.push_back(p);
      end
    endfunction

    // lookups at the first and last address of a prefix, just outside it and inside
    function void edge_requests(int card, prefix_s p, ref request_t out[$]);
      bit [65:0] low;
      bit [65:0] high;
      bit [65:0] keys[5];
      int vrf_list[$];
      low = prefix_low(p);
      high = prefix_high(p);
      keys = '{low, high - 1, high, low - 1, low + ({$urandom, $urandom, $urandom} % (high - low))};
      vrf_list = '{int'(p.vrf)};
      foreach (keys[k]) begin
        request_t q;
        bit [127:0] noise;
        q = stim.random_request(agents[card].model.tables[0], vrf_list, IPV6_EN);
        if (REDUCED && $urandom_range(7) == 0) q.vrf = p.vrf | VRF_W'($urandom_range(15) << VRF_IDX_W);
        q.family = p.family;
        noise = bf_stimulus::random_address();
        q.dst_addr = p.family ? {keys[k][63:0], noise[63:0]} : {noise[127:32], keys[k][31:0]};
        out.push_back(q);
      end
    endfunction

    // The lookups go ahead of the queued traffic and are all accepted before the task returns, so a call
    // between prepare and commit checks the old epoch and one after the flip the new one.
    task probe_ranges(int mask, prefix_s routes[$]);
      longint target[CARDS];
      for (int c = 0; c < card_count; c++) begin
        request_t lookups[$];
        if (!mask[c]) continue;
        foreach (routes[i]) edge_requests(c, routes[i], lookups);
        for (int i = lookups.size() - 1; i >= 0; i--) agents[c].requests.push_front(lookups[i]);
        target[c] = agents[c].accepts + lookups.size() + 1;
      end
      for (int c = 0; c < card_count; c++) begin
        int n;
        if (!mask[c]) continue;
        n = 0;
        while (agents[c].accepts < target[c] && n < 200000) begin
          @(negedge clock_if.clk);
          n++;
        end
        check(agents[c].accepts >= target[c], $sformatf("card %0d: directed lookups not accepted", c));
      end
    endtask

    // one batch on every card, probed while prepared and after the flip, then the census
    task commit_probed(bf_batch b, string where, ref bf_census after[CARDS]);
      prefix_s touched[$];
      bit [31:0] outcome[CARDS];
      for (int c = 0; c < card_count; c++) if (sorted_mask[c]) begin
        b.fill_covers(agents[c].model.shadow());
        break;
      end
      batch_prefixes(b, touched);
      deliver_batch(sorted_mask, b, STATE_PREPARED);
      probe_ranges(sorted_mask, touched);
      coordinate(sorted_mask, b.number, lead_ns, 400000, 600000, outcome);
      for (int c = 0; c < card_count; c++)
        if (sorted_mask[c])
          check(outcome[c][IRQ_COMMIT] && !outcome[c][IRQ_ABORT], $sformatf("card %0d %s: outcome %h, expected commit", c,
                                                                           where, outcome[c]));
      settle(sorted_mask, 400000);
      check_epochs(sorted_mask);
      clear_irqs(sorted_mask);
      probe_ranges(sorted_mask, touched);
      for (int c = 0; c < card_count; c++) if (sorted_mask[c]) audit(c, where, after[c]);
    endtask

    function bf_batch batch_of(bf_record records[$]);
      bf_batch b;
      b = new_batch();
      b.records = records;
      return b;
    endfunction

    // changes to one prefix next to each other in one chunk, or on both sides of a chunk end
    task test_sorted_same_prefix();
      bf_census after[CARDS];
      prefix_s targets[$];
      bf_record records[$];
      min_results = 40000;
      sorted_start(1);

      // targets with one address in several VRFs and both families, half of them present before the changes
      for (int k = 0; k < 12; k++) begin
        bit [31:0] base;
        int len;
        len = (k % 3 == 0) ? 16 : 24;
        base = 32'h0A00_0000 | (32'(k / 3) << 20) | ((k % 3 == 2) ? 32'h0001_0000 : 32'h0);
        targets.push_back(route4(1, base, len, 1));
        targets.push_back(route4(2, base, len, 1));
        if (IPV6_EN) begin
          targets.push_back(mirror6(route4(1, base, len, 1), 1));
          targets.push_back(mirror6(route4(5, base, len, 1), 5));
        end
      end
      records.delete();
      foreach (targets[i]) if (i % 2 == 0) records.push_back(add_record(with_result(targets[i])));
      for (int v = 1; v <= 2; v++) records.push_back(add_record(route4(v, 32'h0A00_0000, 8, 3)));
      if (IPV6_EN) records.push_back(add_record(route6(1, 64'h2001_0000_0000_0000, 16, 4)));
      for (int i = 0; i < 40; i++) records.push_back(add_record(random_filler()));
      commit_probed(batch_of(records), "after the load", after);

      // one chunk: targets changed two or three times each, merged with other routes
      for (int round = 0; round < 2; round++) begin
        bf_script parts[$];
        int picked[$];
        int count;
        for (int i = 0; i < targets.size(); i++) picked.push_back(i);
        picked.shuffle();
        count = 0;
        while (picked.size() > 0) begin
          bf_script s;
          s = random_script(targets[picked.pop_front()]);
          if (count + s.records.size() > CHUNK_ROUTES - 8) break;
          count += s.records.size();
          parts.push_back(s);
        end
        records.delete();
        merge_scripts(parts, records);
        while (route_records(records) < CHUNK_ROUTES)
          records.insert($urandom_range(records.size()), add_record(random_filler()));
        check(route_records(records) == CHUNK_ROUTES, "one-chunk batch is not exactly one chunk");
        commit_probed(batch_of(records), $sformatf("after one-chunk round %0d", round), after);
      end

      // chunk ends: the 64th and 65th routes, the 128th to 130th, and the 1st, 63rd and 66th
      for (int round = 0; round < 3; round++) begin
        bf_record placed[int];
        bf_script s;
        int total;
        int order[$];
        string three_changes[3];
        three_changes = '{"dad", "mmm", "mdm"};
        total = 3 * CHUNK_ROUTES + 10;
        for (int i = 0; i < targets.size(); i++) order.push_back(i);
        order.shuffle();
        s = script_of(targets[order.pop_front()], (round == 1) ? "ad" : (round == 2) ? "da" : "am");
        placed[CHUNK_ROUTES - 1] = s.records[0];
        placed[CHUNK_ROUTES] = s.records[1];
        s = script_of(targets[order.pop_front()], scripts[4 + round]);
        placed[2 * CHUNK_ROUTES - 1] = s.records[0];
        placed[2 * CHUNK_ROUTES] = s.records[1];
        placed[2 * CHUNK_ROUTES + 1] = s.records[2];
        s = script_of(targets[order.pop_front()], three_changes[round]);
        placed[0] = s.records[0];
        placed[CHUNK_ROUTES - 2] = s.records[1];
        placed[CHUNK_ROUTES + 1] = s.records[2];

        // other targets spread over the batch, in order
        for (int n = 0; n < 6; n++) begin
          int positions[$];
          s = random_script(targets[order.pop_front()]);
          while (positions.size() < s.records.size()) begin
            int at;
            at = $urandom_range(total - 1);
            if (!placed.exists(at) && !listed(positions, at)) positions.push_back(at);
          end
          positions.sort();
          foreach (positions[i]) placed[positions[i]] = s.records[i];
        end
        records.delete();
        for (int at = 0; at < total; at++) records.push_back(placed.exists(at) ? placed[at] : add_record(random_filler()));
        commit_probed(batch_of(records), $sformatf("after chunk-end round %0d", round), after);
      end
      traffic_off(sorted_mask);
    endtask

    // routes mixed with next-hop and group records, routes that use entries set later in the batch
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
      for (int m = 0; m < MEMBERS; m++) begin
        int pick;
        pick = $urandom_range(members.size() - 1);
        r.members[m] = 16'(members[pick]);
      end
      return r;
    endfunction

    function void add_fillers(ref bf_record records[$], input int count);
      for (int i = 0; i < count; i++) records.push_back(add_record(random_filler()));
    endfunction

    task test_sorted_interleaved();
      bf_census after[CARDS];
      bf_record records[$];
      int members[$];
      prefix_s p;
      prefix_s q;
      min_results = 40000;
      sorted_start(1);
      for (int i = 0; i < stim.nh_entries; i++) members.push_back(i);
      members.push_back(20);
      members.push_back(21);

      records.delete();
      add_fillers(records, 80);
      commit_probed(batch_of(records), "after the load", after);

      // routes through next hops and groups written later in the batch
      records.delete();
      p = route4(3, 32'h0A10_0000, 16, 9, 1'b1);
      records.push_back(add_record(p));
      add_fillers(records, 5);
      records.push_back(add_record(route4(3, 32'h0A11_0000, 16, 20)));
      records.push_back(next_hop_record(20));
      records.push_back(add_record(route4(3, 32'h0A12_0000, 16, 21)));
      records.push_back(add_record(route4(3, 32'h0A12_0000, 24, 22)));
      if (IPV6_EN) records.push_back(add_record(route6(3, 64'h2001_0DB8_0010_0000, 48, 10, 1'b1)));
      records.push_back(next_hop_record(21));
      records.push_back(next_hop_record(3));
      add_fillers(records, 70);
      records.push_back(group_record(9, members));
      records.push_back(group_record(2, members));
      records.push_back(add_record(route4(4, 32'h0A13_0000, 16, 2, 1'b1)));
      records.push_back(group_record(2, members));
      records.push_back(group_record(10, members));
      add_fillers(records, 3);
      records.push_back(next_hop_record(22));
      commit_probed(batch_of(records), "after entries set behind their routes", after);

      // one prefix changed in chunks of one route between next-hop and group records
      records.delete();
      q = route4(5, 32'h0A20_0000, 16, 1);
      for (int round = 0; round < 2; round++) begin
        bf_script s;
        s = script_of(q, round == 0 ? "amd" : "dam");
        foreach (s.records[i]) begin
          records.push_back(s.records[i]);
          if ($urandom_range(1)) records.push_back(next_hop_record($urandom_range(stim.nh_entries - 1)));
          else records.push_back(group_record($urandom_range(stim.group_entries - 1), members));
        end
        if (IPV6_EN) begin
          s = script_of(mirror6(q, 5), round == 0 ? "ada" : "mdm");
          foreach (s.records[i]) begin
            records.push_back(s.records[i]);
            records.push_back(next_hop_record(20 + $urandom_range(1)));
          end
        end
        add_fillers(records, 1);
        records.push_back(next_hop_record($urandom_range(stim.nh_entries - 1)));
      end
      records.push_back(add_record(with_result(p)));
      records.push_back(group_record(9, members));
      commit_probed(batch_of(records), "after one-route chunks", after);

      // long chunks cut short by entry records, a prefix changed on both sides of each cut
      records.delete();
      for (int cut = 0; cut < 4; cut++) begin
        bf_script s;
        int run;
        int pick;
        run = (cut == 0) ? CHUNK_ROUTES + 3 : $urandom_range(40, 2);
        pick = $urandom_range(scripts.size() - 1);
        s = script_of(random_filler(), scripts[pick]);
        add_fillers(records, run);
        foreach (s.records[i]) begin
          records.push_back(s.records[i]);
          if (i + 1 < s.records.size()) records.push_back(cut % 2 ? next_hop_record(21) : group_record(10, members));
        end
      end
      records.push_back(delete_record(p));
      records.push_back(group_record(9, members));
      commit_probed(batch_of(records), "after cut chunks", after);
      traffic_off(sorted_mask);
    endtask

    // endpoints at both ends of the key space in one chunk, equal endpoints in several trees
    function void extreme_routes(int vrf, ref prefix_s routes[$]);
      routes.push_back(route4(vrf, 32'h0, 0, 1));
      routes.push_back(route4(vrf, 32'h0, 1, 2));
      routes.push_back(route4(vrf, 32'h8000_0000, 1, 3));
      routes.push_back(route4(vrf, 32'h0, 32, 4));
      routes.push_back(route4(vrf, 32'hFFFF_FFFF, 32, 5));
      routes.push_back(route4(vrf, 32'hFFFF_FFFE, 31, 6));
      routes.push_back(route4(vrf, 32'hFFFF_FF00, 24, 7));
      routes.push_back(route4(vrf, 32'h0, 24, 0, 1'b1));
      routes.push_back(route4(vrf, 32'h0A00_0000, 8, 8));
      routes.push_back(route4(vrf, 32'h7FFF_FFFE, 31, 9));
      if (!IPV6_EN) return;
      routes.push_back(route6(vrf, 64'h0, 0, 10));
      routes.push_back(route6(vrf, 64'h0, 1, 11));
      routes.push_back(route6(vrf, 64'h8000_0000_0000_0000, 1, 12));
      routes.push_back(route6(vrf, 64'h0, 64, 13));
      routes.push_back(route6(vrf, 64'h1, 64, 14));
      routes.push_back(route6(vrf, 64'hFFFF_FFFF_FFFF_FFFF, 64, 15));
      routes.push_back(route6(vrf, 64'hFFFF_FFFF_FFFF_FFFE, 64, 1, 1'b1));
      routes.push_back(route6(vrf, 64'hFFFF_FFFF_FFFF_FFFE, 63, 2));
      // the same keys as IPv4 routes above
      routes.push_back(route6(vrf, 64'h0, 32, 3));
      routes.push_back(route6(vrf, 64'h0A00_0000, 40, 4));
      routes.push_back(route6(vrf, 64'hFFFF_FFFF, 64, 5));
      routes.push_back(route6(vrf, 64'hFFFF_FFFE, 63, 6));
    endfunction

    task test_sorted_extremes();
      bf_census after[CARDS];
      bf_census previous[CARDS];
      bf_record records[$];
      prefix_s routes[$];
      prefix_s live[$];
      int vrfs[3];
      min_results = 15000;
      vrfs = '{0, 7, 3};
      sorted_start(1);

      // every extreme route in two VRFs, and the default routes in a third, in one chunk
      foreach (vrfs[v]) begin
        prefix_s all[$];
        extreme_routes(vrfs[v], all);
        foreach (all[i]) if (v < 2 || all[i].len <= 1) routes.push_back(with_result(all[i]));
      end
      records.delete();
      foreach (routes[i]) records.push_back(add_record(routes[i]));
      records.shuffle();
      check(route_records(records) <= CHUNK_ROUTES, $sformatf("%0d extreme routes do not fit one chunk", records.size()));
      commit_probed(batch_of(records), "after the extreme routes", after);

      // two or three changes to half of them at a time, one chunk each
      for (int round = 0; round < 3; round++) begin
        bf_script parts[$];
        int count;
        routes.shuffle();
        count = 0;
        records.delete();
        foreach (routes[i]) begin
          bf_script s;
          if (count >= CHUNK_ROUTES - 3) break;
          s = random_script(routes[i]);
          if (count + s.records.size() > CHUNK_ROUTES) continue;
          count += s.records.size();
          parts.push_back(s);
        end
        merge_scripts(parts, records);
        commit_probed(batch_of(records), $sformatf("after extreme round %0d", round), after);
      end

      // everything goes in one batch, the trees end empty
      records.delete();
      for (int v = 0; v < 8; v++)
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          live_routes(0, v, f[0], live);
          foreach (live[i]) records.push_back(delete_record(live[i]));
        end
      records.shuffle();
      previous = after;
      commit_probed(batch_of(records), "after deleting everything", after);
      for (int c = 0; c < card_count; c++) if (sorted_mask[c]) expect_empty(c, after[c], previous[c], "after deleting everything");
      traffic_off(sorted_mask);
    endtask

    // Every pool node is free and every tree is back in its root slot. A key left in an emptied root passes only if it
    // was a separator before the batch, because the route engine keeps a separator whose successor leaf holds no key.
    // Any other key left behind is an error.
    task expect_empty(int card, bf_census c, bf_census previous, string where);
      bit [31:0] free[POOL_LEVELS+1];
      read_pools(card, free);
      for (int l = 1; l <= POOL_LEVELS; l++)
        check(free[l] == spec_pool_nodes(l), $sformatf("card %0d %s: POOL_FREE%0d %0d, expected %0d", card, where, l, free[l],
                                                       spec_pool_nodes(l)));
      foreach (c.trees[root]) expect_no_keys(card, c.trees[root], previous, where);
    endtask

    function void expect_no_keys(int card, bf_tree_shape t, bf_census previous, string where);
      bf_tree_shape earlier;
      string kept;
      string stray;
      kept = "";
      stray = "";
      earlier = previous.tree(t.epoch, t.vrf, t.family);
      foreach (t.inner_keys[k]) stray = {stray, $sformatf(" %h", t.inner_keys[k])};
      foreach (t.leaves[i])
        foreach (t.leaves[i].keys[k]) begin
          bit [65:0] key;
          bit separator;
          key = t.leaves[i].keys[k];
          separator = 1'b0;
          if (earlier != null) foreach (earlier.inner_keys[j]) if (earlier.inner_keys[j] == key) separator = 1'b1;
          if (separator) kept = {kept, $sformatf(" %h", key)};
          else stray = {stray, $sformatf(" %h", key)};
        end
      check(t.height == 0 && stray == "", $sformatf("card %0d %s: epoch %0d vrf %0d %s tree of height %0d still holds keys%s",
                                                   card, where, t.epoch, t.vrf, t.family ? "v6" : "v4", t.height, stray));
      if (kept != "") begin
        cover_hit("separator_kept_in_empty_tree");
        note($sformatf("card %0d %s: epoch %0d vrf %0d %s keeps former separators%s", card, where, t.epoch, t.vrf,
                       t.family ? "v6" : "v4", kept));
      end
    endfunction

    function void expect_tree_empty(int card, bf_census c, bf_census previous, int vrf, string where);
      for (int e = 0; e < 2; e++)
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          bf_tree_shape t;
          t = c.tree(e[0], vrf, f[0]);
          check(t != null, $sformatf("card %0d %s: no walk of epoch %0d vrf %0d", card, where, e, vrf));
          if (t != null) expect_no_keys(card, t, previous, where);
        end
    endfunction

    // small trees deleted whole, with and without their covers in the same chunk
    task test_sorted_nested_delete();
      bf_census after[CARDS];
      bf_census previous[CARDS];
      bf_record records[$];
      prefix_s cases[8][$];
      min_results = 10000;
      sorted_start(1);
      cases[1] = '{route4(1, 32'h0, 0, 1), route4(1, 32'h0A00_0000, 8, 2)};
      cases[2] = '{route4(2, 32'h0A00_0000, 8, 2)};
      cases[3] = '{route4(3, 32'h0, 1, 1), route4(3, 32'h0A00_0000, 8, 2)};
      cases[4] = '{route4(4, 32'h0A00_0000, 8, 1), route4(4, 32'h0A01_0000, 16, 2)};
      cases[5] = '{route4(5, 32'h0, 0, 1), route4(5, 32'h0, 24, 2), route4(5, 32'hFFFF_FF00, 24, 3)};
      cases[6] = '{route4(6, 32'h0A00_0000, 8, 1), route4(6, 32'h0B00_0000, 8, 2), route4(6, 32'h0C00_0000, 8, 3)};
      cases[7] = '{route4(7, 32'h0, 0, 1), route4(7, 32'h0A00_0000, 8, 2), route4(7, 32'h0A01_0000, 16, 3)};
      records.delete();
      foreach (cases[v, i]) records.push_back(add_record(cases[v][i]));
      commit_probed(batch_of(records), "after the small trees", after);
      records.delete();
      foreach (cases[v, i]) records.push_back(delete_record(cases[v][i]));
      previous = after;
      commit_probed(batch_of(records), "after deleting the small trees", after);
      for (int c = 0; c < card_count; c++) if (sorted_mask[c]) expect_empty(c, after[c], previous[c], "after deleting the small trees");
      traffic_off(sorted_mask);
    endtask

    // a VRF emptied by one batch and filled by the next, then both in one batch
    task test_sorted_vrf_refill();
      bf_census after[CARDS];
      bf_census previous[CARDS];
      bf_record records[$];
      prefix_s live[$];
      prefix_s old_routes[$];
      int target;
      min_results = 25000;
      target = 3;
      filler_vrfs = '{2, 3, 4};
      sorted_start(1);

      records.delete();
      for (int i = 0; i < 150; i++) records.push_back(add_record(random_filler()));
      for (int i = 0; i < 60; i++) records.push_back(add_record(filler(target, IPV6_EN ? 1'(i % 2) : 1'b0)));
      records.shuffle();
      commit_probed(batch_of(records), "after the load", after);

      for (int round = 0; round < 2; round++) begin
        // every route of the VRF goes, its neighbours in the sort order change beside it
        records.delete();
        old_routes.delete();
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          live_routes(0, target, f[0], live);
          foreach (live[i]) begin
            old_routes.push_back(live[i]);
            records.push_back(delete_record(live[i]));
          end
        end
        for (int i = 0; i < 24; i++) records.push_back(add_record(filler(i % 2 ? target - 1 : target + 1, IPV6_EN ? 1'(i / 2 % 2) : 1'b0)));
        records.shuffle();
        previous = after;
        commit_probed(batch_of(records), $sformatf("round %0d after emptying vrf %0d", round, target), after);
        for (int c = 0; c < card_count; c++)
          if (sorted_mask[c]) expect_tree_empty(c, after[c], previous[c], target, $sformatf("round %0d after emptying", round));

        // filled again: some of the old prefixes with new results, and new ones
        records.delete();
        foreach (old_routes[i]) if (i % 3 == 0) records.push_back(add_record(with_result(old_routes[i])));
        for (int i = 0; i < 60; i++) records.push_back(add_record(filler(target, IPV6_EN ? 1'(i % 2) : 1'b0)));
        records.shuffle();
        commit_probed(batch_of(records), $sformatf("round %0d after filling vrf %0d", round, target), after);
      end

      // emptied and filled in one batch, some prefixes deleted and added again in either order
      records.delete();
      begin
        bf_script parts[$];
        bf_script s;
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          live_routes(0, target, f[0], live);
          foreach (live[i]) begin
            s = script_of(live[i], (i % 4 == 0) ? "da" : (i % 4 == 1) ? "ad" : "d");
            parts.push_back(s);
          end
        end
        for (int i = 0; i < 50; i++) begin
          s = new();
          s.records.push_back(add_record(filler(target, IPV6_EN ? 1'(i % 2) : 1'b0)));
          parts.push_back(s);
        end
        merge_scripts(parts, records);
      end
      commit_probed(batch_of(records), "after emptying and filling in one batch", after);
      traffic_off(sorted_mask);
    endtask

    // a tree grown to the greatest height the reduced pool allows, then deleted down to nothing
    function prefix_s climbing_route(int vrf, bit family, int k);
      if (family) return route6(vrf, 64'h2001_0DB8_0000_0000 + (64'(k) << 21), 44, 1 + k % 14);
      return route4(vrf, 32'h0A00_0000 + (k << 11), 22, 1 + k % 14);
    endfunction

    task test_sorted_height();
      bf_census after[CARDS];
      bf_census previous[CARDS];
      bf_record records[$];
      int vrf;
      int next_route[2];
      int peak[2];
      int height[2];
      int want[2];
      int round;
      min_results = 25000;
      vrf = 6;
      next_route = '{0, 0};
      peak = '{0, 0};
      // Height 4 would need more than 64 nodes at level 4 (IPv6) or 16 at level 3 (IPv4) once every node below the
      // root is half full, so at the reduced size a tree grown by updates stops at height 3.
      want = '{2, IPV6_EN ? 3 : 2};
      sorted_start(1);

      // grow, each batch above the last one's routes and shuffled within itself
      round = 0;
      do begin
        records.delete();
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          if (peak[f] >= want[f]) continue;
          for (int i = 0; i < 96; i++) begin
            records.push_back(add_record(climbing_route(vrf, f[0], next_route[f])));
            next_route[f]++;
          end
        end
        records.shuffle();
        commit_probed(batch_of(records), $sformatf("growing, batch %0d", round), after);
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          bf_tree_shape t;
          t = after[0].tree(agents[0].model.active, vrf, f[0]);
          show_tree($sformatf("growing %0d", round), t);
          check(t.height >= peak[f], $sformatf("vrf %0d %s: height fell from %0d to %0d while growing", vrf, f ? "v6" : "v4",
                                               peak[f], t.height));
          if (t.height > peak[f]) peak[f] = t.height;
        end
        round++;
      end while ((peak[0] < want[0] || peak[1] < want[1] && IPV6_EN) && round < 10);
      for (int f = 0; f < (IPV6_EN ? 2 : 1); f++)
        check(peak[f] >= want[f], $sformatf("vrf %0d %s: height %0d after %0d batches, %0d wanted", vrf, f ? "v6" : "v4",
                                            peak[f], round, want[f]));

      // shrink: a third of the routes at a time, the rest at the end
      height = peak;
      for (int cut = 0; cut < 4; cut++) begin
        prefix_s live[$];
        records.delete();
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          live_routes(0, vrf, f[0], live);
          live.shuffle();
          foreach (live[i]) if (cut == 3 || i < live.size() / 3) records.push_back(delete_record(live[i]));
        end
        previous = after;
        commit_probed(batch_of(records), $sformatf("shrinking, batch %0d", cut), after);
        for (int c = 0; c < card_count; c++) begin
          if (!sorted_mask[c]) continue;
          for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
            bf_tree_shape t;
            int endpoints;
            int bound;
            t = after[c].tree(agents[c].model.active, vrf, f[0]);
            endpoints = live_endpoints(c, vrf, f[0]);
            bound = height_bound(leaf_bound(endpoints, f[0]), f[0]);
            if (c == 0) show_tree($sformatf("shrinking %0d", cut), t);
            check(t.height <= bound, $sformatf("card %0d shrink %0d: vrf %0d %s height %0d for %0d endpoints, bound %0d", c,
                                               cut, vrf, f ? "v6" : "v4", t.height, endpoints, bound));
            check(t.height <= height[f], $sformatf("card %0d shrink %0d: vrf %0d %s height rose from %0d to %0d", c, cut, vrf,
                                                   f ? "v6" : "v4", height[f], t.height));
            check(t.thin == 0, $sformatf("card %0d shrink %0d: vrf %0d %s has %0d nodes below half full", c, cut, vrf,
                                         f ? "v6" : "v4", t.thin));
            height[f] = t.height;
          end
        end
      end
      for (int c = 0; c < card_count; c++) if (sorted_mask[c]) expect_empty(c, after[c], previous[c], "after the last deletes");
      traffic_off(sorted_mask);
    endtask

    // Routes that run out the chosen level first. Rising IPv6 routes leave about seven leaves under a level-4 node, so
    // level 4 runs out before 512 leaves are taken. Random IPv4 routes leave more than eight, so level 5 runs out first.
    function prefix_s growth_route(int level, int k);
      if (level == 4) return route6(1 + k % 2, 64'h2001_0DB8_0000_0000 + (64'(k / 2) << 9), 56, 1 + k % 14);
      return route4(1 + k % 4, $urandom, $urandom_range(28, 20), 1 + k % 14);
    endfunction

    // The batch takes growth routes in shuffled chunks of 64 until it fails, then a tail of routes, next hops and a
    // group that the discard must skip.
    task grow_to_failure(int card, bf_batch base, int level, output bf_batch grown, output int added);
      bf_card_agent a;
      bit [31:0] words[$];
      bit [31:0] status;
      bit failed;
      int members[$];
      bf_batch tail;
      a = agents[card];
      grown = new(base.number);
      foreach (base.records[i]) begin
        grown.records.push_back(base.records[i]);
        base.records[i].encode(words);
      end
      a.write_words(words);
      failed = 1'b0;
      added = 0;
      while (!failed && added < 8000) begin
        bf_record chunk[$];
        int unsigned errors_before;
        for (int i = 0; i < CHUNK_ROUTES; i++) begin
          chunk.push_back(stim.route_add(growth_route(level, added)));
          added++;
        end
        chunk.shuffle();
        words.delete();
        foreach (chunk[i]) begin
          grown.records.push_back(chunk[i]);
          chunk[i].encode(words);
        end
        errors_before = error_count;
        a.write_words(words, 4000);
        if (error_count != errors_before) begin
          check(1'b0, $sformatf("card %0d: builder stopped taking records after %0d growth routes", card, added));
          finish();
        end
        a.reg_read(REG_BATCH_STATUS, status);
        failed = status[2:0] == BATCH_DISCARDING || status[2:0] == BATCH_FAILED;
      end
      check(failed, $sformatf("card %0d: no pool level ran out after %0d growth routes", card, added));
      note($sformatf("card %0d: batch %0d failed within %0d growth routes", card, base.number, added));

      for (int i = 0; i < stim.nh_entries; i++) members.push_back(i);
      tail = new(base.number);
      add_fillers(tail.records, 40);
      tail.records.push_back(next_hop_record(30));
      tail.records.push_back(group_record(12, members));
      add_fillers(tail.records, 10);
      words.delete();
      foreach (tail.records[i]) begin
        grown.records.push_back(tail.records[i]);
        tail.records[i].encode(words);
      end
      begin
        bf_record last;
        last = new(REC_BATCH_END);
        last.batch = base.number;
        last.count = grown.records.size();
        last.encode(words);
      end
      a.write_words(words);
      a.open_or_queue(grown);
    endtask

    // lowest free counts, read seldom enough to leave the register port to the change queue
    task sparse_poll(int card);
      for (int l = 0; l <= POOL_LEVELS; l++) poll_min[l] = 1 << 30;
      while (polling) begin
        bit [31:0] free[POOL_LEVELS+1];
        read_pools(card, free);
        for (int l = 1; l <= POOL_LEVELS; l++) if (int'(free[l]) < poll_min[l]) poll_min[l] = int'(free[l]);
        repeat (200) @(negedge clock_if.clk);
      end
    endtask

    // A large sorted batch that runs one pool level out on the supervisor alone. The NACK frame of a line card that
    // runs out is checked by nack_pool on five cards.
    task test_sorted_pool();
      bf_census after[CARDS];
      bf_update_tests update_view;
      bf_batch b;
      bf_batch base;
      bf_batch grown;
      bf_batch retry;
      bf_record records[$];
      bit [31:0] pools[POOL_LEVELS+1];
      bit [31:0] status;
      bit [31:0] outcome[CARDS];
      prefix_s touched[$];
      int level;
      int added;
      int emptied;
      int members[$];
      if (!$value$plusargs("pool_level=%d", level)) level = 4;
      min_results = 30000;
      full_load = 1'b1;
      lead_ns = 4000;
      sorted_cards = 1;
      sorted_mask = 1;
      stim = front_door_stimulus();
      update_view = this;
      update_view.stim = stim;
      start_cards(1, 1'b1);
      focus_traffic_on(sorted_mask);
      b = new_batch();
      stim.fill_next_hops(b, stim.nh_entries);
      stim.fill_groups(b, stim.group_entries);
      commit_round(sorted_mask, b, lead_ns, 1'b1);
      filler_vrfs = '{5, 6, 7};
      for (int i = 0; i < stim.nh_entries; i++) members.push_back(i);

      records.delete();
      add_fillers(records, 40);
      commit_probed(batch_of(records), "after the load", after);
      read_pools(0, pools);

      // routes between a next hop and a group, then growth until a level runs out
      records.delete();
      add_fillers(records, 30);
      records.push_back(next_hop_record(24));
      add_fillers(records, 30);
      records.push_back(group_record(11, members));
      records.push_back(add_record(route4(6, 32'h0A30_0000, 16, 11, 1'b1)));
      records.push_back(add_record(route4(6, 32'h0A31_0000, 16, 24)));
      base = batch_of(records);
      polling = 1'b1;
      fork
        sparse_poll(0);
      join_none
      grow_to_failure(0, base, level, grown, added);
      agents[0].wait_batch_state(BATCH_FAILED, 800000, status);
      polling = 1'b0;
      repeat (400) @(negedge clock_if.clk);
      check(status[2:0] == BATCH_FAILED && status[7:4] == FAIL_POOL && status[31:16] == base.number,
            $sformatf("card 0: BATCH_STATUS %h, expected batch %0d failed with reason %0d", status, base.number, FAIL_POOL));
      agents[0].reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_FAILED), 32'(1 << IRQ_FAILED), "IRQ_STATUS batch failed");

      // the level that ran out is the one whose free count fell furthest in proportion
      emptied = 1;
      for (int l = 2; l <= POOL_LEVELS; l++)
        if (longint'(poll_min[l]) * spec_pool_nodes(emptied) < longint'(poll_min[emptied]) * spec_pool_nodes(l)) emptied = l;
      note($sformatf("card 0: lowest free counts %0d/%0d/%0d/%0d/%0d while %0d growth routes were written, level %0d ran out",
                     poll_min[1], poll_min[2], poll_min[3], poll_min[4], poll_min[5], added, emptied));
      check(emptied == level, $sformatf("level %0d ran out where level %0d was aimed at", emptied, level));

      // own NACK and abort, free counts and the old epoch back
      // The supervisor's own vote and ABORT never leave the card, so the model is told of the abort here.
      decide(sorted_mask, sorted_mask, base.number, 400000, outcome);
      expect_outcome(sorted_mask, outcome, 1'b0, base.number);
      if (COORD_EN) begin
        agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, {16'd1, 16'd0}, 32'hFFFF_FFFF, "COORD_VOTES");
        agents[SUPERVISOR].abort_delivered(base.number);
      end else begin
        expect_nack_reason(0, base.number, FAIL_POOL);
      end
      settle(sorted_mask, 100000);
      expect_pools(0, pools, "after the abort");
      check_epochs(sorted_mask);
      check_protocol(sorted_mask, "after the abort");
      batch_prefixes(grown, touched);
      touched.shuffle();
      while (touched.size() > 200) void'(touched.pop_back());
      probe_ranges(sorted_mask, touched);
      wait_coordinator_idle();
      clear_irqs(sorted_mask);
      audit(0, "after the abort", after[0]);

      // the records written before the growth commit
      retry = new_batch();
      retry.records = base.records;
      commit_probed(retry, "after the retry", after);
      traffic_off(sorted_mask);
    endtask
  endclass

endpackage
