package bf_pool_test_pkg;
  import bf_pkg::*;
  import bf_model_pkg::*;
  import bf_tb_stim_pkg::*;
  import bf_tb_pkg::*;
  import bf_test_pkg::*;
  import bf_update_test_pkg::*;
  import bf_recovery_pkg::*;
  import bf_table_test_pkg::*;
  import bf_sorted_test_pkg::*;
  import bf_mixed_test_pkg::*;
  import bf_protocol_test_pkg::*;

  class bf_pool_tests extends bf_protocol_tests;
    function new(bf_card_agent cards[$], bf_fabric network, bf_backdoor tables, string name);
      super.new(cards, network, tables, name);
    endfunction

    virtual task run_more();
      case (test_name)
        "pool_exhaust": test_pool_exhaust();
        default: super.run_more();
      endcase
    endtask

    // one live route under each of up to count distinct nodes of a level, from the active trees of a card
    function void routes_below(int card, int level, int count, bit family, int tree_vrfs[$], ref prefix_s picked[$]);
      bf_census census;
      bit nodes[int];
      census = census_walk(card, 1 << agents[card].model.active, "picking deletes");
      picked.delete();
      foreach (tree_vrfs[i]) begin
        bf_tree_shape t;
        prefix_s live[$];
        t = census.tree(agents[card].model.active, tree_vrfs[i], family);
        if (t == null) continue;
        live_routes(card, tree_vrfs[i], family, live);
        foreach (live[k]) begin
          int at;
          if (picked.size() >= count) return;
          at = t.leaf_at(prefix_low(live[k]));
          if (at < 0 || t.leaves[at].path[level] < 0 || nodes.exists(t.leaves[at].path[level])) continue;
          nodes[t.leaves[at].path[level]] = 1'b1;
          picked.push_back(live[k]);
        end
      end
    endfunction

    // lookups at both ends of each route and just outside them, all answered before the task returns
    task look_at(int card, prefix_s routes[$]);
      longint results_before;
      int queued;
      int waited;
      results_before = agents[card].results;
      queued = 0;
      foreach (routes[i]) begin
        bit [65:0] keys[4];
        keys = '{prefix_low(routes[i]), prefix_low(routes[i]) - 1, prefix_high(routes[i]) - 1, prefix_high(routes[i])};
        foreach (keys[k]) begin
          request_t q;
          bit [127:0] noise;
          if (keys[k] >= key_top(routes[i].family)) continue;
          noise = bf_stimulus::random_address();
          q = focus_request(card);
          q.vrf = routes[i].vrf;
          q.family = routes[i].family;
          q.dst_addr = key_address(routes[i].family, keys[k]);
          if (routes[i].family) q.dst_addr[63:0] = noise[63:0];
          agents[card].requests.push_back(q);
          queued++;
        end
      end
      waited = 0;
      while (agents[card].requests.size() > 16 && waited < 200000) begin
        @(negedge clock_if.clk);
        waited++;
      end
      repeat (80) @(negedge clock_if.clk);
      check(agents[card].results - results_before >= queued,
            $sformatf("card %0d: %0d results after %0d lookups were queued", card, agents[card].results - results_before,
                      queued));
    endtask

    function int level_at_reserve(bit [31:0] free[POOL_LEVELS+1]);
      int level;
      level = 0;
      for (int l = 1; l <= POOL_LEVELS; l++) begin
        if (free[l] != spec_reserve(l) || free[l] >= spec_pool_nodes(l)) continue;
        if (level == 0 || spec_pool_nodes(l) - free[l] > spec_pool_nodes(level) - free[level]) level = l;
      end
      return level;
    endfunction

    // a level held at its reserve, a growth batch refused, the guaranteed deletes, a larger batch of deletes, and every
    // route deleted a chunk at a time, on one card
    task test_pool_exhaust();
      int card;
      int mask;
      bit family;
      int tree_vrfs[$];
      int next_route[8];
      int size;
      int attempts;
      int level;
      bit refused;
      bit committed;
      int failed_mask;
      bit [31:0] free[POOL_LEVELS+1];
      bf_batch batches[CARDS];
      prefix_s picked[$];
      card = SUPERVISOR;
      mask = 1 << card;
      family = IPV6_EN;
      tree_vrfs = '{4, 5, 6, 7};
      foreach (next_route[v]) next_route[v] = 0;
      min_results = 30000;
      lead_ns = 6000;
      bring_up(1);

      // batches of up to 256 routes until a level sits at its reserve, then batches of 16 until one is refused
      size = 256;
      level = 0;
      refused = 1'b0;
      attempts = 0;
      while (!refused && attempts < 120) begin
        bf_batch b;
        bit shared;
        shared = level > 0;
        if (shared) size = 16;
        b = new_batch();
        for (int i = 0; i < size; i++) begin
          int v;
          v = shared ? tree_vrfs[attempts % tree_vrfs.size()] : tree_vrfs[i % tree_vrfs.size()];
          add_route(b, ascending_route(v, family, next_route[v]));
          next_route[v]++;
        end
        foreach (batches[c]) batches[c] = b;
        try_batch(mask, batches, $sformatf("with %0d more routes", size), committed, failed_mask);
        attempts++;
        read_pools(card, free);
        note($sformatf("batch %0d of %0d routes %s, card %0d free %0d/%0d/%0d/%0d/%0d", b.number, size,
                       committed ? "committed" : "failed", card, free[1], free[2], free[3], free[4], free[5]));
        for (int l = 1; l <= POOL_LEVELS; l++)
          check(free[l] >= spec_reserve(l), $sformatf("card %0d: POOL_FREE%0d %0d between batches, below its reserve %0d", card,
                                                      l, free[l], spec_reserve(l)));
        if (!committed) begin
          check(failed_mask == mask, $sformatf("cards %b failed the growth batch, expected %b", failed_mask, mask));

          // try_batch reads the supervisor's own NACK from COORD_VOTES, and it crosses the fabric only without the
          // coordinator
          if (!COORD_EN) expect_nack_reason(card, b.number, REASON_POOL);
          foreach (b.records[i]) void'(focus.pop_back());
          for (int i = size - 1; i >= 0; i--) begin
            int v;
            v = shared ? tree_vrfs[(attempts - 1) % tree_vrfs.size()] : tree_vrfs[i % tree_vrfs.size()];
            next_route[v]--;
          end
          if (shared) refused = 1'b1;
          else if (size > 1) size /= 2;
        end
        level = level_at_reserve(free);

        // a single route refused leaves nothing smaller to try
        if (!committed && !shared && size == 1 && level == 0) begin
          check(1'b0, $sformatf("card %0d refused one route with free %0d/%0d/%0d/%0d/%0d, no level at its reserve", card,
                                free[1], free[2], free[3], free[4], free[5]));
          traffic_off(mask);
          return;
        end
      end
      check(refused, $sformatf("no growth batch was refused within %0d batches", attempts));
      if (!refused) begin
        traffic_off(mask);
        return;
      end
      note($sformatf("card %0d level %0d at its reserve of %0d (%0d of %0d nodes in use) after %0d batches", card, level,
                     spec_reserve(level), spec_pool_nodes(level) - free[level], spec_pool_nodes(level), attempts));
      cover_hit($sformatf("pool_exhaust_level_%0d", level));

      // the guaranteed batch, under distinct nodes of the level, with only the reserve free
      routes_below(card, level, SPEC_GUARANTEED_DELETES, family, tree_vrfs, picked);
      check(picked.size() == SPEC_GUARANTEED_DELETES, $sformatf("only %0d routes under distinct level-%0d nodes",
                                                                picked.size(), level));
      begin
        bf_batch b;
        b = new_batch();
        foreach (picked[i]) delete_route(b, picked[i]);
        b.fill_covers(agents[card].model.shadow());
        batches[card] = b;
        try_batch(mask, batches, $sformatf("with the %0d guaranteed deletes", picked.size()), committed, failed_mask);
        check(committed, $sformatf("card %0d: %0d deletes, the guaranteed batch, did not commit at the reserve of level %0d",
                                   card, picked.size(), level));
        look_at(card, picked);
        cover_hit("pool_exhaust_guaranteed_deletes");
      end

      // more deletes than the guarantee, under one node more than the level has free, which may be refused
      read_pools(card, free);
      routes_below(card, level, int'(free[level]) + 1, family, tree_vrfs, picked);
      if (picked.size() > SPEC_GUARANTEED_DELETES) begin
        bf_batch b;
        b = new_batch();
        foreach (picked[i]) delete_route(b, picked[i]);
        b.fill_covers(agents[card].model.shadow());
        batches[card] = b;
        try_batch(mask, batches, $sformatf("with %0d deletes under distinct level-%0d nodes", picked.size(), level), committed,
                  failed_mask);
        note($sformatf("card %0d: %0d deletes under distinct level-%0d nodes with %0d free %s", card, picked.size(), level,
                       free[level], committed ? "committed" : "were refused"));
        cover_hit(committed ? "pool_exhaust_large_deletes_committed" : "pool_exhaust_large_deletes_refused");
        look_at(card, picked);
      end else begin
        check(1'b0, $sformatf("level %0d has only %0d nodes under the trees' routes", level, picked.size()));
      end

      // every route goes, a sorter chunk at a time, and a refused chunk goes as guaranteed batches
      attempts = 0;
      forever begin
        prefix_s chunk[$];
        bf_batch b;
        chunk.delete();
        foreach (tree_vrfs[i]) begin
          prefix_s live[$];
          live_routes(card, tree_vrfs[i], family, live);
          foreach (live[k]) if (chunk.size() < SORTER_CHUNK) chunk.push_back(live[k]);
        end
        if (chunk.size() == 0 || attempts >= 200) break;
        b = new_batch();
        foreach (chunk[i]) delete_route(b, chunk[i]);
        b.fill_covers(agents[card].model.shadow());
        batches[card] = b;
        try_batch(mask, batches, $sformatf("with a chunk of %0d deletes", chunk.size()), committed, failed_mask);
        attempts++;
        if (!committed) begin
          check(chunk.size() > SPEC_GUARANTEED_DELETES, $sformatf("card %0d: %0d deletes were refused", card, chunk.size()));
          cover_hit("pool_exhaust_chunk_split");
          for (int first = 0; first < chunk.size(); first += SPEC_GUARANTEED_DELETES) begin
            prefix_s part[$];
            for (int i = first; i < chunk.size() && i < first + SPEC_GUARANTEED_DELETES; i++) part.push_back(chunk[i]);
            b = new_batch();
            foreach (part[i]) delete_route(b, part[i]);
            b.fill_covers(agents[card].model.shadow());
            batches[card] = b;
            try_batch(mask, batches, $sformatf("with %0d guaranteed deletes", part.size()), committed, failed_mask);
            check(committed, $sformatf("card %0d: %0d deletes, within the guarantee, did not commit", card, part.size()));
            attempts++;
          end
        end
        look_at(card, chunk);
        read_pools(card, free);
        note($sformatf("card %0d after %0d delete batches: free %0d/%0d/%0d/%0d/%0d", card, attempts, free[1], free[2],
                       free[3], free[4], free[5]));
      end
      check(attempts < 200, $sformatf("card %0d still held routes after 200 delete batches", card));
      read_pools(card, free);
      for (int l = 1; l <= POOL_LEVELS; l++)
        check(free[l] == spec_pool_nodes(l), $sformatf("card %0d: POOL_FREE%0d %0d with the table empty, the level holds %0d",
                                                       card, l, free[l], spec_pool_nodes(l)));
      check_reachable(card);
      traffic_off(mask);
    endtask
  endclass

endpackage
