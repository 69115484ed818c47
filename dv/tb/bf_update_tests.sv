package bf_update_test_pkg;
  import bf_pkg::*;
  import bf_model_pkg::*;
  import bf_tb_stim_pkg::*;
  import bf_tb_cover_pkg::*;
  import bf_tb_pkg::*;
  import bf_test_pkg::*;

  // batch states and failure reasons of BATCH_STATUS
  localparam int STATE_IDLE = 0;
  localparam int STATE_PREPARED = 2;
  localparam int STATE_FAILED = 3;
  localparam int REASON_POOL = 1;
  localparam int REASON_MALFORMED = 3;

  localparam int IRQ_BIT_PREPARED = 0;
  localparam int UPDATE_RATE_LIMIT = 150000;

  // nodes of pool levels 1 to 5
  function automatic int spec_pool_nodes(int level);
    int reduced[5] = '{8, 8, 16, 64, 512};
    int full[5] = '{128, 512, 2048, 16384, 98304};
    return REDUCED ? reduced[level - 1] : full[level - 1];
  endfunction

  function automatic int spec_keys(bit family);
    return family ? 10 : 15;
  endfunction

  // fewest keys a node below the root keeps once deletes have joined or rebalanced it
  function automatic int half_keys(bit family);
    return spec_keys(family) / 2;
  endfunction

  function automatic bit [65:0] key_top(bit family);
    return family ? (66'd1 << 65) : (66'd1 << 33);
  endfunction

  class bf_leaf;
    int addr;
    int parent;
    int path[POOL_LEVELS+1];
    bit [65:0] low;
    bit [65:0] high;
    bit [65:0] keys[$];
  endclass

  class bf_tree_shape;
    int root;
    bit epoch;
    int vrf;
    bit family;
    int height;
    int nodes[POOL_LEVELS+1];
    bf_leaf leaves[$];
    bit [65:0] inner_keys[$];
    int thin;

    function int leaf_at(bit [65:0] key);
      foreach (leaves[i]) if (leaves[i].low <= key && key < leaves[i].high) return i;
      return -1;
    endfunction

    // the key starts a leaf other than the first
    function bit leaf_boundary(bit [65:0] key);
      for (int i = 1; i < leaves.size(); i++) if (leaves[i].low == key) return 1'b1;
      return 1'b0;
    endfunction

    // the key separates two leaves with different parents
    function bit parent_boundary(bit [65:0] key);
      for (int i = 1; i < leaves.size(); i++)
        if (leaves[i].low == key && leaves[i].parent != leaves[i-1].parent) return 1'b1;
      return 1'b0;
    endfunction

    function bit stored(bit [65:0] key);
      foreach (inner_keys[i]) if (inner_keys[i] == key) return 1'b1;
      foreach (leaves[i]) foreach (leaves[i].keys[k]) if (leaves[i].keys[k] == key) return 1'b1;
      return 1'b0;
    endfunction

  endclass

  class bf_census;
    bf_tree_shape trees[int];
    bit used[POOL_LEVELS+1][int];

    function bf_tree_shape tree(bit epoch, int vrf, bit family);
      int root;
      root = bf_tree_image::root_addr(epoch, vrf, family);
      return trees.exists(root) ? trees[root] : null;
    endfunction

    function int leaf_count(bit epoch, int vrf, bit family);
      bf_tree_shape t;
      t = tree(epoch, vrf, family);
      return (t == null) ? 0 : t.leaves.size();
    endfunction
  endclass

  // split, join and rebalance seen between two walks of one tree
  class bf_shape_events;
    int splits;
    int joins;
    int moves;

    function void compare(bf_tree_shape earlier, bf_tree_shape later);
      bit was_low[bit [65:0]];
      bit was_inside[bit [65:0]];
      if (earlier == null || later == null) return;
      if (later.leaves.size() > earlier.leaves.size()) splits++;
      if (later.leaves.size() < earlier.leaves.size()) joins++;
      if (later.leaves.size() > earlier.leaves.size()) return;
      foreach (earlier.leaves[i]) begin
        was_low[earlier.leaves[i].low] = 1'b1;
        foreach (earlier.leaves[i].keys[k]) was_inside[earlier.leaves[i].keys[k]] = 1'b1;
      end
      // a key that moved from inside a leaf to a leaf boundary without a split
      foreach (later.leaves[i])
        if (i > 0 && !was_low.exists(later.leaves[i].low) && was_inside.exists(later.leaves[i].low)) begin
          moves++;
          break;
        end
    endfunction
  endclass

  class bf_visit;
    int level;
    int addr;
    int parent;
    int path[POOL_LEVELS+1];
    bit [65:0] low;
    bit [65:0] high;
  endclass

  class bf_update_tests extends bf_tests;
    bf_stimulus stim;
    prefix_s focus[$];
    int all_vrfs[$];
    bit [BATCH_W-1:0] batch_number;
    longint lead_ns;
    bit full_load;
    int audits;

    function new(bf_card_agent cards[$], bf_fabric network, bf_backdoor tables, string name);
      super.new(cards, network, tables, name);
      batch_number = 0;
      lead_ns = 12000;
      full_load = 1'b0;
      audits = 0;
      for (int v = 0; v < (1 << VRF_IDX_W) && v < 8; v++) all_vrfs.push_back(v);
    endfunction

    // prefixes
    function prefix_s route4(int vrf, bit [31:0] addr, int len, int index, bit ecmp = 1'b0);
      prefix_s p;
      p.vrf = VRF_W'(vrf);
      p.family = 1'b0;
      p.addr = prefix_clean(1'b0, {96'b0, addr}, len);
      p.len = len;
      p.ecmp = ecmp;
      p.index = NH_W'(index);
      return p;
    endfunction

    function prefix_s route6(int vrf, bit [63:0] upper, int len, int index, bit ecmp = 1'b0);
      prefix_s p;
      p.vrf = VRF_W'(vrf);
      p.family = 1'b1;
      p.addr = prefix_clean(1'b1, {upper, 64'b0}, len);
      p.len = len;
      p.ecmp = ecmp;
      p.index = NH_W'(index);
      return p;
    endfunction

    function bf_batch new_batch();
      bf_batch b;
      batch_number++;
      b = new(batch_number);
      return b;
    endfunction

    function void add_route(bf_batch b, prefix_s p);
      b.records.push_back(stim.route_add(p));
      focus.push_back(p);
    endfunction

    function void delete_route(bf_batch b, prefix_s p);
      b.records.push_back(stim.route_delete(p));
    endfunction

    // live prefixes of one tree in the shadow model of a card
    function void live_routes(int card, int vrf, bit family, ref prefix_s routes[$]);
      bf_tables t;
      routes.delete();
      t = agents[card].model.shadow();
      foreach (t.prefixes[i])
        if (t.prefixes[i].vrf == (vrf & VRF_MASK) && t.prefixes[i].family == family) routes.push_back(t.prefixes[i]);
    endfunction

    // lookups aimed at the routes of the test
    function bit [127:0] key_near(prefix_s p);
      bit [65:0] low;
      bit [65:0] high;
      bit [65:0] key;
      bit [127:0] noise;
      int roll;
      low = prefix_low(p);
      high = prefix_high(p);
      noise = bf_stimulus::random_address();
      roll = $urandom_range(99);
      if (roll < 20) key = low;
      else if (roll < 35) key = high - 1;
      else if (roll < 50) key = high;
      else if (roll < 60) key = low - 1;
      else key = low + ({$urandom, $urandom, $urandom} % (high - low));
      if (p.family) return {key[63:0], noise[63:0]};
      return {noise[127:32], key[31:0]};
    endfunction

    function request_t focus_request(int card);
      request_t q;
      bf_card_agent a;
      int epoch;
      a = agents[card];
      epoch = $urandom_range(1);
      q = stim.random_request(a.model.tables[epoch], all_vrfs, IPV6_EN);
      if (focus.size() > 0 && $urandom_range(9) != 0) begin
        prefix_s p;
        int pick;
        pick = $urandom_range(focus.size() - 1);
        p = focus[pick];
        q.vrf = p.vrf;
        if (REDUCED && $urandom_range(7) == 0) q.vrf = p.vrf | VRF_W'($urandom_range(15) << VRF_IDX_W);
        q.family = p.family;
        q.dst_addr = key_near(p);
      end
      return q;
    endfunction

    task focus_feed(int card);
      bf_card_agent a;
      a = agents[card];
      while (!feed_stop) begin
        while (a.requests.size() < 16) a.requests.push_back(focus_request(card));
        @(negedge clock_if.clk);
      end
    endtask

    task focus_traffic_on(int mask);
      feed_stop = 1'b0;
      for (int c = 0; c < card_count; c++) begin
        if (mask[c]) begin
          fork
            automatic int card = c;
            focus_feed(card);
          join_none
          if (!full_load) begin
            fork
              automatic int card = c;
              vary_gaps(card, 1 << 30);
            join_none
          end
        end
      end
    endtask

    // cards up, next hops and groups committed, lookups running
    task bring_up(int cards);
      int mask;
      bf_batch b;
      mask = (1 << cards) - 1;
      stim = front_door_stimulus();
      start_cards(cards, 1'b1);
      focus_traffic_on(mask);
      b = new_batch();
      stim.fill_next_hops(b, stim.nh_entries);
      stim.fill_groups(b, stim.group_entries);
      commit_round(mask, b, lead_ns, 1'b1);
      for (int c = 0; c < cards; c++) begin
        bf_census census;
        audit(c, "after the next-hop batch", census);
      end
    endtask

    // walk of every tree reachable from the roots of the chosen epochs
    function bf_census census_walk(int card, int epochs, string where);
      bf_census c;
      c = new();
      for (int e = 0; e < 2; e++) begin
        if (!epochs[e]) continue;
        for (int v = 0; v < (1 << VRF_IDX_W); v++)
          for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) walk_tree(card, c, e[0], v, f[0], where);
      end
      foreach (c.trees[r])
        if (c.trees[r].epoch == agents[card].model.active)
          coverage().sample_tree(card, c.trees[r].vrf, c.trees[r].family, c.trees[r].height, c.trees[r].nodes);
      return c;
    endfunction

    function void walk_tree(int card, bf_census c, bit epoch, int vrf, bit family, string where);
      bf_tree_shape t;
      bf_tables model;
      bf_visit stack[$];
      bf_visit first;
      bit seen[longint];
      int starts[bit [72:0]];
      int root;
      int width;
      string tag;

      root = bf_tree_image::root_addr(epoch, vrf, family);
      tag = $sformatf("card %0d %s, epoch %0d vrf %0d %s", card, where, epoch, vrf, family ? "v6" : "v4");
      model = agents[card].model.tables[epoch];
      width = family_width(family);
      foreach (model.prefixes[i])
        if (model.prefixes[i].vrf == vrf && model.prefixes[i].family == family)
          starts[{7'(model.prefixes[i].len), prefix_low(model.prefixes[i])}] = i;

      t = new();
      t.root = root;
      t.epoch = epoch;
      t.vrf = vrf;
      t.family = family;
      t.height = 0;
      t.thin = 0;
      for (int l = 0; l <= POOL_LEVELS; l++) t.nodes[l] = 0;
      c.trees[root] = t;

      first = new();
      first.level = 0;
      first.addr = root;
      first.parent = -1;
      first.low = 66'd0;
      first.high = key_top(family);
      foreach (first.path[l]) first.path[l] = -1;
      stack.push_back(first);

      while (stack.size() > 0) begin
        bf_visit at;
        bit [NODE_CODE_W-1:0] code;
        node_t node;
        int status;
        int count;
        bit leaf;
        bit [65:0] keys[$];
        bit [65:0] slot_low[$];
        bit [65:0] slot_high[$];
        at = stack.pop_back();
        backdoor.node(card, at.level, at.addr, 1'b0, code);
        status = node_decode(code, node);
        check(status < 2, $sformatf("%s: uncorrectable node at level %0d address %0d", tag, at.level, at.addr));
        if (status >= 2) continue;
        if (at.level == 0) begin
          t.height = node.header.height;
          if (t.height > MAX_HEIGHT) begin
            check(1'b0, $sformatf("%s: root height %0d", tag, t.height));
            continue;
          end
        end else begin
          longint id;
          id = (longint'(at.level) << 32) | longint'(at.addr);
          check(!seen.exists(id), $sformatf("%s: node %0d of level %0d has two parents", tag, at.addr, at.level));
          if (seen.exists(id)) continue;
          seen[id] = 1'b1;
          c.used[at.level][at.addr] = 1'b1;
          check(!backdoor.is_free(card, at.level, at.addr),
                      $sformatf("%s: node %0d of level %0d is reachable and free", tag, at.addr, at.level));
        end
        t.nodes[at.level]++;
        leaf = (at.level == POOL_LEVELS) || (at.level == 0 && t.height == 0);
        count = node.header.count;
        if (count > spec_keys(family)) begin
          check(1'b0, $sformatf("%s: node %0d of level %0d holds %0d keys", tag, at.addr, at.level, count));
          continue;
        end
        if (at.level != 0 && count < half_keys(family)) t.thin++;

        // keys sorted within the span
        for (int i = 0; i < count; i++)
          keys.push_back(family ? {1'b0, node.keys[65*i +: 65]} : {33'b0, node.keys[33*i +: 33]});
        foreach (keys[i]) begin
          check(keys[i] > at.low && keys[i] < at.high && (i == 0 || keys[i] > keys[i-1]),
                      $sformatf("%s: key %0d (%h) of node %0d at level %0d outside %h to %h or out of order", tag, i,
                                keys[i], at.addr, at.level, at.low, at.high));
        end
        for (int i = 0; i <= count; i++) begin
          slot_low.push_back(i == 0 ? at.low : keys[i-1]);
          slot_high.push_back(i == count ? at.high : keys[i]);
        end

        // every stored result belongs to a live prefix that covers its slot, placed by the rule
        for (int i = 0; i <= count; i++) begin
          route_t r;
          bit [65:0] start;
          bit [65:0] span;
          int at_prefix;
          prefix_s p;
          r = node.result[i];
          if (!r.valid || slot_low[i] >= slot_high[i]) continue;
          if (int'(r.length) > width) begin
            check(1'b0, $sformatf("%s: slot %0d of node %0d at level %0d holds length %0d", tag, i, at.addr,
                                        at.level, r.length));
            continue;
          end
          span = (int'(r.length) == 0) ? ~66'd0 : ((66'd1 << (width - int'(r.length))) - 1);
          start = slot_low[i] & ~span;
          at_prefix = starts.exists({7'(r.length), start}) ? starts[{7'(r.length), start}] : -1;
          if (at_prefix >= 0) p = model.prefixes[at_prefix];
          if (at_prefix < 0 || slot_high[i] > prefix_high(p) || p.ecmp != r.ecmp ||
              (p.index & (p.ecmp ? GROUP_MASK : NH_MASK)) != (r.index & (r.ecmp ? GROUP_MASK : NH_MASK))) begin
            check(1'b0, $sformatf("%s: slot %0d (%h to %h) of node %0d at level %0d holds %s %0d/%0d, no live prefix covers it",
                                        tag, i, slot_low[i], slot_high[i], at.addr, at.level, r.ecmp ? "group" : "nh",
                                        r.index, r.length));
            continue;
          end
          if (at.level != 0)
            check(!(prefix_low(p) <= at.low && at.high <= prefix_high(p)),
                        $sformatf("%s: slot %0d of node %0d at level %0d holds %s, which covers the whole node (%h to %h)",
                                  tag, i, at.addr, at.level, prefix_text(p), at.low, at.high));
        end

        if (leaf) begin
          bf_leaf l;
          l = new();
          l.addr = at.addr;
          l.parent = at.parent;
          l.path = at.path;
          l.path[at.level] = at.addr;
          l.low = at.low;
          l.high = at.high;
          l.keys = keys;
          t.leaves.push_back(l);
          continue;
        end
        check(at.level == 0 || !node.header.leaf,
                    $sformatf("%s: leaf at level %0d address %0d", tag, at.level, at.addr));
        foreach (keys[i]) t.inner_keys.push_back(keys[i]);
        begin
          int next;
          next = (at.level == 0) ? (LEVELS - t.height) : (at.level + 1);
          // children go on the stack last first, so leaves are met in key order
          for (int i = count; i >= 0; i--) begin
            bf_visit child;
            child = new();
            child.level = next;
            child.addr = int'(node.child[i]);
            child.parent = at.addr;
            child.path = at.path;
            child.path[at.level] = at.addr;
            child.low = slot_low[i];
            child.high = slot_high[i];
            if (child.addr >= spec_pool_nodes(next)) begin
              check(1'b0, $sformatf("%s: child %0d of node %0d at level %0d points past level %0d", tag, i,
                                          at.addr, at.level, next));
              continue;
            end
            stack.push_back(child);
          end
        end
      end
    endfunction

    task read_pools(int card, output int free[POOL_LEVELS+1]);
      bit [31:0] data;
      free[0] = 0;
      for (int l = 1; l <= POOL_LEVELS; l++) begin
        agents[card].reg_read(REG_POOL_FREE1 + 16'(4 * (l - 1)), data);
        free[l] = int'(data);
      end
    endtask

    // once the replay has ended both epochs are walked, and every pool node is either free or reachable
    task audit(int card, string where, output bf_census c);
      bit [31:0] status;
      int free[POOL_LEVELS+1];
      agents[card].wait_batch_state(STATE_IDLE, 400000, status);
      check(status[2:0] == STATE_IDLE, $sformatf("card %0d %s: batch state %0d, expected idle", card, where, status[2:0]));
      c = census_walk(card, 3, where);
      read_pools(card, free);
      for (int l = 1; l <= POOL_LEVELS; l++)
        check(free[l] == spec_pool_nodes(l) - c.used[l].num(),
              $sformatf("card %0d %s: POOL_FREE%0d reads %0d, %0d of %0d nodes are reachable", card, where, l, free[l],
                        c.used[l].num(), spec_pool_nodes(l)));
    endtask

    // a prepared shadow next to the active tables
    task audit_prepared(int card, string where, output bf_census c);
      int free[POOL_LEVELS+1];
      c = census_walk(card, 3, where);
      read_pools(card, free);
      for (int l = 1; l <= POOL_LEVELS; l++)
        check(free[l] <= spec_pool_nodes(l) - c.used[l].num(),
              $sformatf("card %0d %s: POOL_FREE%0d reads %0d with %0d of %0d nodes reachable", card, where, l, free[l],
                        c.used[l].num(), spec_pool_nodes(l)));
    endtask

    // one batch on every card of the mask, committed, then audited
    task commit_and_audit(int mask, bf_batch b, string where, ref bf_census after[CARDS]);
      commit_round(mask, b, lead_ns, 1'b1);
      for (int c = 0; c < card_count; c++) if (mask[c]) audit(c, where, after[c]);
    endtask

    function void show_tree(string where, bf_tree_shape t);
      string fill;
      if (t == null) return;
      fill = "";
      foreach (t.leaves[i]) fill = {fill, $sformatf(" %0d", t.leaves[i].keys.size())};
      note($sformatf("%s: vrf %0d %s height %0d, nodes %0d/%0d/%0d/%0d/%0d, %0d leaves, keys per leaf%s", where, t.vrf,
                     t.family ? "v6" : "v4", t.height, t.nodes[1], t.nodes[2], t.nodes[3], t.nodes[4], t.nodes[5],
                     t.leaves.size(), fill));
    endfunction


    // the same route below 2001::/16, so the IPv6 tree gets the IPv4 tree's shape
    function prefix_s mirror6(prefix_s p, int vrf);
      return route6(vrf, {16'h2001, p.addr[23:0], 24'b0}, p.len + 8, p.index, p.ecmp);
    endfunction

    function void add_both(bf_batch b, prefix_s p, int vrf6);
      add_route(b, p);
      if (IPV6_EN) add_route(b, mirror6(p, vrf6));
    endfunction

    function void delete_both(bf_batch b, prefix_s p, int vrf6);
      delete_route(b, p);
      if (IPV6_EN) delete_route(b, mirror6(p, vrf6));
    endfunction

    function void compare_trees(bf_shape_events events, bf_census earlier, bf_census later, int card, int vrfs[2]);
      for (int f = 0; f < (IPV6_EN ? 2 : 1); f++)
        events.compare(earlier.tree(agents[card].model.active, vrfs[f], f[0]),
                       later.tree(agents[card].model.active, vrfs[f], f[0]));
    endfunction

    // tests
    task test_leaf_join();
      int mask;
      int families;
      bf_census after[CARDS];
      bf_census earlier;
      bf_batch b;
      prefix_s outer[2];
      prefix_s routes[2][$];
      int vrf[2];
      int joined;
      mask = 1;
      min_results = 20000;
      families = IPV6_EN ? 2 : 1;
      vrf = '{3, 5};
      bring_up(1);

      // a /16 and a /24 in every other /24 below it
      b = new_batch();
      outer[0] = route4(vrf[0], 32'h0A00_0000, 16, 1);
      outer[1] = route6(vrf[1], 64'h2001_0DB8_0000_0000, 32, 1);
      for (int f = 0; f < families; f++) begin
        add_route(b, outer[f]);
        for (int k = 0; k < 60; k++) begin
          prefix_s p;
          if (f == 0) p = route4(vrf[0], 32'h0A00_0000 | ((2 * k + 1) << 8), 24, 2 + k % 5);
          else p = route6(vrf[1], 64'h2001_0DB8_0000_0000 | (64'(2 * k + 1) << 16), 48, 2 + k % 5);
          add_route(b, p);
          routes[f].push_back(p);
        end
      end
      commit_and_audit(mask, b, "after the load", after);
      earlier = after[0];
      for (int f = 0; f < families; f++) show_tree("loaded", earlier.tree(1'b0, vrf[f], f[0]));

      // deletes whose endpoints sit on leaf boundaries
      b = new_batch();
      for (int f = 0; f < families; f++) begin
        bf_tree_shape t;
        int chosen;
        int upper;
        t = earlier.tree(agents[0].model.active, vrf[f], f[0]);
        check(t != null && t.leaves.size() >= 4, $sformatf("vrf %0d: the loaded tree has %0d leaves, at least 4 wanted", vrf[f],
                                                           t == null ? 0 : t.leaves.size()));
        if (f == 1) check(t != null && t.height >= 2, $sformatf("vrf %0d: the loaded v6 tree has height %0d, 2 wanted",
                                                                 vrf[f], t == null ? 0 : t.height));
        if (t == null) continue;
        chosen = 0;
        upper = 0;
        for (int i = 0; i < routes[f].size(); i++) begin
          bit at_leaf;
          bit at_parent;
          at_leaf = t.leaf_boundary(prefix_low(routes[f][i])) || t.leaf_boundary(prefix_high(routes[f][i]));
          at_parent = t.parent_boundary(prefix_low(routes[f][i])) || t.parent_boundary(prefix_high(routes[f][i]));
          if (at_leaf && (chosen < 4 || (at_parent && upper == 0))) begin
            delete_route(b, routes[f][i]);
            coverage().sample_corner(CORNER_DELETE_ACROSS_LEAF_BOUNDARY);
            chosen++;
            if (at_parent) upper++;
          end
        end
        check(chosen >= 2, $sformatf("vrf %0d: %0d routes end on a leaf boundary, 2 wanted", vrf[f], chosen));
        if (t.height >= 2)
          check(upper >= 1, $sformatf("vrf %0d: no route ends between leaves of different parents", vrf[f]));
        note($sformatf("vrf %0d: %0d deletes on leaf boundaries, %0d of them between parents", vrf[f], chosen, upper));
      end
      b.fill_covers(agents[0].model.shadow());
      commit_and_audit(mask, b, "after the boundary deletes", after);
      earlier = after[0];

      // empty two neighbouring leaves so they join a neighbour
      b = new_batch();
      for (int f = 0; f < families; f++) begin
        bf_tree_shape t;
        prefix_s live[$];
        int first;
        t = earlier.tree(agents[0].model.active, vrf[f], f[0]);
        if (t == null) continue;
        first = t.leaves.size() / 2 - 1;
        live_routes(0, vrf[f], f[0], live);
        foreach (live[i]) begin
          int at;
          if (live[i].len == outer[f].len) continue;
          at = t.leaf_at(prefix_low(live[i]));
          if (at == first || at == first + 1) delete_route(b, live[i]);
        end
      end
      b.fill_covers(agents[0].model.shadow());
      commit_and_audit(mask, b, "after emptying two leaves", after);
      joined = 0;
      for (int f = 0; f < families; f++) begin
        bf_tree_shape t0;
        bf_tree_shape t1;
        t0 = earlier.tree(agents[0].model.active, vrf[f], f[0]);
        t1 = after[0].tree(agents[0].model.active, vrf[f], f[0]);
        show_tree("emptied", t1);
        if (t0 != null && t1 != null && t1.leaves.size() < t0.leaves.size()) joined++;
      end
      check(joined == families, $sformatf("leaves joined in %0d of %0d trees", joined, families));

      // the rest, the /16 last with no cover
      b = new_batch();
      for (int f = 0; f < families; f++) begin
        prefix_s live[$];
        live_routes(0, vrf[f], f[0], live);
        foreach (live[i]) if (live[i].len != outer[f].len) delete_route(b, live[i]);
        delete_route(b, outer[f]);
      end
      b.fill_covers(agents[0].model.shadow());
      commit_and_audit(mask, b, "after deleting every route", after);
      traffic_off(mask);
    endtask


    // a random prefix of 10.0.0.0/8, /12 to /24
    function prefix_s nested_route(int vrf);
      return route4(vrf, {8'd10, 24'($urandom)}, $urandom_range(24, 12), $urandom_range(stim.nh_entries - 1));
    endfunction

    // live routes of the IPv4 tree other than the outer /8, in address order
    function void inner_routes(int vrf, ref prefix_s routes[$]);
      prefix_s live[$];
      live_routes(0, vrf, 1'b0, live);
      routes.delete();
      foreach (live[i]) if (live[i].len > 8) routes.push_back(live[i]);
      routes.sort() with (prefix_low(item));
    endfunction

    // One card runs every step, failing the malformed round itself. With +abort_only two cards take the load and the
    // malformed round alone, so the supervisor must abort a batch it has prepared when card 1 fails it.
    task test_nested_routes();
      int mask;
      int view;
      bit abort_only;
      int vrfs[2];
      bf_census after[CARDS];
      bf_census earlier;
      bf_batch b;
      bf_shape_events events;
      prefix_s outer;
      prefix_s inner[$];
      int round;
      abort_only = $test$plusargs("abort_only");
      view = abort_only ? 1 : 0;
      mask = (2 << view) - 1;
      min_results = 30000;
      vrfs = '{2, 6};
      events = new();
      bring_up(view + 1);

      // the /8 and a /16 every four /16s below it
      b = new_batch();
      outer = route4(vrfs[0], 32'h0A00_0000, 8, 1);
      add_both(b, outer, vrfs[1]);
      for (int k = 0; k < 64; k++) add_both(b, route4(vrfs[0], 32'h0A00_0000 | (k << 18), 16, 2 + k % 6), vrfs[1]);
      commit_and_audit(mask, b, "after the load", after);
      for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) show_tree("loaded", after[view].tree(1'b0, vrfs[f], f[0]));
      check(after[view].leaf_count(1'b0, vrfs[0], 1'b0) >= 4, "the IPv4 tree has fewer than four leaves");

      if (!abort_only) begin
        // a /16 deleted under the /8, and two nested routes over a quarter of it
        earlier = after[view];
        b = new_batch();
        delete_both(b, route4(vrfs[0], 32'h0A64_0000, 16, 0), vrfs[1]);
        add_both(b, route4(vrfs[0], 32'h0A40_0000, 10, 7), vrfs[1]);
        add_both(b, route4(vrfs[0], 32'h0A60_0000, 11, 8), vrfs[1]);
        b.fill_covers(agents[0].model.shadow());
        commit_and_audit(mask, b, "after the nested delete", after);
        compare_trees(events, earlier, after[view], view, vrfs);

        // splits below the deleted /16
        earlier = after[view];
        b = new_batch();
        for (int k = 0; k < 40; k++) add_both(b, route4(vrfs[0], 32'h0A64_0000 | (k << 9), 24, 9 + k % 4), vrfs[1]);
        commit_and_audit(mask, b, "after the splits", after);
        compare_trees(events, earlier, after[view], view, vrfs);
        check(events.splits > 0, "no leaf split under the /8");

        // empty a run of leaves, then random nested changes until joins and rebalances are seen
        round = 0;
        do begin
          int first;
          int span;
          earlier = after[view];
          b = new_batch();
          inner_routes(vrfs[0], inner);
          span = inner.size() / 4;
          first = $urandom_range(inner.size() - span);
          for (int i = first; i < first + span; i++) if ($urandom_range(9) < 8) delete_both(b, inner[i], vrfs[1]);
          for (int i = 0; i < 10; i++) add_both(b, nested_route(vrfs[0]), vrfs[1]);
          b.fill_covers(agents[0].model.shadow());
          commit_and_audit(mask, b, $sformatf("after nested round %0d", round), after);
          compare_trees(events, earlier, after[view], view, vrfs);
          round++;
        end while ((events.joins == 0 || events.moves == 0) && round < 12);
        note($sformatf("under the /8: %0d splits, %0d joins, %0d boundary moves in %0d rounds", events.splits, events.joins,
                       events.moves, round));
        check(events.joins > 0, "no leaf join under the /8");
        check(events.moves > 0, "no rebalance under the /8");
      end

      // the same kind of round, aborted because the last card finds an unknown record kind in it
      begin
        bf_batch batches[CARDS];
        bf_batch bad;
        bf_record r;
        bit committed;
        int failed_mask;
        int first;
        earlier = after[view];
        batches[0] = new_batch();
        inner_routes(vrfs[0], inner);
        first = $urandom_range(inner.size() - inner.size() / 4);
        for (int i = first; i < first + inner.size() / 4; i++) delete_both(batches[0], inner[i], vrfs[1]);
        for (int i = 0; i < 20; i++) add_both(batches[0], nested_route(vrfs[0]), vrfs[1]);
        batches[0].fill_covers(agents[0].model.shadow());
        bad = new(batches[0].number);
        bad.records = batches[0].records;
        r = new(REC_BATCH_END);
        r.raw_kind = 10;
        r.raw_words = 2;
        bad.records.insert(bad.records.size() / 2, r);
        batches[view] = bad;
        try_batch(mask, batches, "after an aborted round", committed, failed_mask, REASON_MALFORMED);
        check(!committed && failed_mask == (1 << view),
              $sformatf("the round with an unknown record failed on cards %b", failed_mask));
        after[view] = census_walk(view, 3, "after an aborted round");
      end

      if (!abort_only) begin
        // the /8 goes, its copies with it
        b = new_batch();
        delete_both(b, outer, vrfs[1]);
        b.fill_covers(agents[0].model.shadow());
        commit_and_audit(mask, b, "after deleting the /8", after);

        // back with another next hop, then the routes below it go in two batches
        b = new_batch();
        outer.index = 3;
        add_both(b, outer, vrfs[1]);
        commit_and_audit(mask, b, "after the /8 returns", after);
        for (int half = 0; half < 2; half++) begin
          b = new_batch();
          inner_routes(vrfs[0], inner);
          foreach (inner[i]) if (half == 1 || i % 2 == 0) delete_both(b, inner[i], vrfs[1]);
          if (half == 1) delete_both(b, outer, vrfs[1]);
          b.fill_covers(agents[0].model.shadow());
          commit_and_audit(mask, b, $sformatf("after deletes %0d", half), after);
        end
      end
      traffic_off(mask);
    endtask

    task test_equal_neighbours();
      int mask;
      int vrfs[2];
      bf_census after[CARDS];
      bf_batch b;
      prefix_s left[$];
      prefix_s right[$];
      int at_boundary;
      mask = 1;
      min_results = 20000;
      vrfs = '{1, 4};
      bring_up(1);

      // pairs of neighbouring /24s with one result, under a /16 in 10.1/16 and with no cover in 10.2/16
      b = new_batch();
      add_both(b, route4(vrfs[0], 32'h0A01_0000, 16, 9), vrfs[1]);
      for (int k = 0; k < 60; k++) begin
        bit [31:0] base;
        bit ecmp;
        int index;
        base = (k < 30) ? (32'h0A01_0000 | (k << 10)) : (32'h0A02_0000 | ((k - 30) << 10));
        ecmp = (k % 5 == 0);
        index = ecmp ? k % stim.group_entries : 1 + k % 8;
        left.push_back(route4(vrfs[0], base, 24, index, ecmp));
        right.push_back(route4(vrfs[0], base + 32'h100, 24, index, ecmp));
        add_both(b, left[k], vrfs[1]);
        add_both(b, right[k], vrfs[1]);
      end
      commit_and_audit(mask, b, "after the pairs", after);

      // every shared endpoint is kept, some of them on a leaf boundary
      at_boundary = 0;
      for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
        bf_tree_shape t;
        t = after[0].tree(1'b0, vrfs[f], f[0]);
        show_tree("pairs", t);
        if (t == null) continue;
        foreach (right[k]) begin
          prefix_s p;
          p = f ? mirror6(right[k], vrfs[1]) : right[k];
          check(t.stored(prefix_low(p)), $sformatf("endpoint between %s and its left neighbour is not stored", prefix_text(p)));
          if (t.leaf_boundary(prefix_low(p)) || t.leaf_boundary(prefix_high(p)) || t.leaf_boundary(prefix_low(left[k])))
            at_boundary++;
        end
      end
      check(at_boundary > 0, "no pair meets a leaf boundary");
      note($sformatf("%0d pairs meet a leaf boundary", at_boundary));

      // one of each pair goes, right or left
      b = new_batch();
      foreach (right[k]) begin
        if (k % 3 == 0) delete_both(b, right[k], vrfs[1]);
        if (k % 3 == 1) delete_both(b, left[k], vrfs[1]);
      end
      b.fill_covers(agents[0].model.shadow());
      commit_and_audit(mask, b, "after one of each pair", after);

      // pairs formed again the other way, then the rest
      b = new_batch();
      foreach (right[k]) begin
        if (k % 3 == 0) begin
          add_both(b, right[k], vrfs[1]);
          delete_both(b, left[k], vrfs[1]);
        end
        if (k % 3 == 2) delete_both(b, right[k], vrfs[1]);
      end
      b.fill_covers(agents[0].model.shadow());
      commit_and_audit(mask, b, "after the pairs change sides", after);
      b = new_batch();
      foreach (right[k]) begin
        delete_both(b, right[k], vrfs[1]);
        delete_both(b, left[k], vrfs[1]);
      end
      delete_both(b, route4(vrfs[0], 32'h0A01_0000, 16, 9), vrfs[1]);
      b.fill_covers(agents[0].model.shadow());
      commit_and_audit(mask, b, "after deleting every pair", after);
      traffic_off(mask);
    endtask

    // route records in the order the interface applies them, chunks of 64 sorted by VRF, family and first address
    function void applied_order(bf_batch b, ref prefix_s order[$]);
      prefix_s chunk[$];
      order.delete();
      foreach (b.records[i]) begin
        bit route;
        route = b.records[i].kind == REC_ROUTE_ADD || b.records[i].kind == REC_ROUTE_DEL;
        if (route) chunk.push_back(b.records[i].prefix());
        if (!route || chunk.size() == 64 || i == b.records.size() - 1) begin
          chunk.sort() with ({item.vrf & VRF_MASK, item.family, prefix_low(item)});
          foreach (chunk[k]) order.push_back(chunk[k]);
          chunk.delete();
        end
      end
    endfunction

    // a route or two in every leaf of the tree
    function void scatter(bf_batch b, bf_tree_shape t, int vrf, bit family);
      foreach (t.leaves[j]) begin
        bf_leaf l;
        l = t.leaves[j];
        for (int n = 0; n < 1 + j % 2; n++) begin
          bit [65:0] key;
          prefix_s p;
          key = l.low + ({$urandom, $urandom, $urandom} % (l.high - l.low));
          if (family) p = route6(vrf, key[63:0], 48 + $urandom_range(16), 1 + $urandom_range(stim.nh_entries - 2));
          else begin
            if (key > 66'hFFFF_FFFF) key = 66'hFFFF_FFFF;
            p = route4(vrf, key[31:0], 24 + $urandom_range(8), 1 + $urandom_range(stim.nh_entries - 2));
          end
          add_route(b, p);
        end
      end
    endfunction

    // neighbours in the applied order of one tree that land in different leaves, and under different parents
    function void neighbours(bf_batch b, bf_tree_shape t, ref int far, ref int other_parent);
      prefix_s order[$];
      int last_leaf;
      applied_order(b, order);
      last_leaf = -1;
      foreach (order[i]) begin
        int j;
        if ((order[i].vrf & VRF_MASK) != t.vrf || order[i].family != t.family) continue;
        j = t.leaf_at(prefix_low(order[i]));
        if (j < 0) continue;
        if (last_leaf >= 0 && j != last_leaf) far++;
        if (last_leaf >= 0 && t.leaves[j].parent != t.leaves[last_leaf].parent) other_parent++;
        last_leaf = j;
      end
    endfunction

    task test_adjacent_batch();
      int mask;
      int vrfs[2];
      bf_census after[CARDS];
      bf_census shadow_walk;
      bf_batch b;
      mask = 1;
      min_results = 20000;
      vrfs = '{0, 7};
      bring_up(1);

      // a /16 in every other /16 of 10/8, deep enough for height 2
      b = new_batch();
      for (int k = 0; k < 100; k++) add_both(b, route4(vrfs[0], 32'h0A00_0000 | (k << 17), 16, 1 + k % 12), vrfs[1]);
      commit_and_audit(mask, b, "after the load", after);

      for (int round = 0; round < 3; round++) begin
        int far;
        int other_parent;
        int leaves;
        far = 0;
        other_parent = 0;
        leaves = 0;
        b = new_batch();
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          bf_tree_shape t;
          t = after[0].tree(agents[0].model.active, vrfs[f], f[0]);
          show_tree($sformatf("round %0d", round), t);
          check(t != null && t.height >= 2, $sformatf("vrf %0d: tree of height %0d, 2 wanted", vrfs[f], t == null ? 0 : t.height));
          if (t == null) continue;
          scatter(b, t, vrfs[f], f[0]);
          leaves += t.leaves.size();
          // deletes and changes of loaded routes, alternating ends of the tree
          if (round > 0) begin
            prefix_s live[$];
            live_routes(0, vrfs[f], f[0], live);
            live.sort() with (prefix_low(item));
            for (int i = 0; i < 10 && live.size() > 2; i++) begin
              prefix_s p;
              p = (i % 2 == 0) ? live.pop_front() : live.pop_back();
              if (i % 4 < 2) delete_route(b, p);
              else begin
                p.index = NH_W'(1 + (p.index + 1) % (stim.nh_entries - 1));
                add_route(b, p);
              end
            end
          end
        end
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          bf_tree_shape t;
          t = after[0].tree(agents[0].model.active, vrfs[f], f[0]);
          if (t != null) neighbours(b, t, far, other_parent);
        end
        note($sformatf("round %0d: %0d applied neighbours in different leaves, %0d under different parents", round, far,
                       other_parent));
        check(far >= leaves - 2 * (IPV6_EN ? 2 : 1),
              $sformatf("round %0d: %0d applied neighbours in different leaves of %0d", round, far, leaves));
        check(other_parent > 0, $sformatf("round %0d: no applied neighbours under different parents", round));
        b.fill_covers(agents[0].model.shadow());
        deliver_batch(mask, b, STATE_PREPARED);
        audit_prepared(0, $sformatf("round %0d prepared", round), shadow_walk);
        begin
          bit [31:0] outcome[CARDS];
          coordinate(mask, b.number, lead_ns, 400000, 600000, outcome);
          check(outcome[0][IRQ_COMMIT], $sformatf("card 0: round %0d not committed", round));
          settle(mask, 400000);
          check_epochs(mask);
          clear_irqs(mask);
        end
        audit(0, $sformatf("after round %0d", round), after[0]);
      end
      traffic_off(mask);
    endtask


    // routes in address order, two endpoints each
    function prefix_s ascending_route(int vrf, bit family, int k);
      if (family) return route6(vrf, 64'h2001_0DB8_0000_0000 + (64'(2 * k + 1) << 16), 48, 1 + k % 12);
      return route4(vrf, 32'h0A00_0000 + ((2 * k + 1) << 8), 24, 1 + k % 12);
    endfunction

    // lowest free count of every level on one card while polling runs
    bit polling;
    int poll_min[POOL_LEVELS+1];

    // a batch to each card of the mask, committed when every card prepares and aborted when one fails
    task try_batch(int mask, bf_batch batches[CARDS], string where, output bit committed, output int failed_mask,
                   input int reason = REASON_POOL);
      int free_before[CARDS][POOL_LEVELS+1];
      bit [31:0] status[CARDS];
      bit [31:0] outcome[CARDS];
      bit [BATCH_W-1:0] number;
      for (int c = 0; c < card_count; c++) if (mask[c]) begin
        read_pools(c, free_before[c]);
        number = batches[c].number;
      end
      fork
        begin
          for (int c = 0; c < card_count; c++) begin
            if (mask[c]) begin
              fork
                automatic int card = c;
                agents[card].send_batch(batches[card]);
              join_none
            end
          end
          wait fork;
        end
      join
      failed_mask = 0;
      for (int c = 0; c < card_count; c++) begin
        if (!mask[c]) continue;
        agents[c].wait_batch_state(STATE_PREPARED, 200000, status[c]);
        check(status[c][31:16] == number, $sformatf("card %0d %s: status names batch %0d, expected %0d", c, where,
                                                    status[c][31:16], number));

        // a card that neither prepares nor fails leaves nothing further to test
        if (status[c][2:0] != STATE_PREPARED && status[c][2:0] != STATE_FAILED) begin
          check(1'b0, $sformatf("card %0d %s: batch %0d still in state %0d (reason %0d) after 200,000 cycles", c, where,
                                number, status[c][2:0], status[c][7:4]));
          finish();
        end
        if (status[c][2:0] == STATE_FAILED) begin
          failed_mask |= 1 << c;
          check(status[c][7:4] == reason, $sformatf("card %0d %s: failure reason %0d, expected %0d", c, where,
                                                    status[c][7:4], reason));
          agents[c].reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_FAILED), 32'(1 << IRQ_FAILED), "IRQ_STATUS batch failed");
        end else begin
          check(status[c][2:0] == STATE_PREPARED, $sformatf("card %0d %s: batch state %0d", c, where, status[c][2:0]));
        end
      end
      coordinate(mask, number, lead_ns, 400000, 600000, outcome);
      committed = (failed_mask == 0);
      for (int c = 0; c < card_count; c++) begin
        if (!mask[c]) continue;
        if (committed) check(outcome[c][IRQ_COMMIT], $sformatf("card %0d %s: outcome %h, expected commit", c, where, outcome[c]));
        else check(outcome[c][IRQ_ABORT] && !outcome[c][IRQ_COMMIT],
                   $sformatf("card %0d %s: outcome %h, expected abort", c, where, outcome[c]));
      end
      // the supervisor's own vote and ABORT take the internal path, so its NACK is read from COORD_VOTES
      for (int c = 0; c < card_count; c++) begin
        if (!failed_mask[c]) continue;
        if (COORD_EN && c == SUPERVISOR) agents[c].reg_expect(REG_COORD_VOTES, 32'h1_0000, 32'h1_0000, "COORD_VOTES own NACK");
        else check(fabric.votes_nack[c] > 0, $sformatf("card %0d %s: no NACK vote seen", c, where));
      end
      if (COORD_EN && mask[SUPERVISOR] && !committed) agents[SUPERVISOR].abort_delivered(number);
      settle(mask, 400000);
      check_epochs(mask);
      clear_irqs(mask);
      for (int c = 0; c < card_count; c++) begin
        bf_census census;
        int free[POOL_LEVELS+1];
        if (!mask[c]) continue;
        audit(c, where, census);
        if (committed) continue;
        read_pools(c, free);
        for (int l = 1; l <= POOL_LEVELS; l++)
          check(free[l] == free_before[c][l], $sformatf("card %0d %s: POOL_FREE%0d %0d after the abort, %0d before", c,
                                                        where, l, free[l], free_before[c][l]));
      end
    endtask

    // distinct endpoints of the live prefixes of one tree
    function int live_endpoints(int card, int vrf, bit family);
      bit seen[bit [65:0]];
      prefix_s live[$];
      live_routes(card, vrf, family, live);
      foreach (live[i]) begin
        seen[prefix_low(live[i])] = 1'b1;
        seen[prefix_high(live[i])] = 1'b1;
      end
      return seen.num();
    endfunction

    // leaves of a tree whose nodes below the root are at least half full
    function int leaf_bound(int endpoints, bit family);
      if (endpoints <= spec_keys(family)) return 0;
      return (endpoints + 1) / (half_keys(family) + 1) + 1;
    endfunction

    function int height_bound(int leaves, bit family);
      int h;
      int reach;
      if (leaves == 0) return 0;
      if (leaves <= spec_keys(family) + 1) return 1;
      h = 2;
      reach = 2 * (half_keys(family) + 1);
      while (reach < leaves) begin
        reach *= half_keys(family) + 1;
        h++;
      end
      return h;
    endfunction

    // new random prefixes and deletes of live ones, in equal numbers, against the shadow state
    function bf_batch steady_batch(int card, int vrfs[$], int changes, int moves);
      bf_batch b;
      bf_tables state;
      prefix_s old_routes[$];
      prefix_s added[$];
      b = new_batch();
      state = agents[card].model.shadow().copy();
      old_routes = state.prefixes;
      old_routes.shuffle();
      for (int i = 0; i < changes; i++) begin
        prefix_s p;
        bit family;
        int vrf_pick;
        family = IPV6_EN ? 1'(i % 2) : 1'b0;
        do begin
          vrf_pick = $urandom_range(vrfs.size() - 1);
          p = stim.random_prefix(VRF_W'(vrfs[vrf_pick]), family, stim.group_entries);
        end while (state.find(p.vrf, p.family, p.addr, p.len) >= 0);
        state.add(p);
        added.push_back(p);
      end

      // adds and deletes interleaved, then next-hop changes of routes that stay
      for (int i = 0; i < changes && old_routes.size() > 0; i++) begin
        if ($urandom_range(1) == 0 && added.size() > 0) add_route(b, added.pop_front());
        delete_route(b, old_routes.pop_front());
      end
      while (added.size() > 0) add_route(b, added.pop_front());
      for (int i = 0; i < moves && old_routes.size() > 0; i++) begin
        prefix_s p;
        p = old_routes.pop_front();
        p.index = NH_W'(1 + (p.index + 1) % (stim.nh_entries - 1));
        p.ecmp = 1'b0;
        add_route(b, p);
      end
      b.fill_covers(agents[card].model.shadow());
      return b;
    endfunction

    task test_steady_churn();
      int mask;
      int vrfs[$];
      int batches;
      int routes_per_tree;
      int peak_height;
      int peak_use[POOL_LEVELS+1];
      int first_use[POOL_LEVELS+1];
      bf_census after[CARDS];
      int cards;
      cards = 1;
      mask = (1 << cards) - 1;
      vrfs = '{0, 2, 5, 7};
      if (!$value$plusargs("batches=%d", batches)) batches = 40;
      routes_per_tree = 60;
      min_results = 100000;
      bring_up(cards);

      // load to the steady count
      for (int round = 0; round < 2; round++) begin
        bf_batch b;
        b = new_batch();
        foreach (vrfs[i])
          for (int f = 0; f < (IPV6_EN ? 2 : 1); f++)
            for (int n = 0; n < routes_per_tree / 2; n++) begin
              prefix_s p;
              do p = stim.random_prefix(VRF_W'(vrfs[i]), f[0], stim.group_entries);
              while (agents[0].model.shadow().find(p.vrf, p.family, p.addr, p.len) >= 0);
              add_route(b, p);
            end
        commit_and_audit(mask, b, $sformatf("after load %0d", round), after);
      end

      peak_height = 0;
      for (int l = 0; l <= POOL_LEVELS; l++) peak_use[l] = 0;
      for (int n = 0; n < batches; n++) begin
        bf_batch b;
        int count;
        b = steady_batch(0, vrfs, 24, 8);
        count = agents[0].model.shadow().prefixes.size();
        commit_and_audit(mask, b, $sformatf("after steady batch %0d", n), after);
        check(agents[0].model.shadow().prefixes.size() == count, "the route count moved");

        // heights and pool use against the half-fill bound of the live endpoints
        for (int c = 0; c < cards; c++) begin
          int leaf_limit;
          int node_limit;
          leaf_limit = 0;
          node_limit = 0;
          foreach (vrfs[i])
            for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
              bf_tree_shape t;
              int endpoints;
              int leaves;
              int nodes;
              t = after[c].tree(agents[c].model.active, vrfs[i], f[0]);
              if (t == null) continue;
              endpoints = live_endpoints(c, vrfs[i], f[0]);
              leaves = leaf_bound(endpoints, f[0]);
              leaf_limit += leaves;
              node_limit += leaves + (leaves + half_keys(f[0])) / (half_keys(f[0]) + 1) + t.height;
              check(t.height <= height_bound(leaves, f[0]),
                    $sformatf("card %0d batch %0d: vrf %0d %s height %0d for %0d endpoints, bound %0d", c, n, vrfs[i],
                              f ? "v6" : "v4", t.height, endpoints, height_bound(leaves, f[0])));
              check(t.leaves.size() <= leaves,
                    $sformatf("card %0d batch %0d: vrf %0d %s has %0d leaves for %0d endpoints, bound %0d", c, n, vrfs[i],
                              f ? "v6" : "v4", t.leaves.size(), endpoints, leaves));
              check(t.thin == 0, $sformatf("card %0d batch %0d: vrf %0d %s has %0d nodes below half full", c, n, vrfs[i],
                                           f ? "v6" : "v4", t.thin));
              if (t.height > peak_height) peak_height = t.height;
            end
          begin
            int used;
            used = 0;
            for (int l = 1; l <= POOL_LEVELS; l++) used += after[c].used[l].num();
            check(after[c].used[POOL_LEVELS].num() <= leaf_limit && used <= node_limit,
                  $sformatf("card %0d batch %0d: %0d leaves and %0d pool nodes in use, bounds %0d and %0d", c, n,
                            after[c].used[POOL_LEVELS].num(), used, leaf_limit, node_limit));
          end
        end
        for (int l = 1; l <= POOL_LEVELS; l++) begin
          if (n == 0) first_use[l] = after[0].used[l].num();
          if (after[0].used[l].num() > peak_use[l]) peak_use[l] = after[0].used[l].num();
        end
      end
      note($sformatf("%0d steady batches, %0d routes: pool use first %0d/%0d/%0d/%0d/%0d, peak %0d/%0d/%0d/%0d/%0d, height up to %0d",
                     batches, agents[0].model.shadow().prefixes.size(), first_use[1], first_use[2], first_use[3],
                     first_use[4], first_use[5], peak_use[1], peak_use[2], peak_use[3], peak_use[4], peak_use[5],
                     peak_height));
      foreach (vrfs[i])
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) show_tree("steady", after[0].tree(agents[0].model.active, vrfs[i], f[0]));
      traffic_off(mask);
    endtask


    // every delete is paired with a new route in the same tree, so each tree keeps its route count
    function bf_batch balanced_batch(int card, int changes);
      bf_batch b;
      bf_tables state;
      prefix_s old_routes[$];
      b = new_batch();
      state = agents[card].model.shadow().copy();
      old_routes = state.prefixes;
      old_routes.shuffle();
      for (int i = 0; i < changes && old_routes.size() > 0; i++) begin
        prefix_s gone;
        prefix_s p;
        gone = old_routes.pop_front();
        do p = stim.random_prefix(gone.vrf, gone.family, stim.group_entries);
        while (state.find(p.vrf, p.family, p.addr, p.len) >= 0);
        state.add(p);
        delete_route(b, gone);
        add_route(b, p);
      end
      b.fill_covers(agents[card].model.shadow());
      return b;
    endfunction

    task test_long_churn();
      int batches;
      int changes;
      int count;
      int peak_height;
      int first_use[POOL_LEVELS+1];
      int peak_use[POOL_LEVELS+1];
      int last_use[POOL_LEVELS+1];
      bf_census after[CARDS];
      if (!$value$plusargs("batches=%d", batches)) batches = 60;
      if (!$value$plusargs("changes=%d", changes)) changes = 24;
      min_results = 100000;
      bring_up(1);

      // every VRF and family loaded to the steady count
      for (int round = 0; round < 3; round++)
        commit_and_audit(1, random_adds(0, all_vrfs, 320), $sformatf("after load %0d", round), after);
      count = agents[0].model.shadow().prefixes.size();

      peak_height = 0;
      for (int l = 0; l <= POOL_LEVELS; l++) peak_use[l] = 0;
      for (int n = 0; n < batches; n++) begin
        int free[POOL_LEVELS+1];
        int used;
        int leaf_limit;
        int node_limit;
        commit_and_audit(1, balanced_batch(0, changes), $sformatf("after long batch %0d", n), after);
        check(agents[0].model.shadow().prefixes.size() == count, $sformatf("batch %0d: the route count moved", n));

        // heights and shapes from the walk
        leaf_limit = 0;
        node_limit = 0;
        foreach (all_vrfs[i])
          for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
            bf_tree_shape t;
            int endpoints;
            int leaves;
            t = after[0].tree(agents[0].model.active, all_vrfs[i], f[0]);
            if (t == null) continue;
            endpoints = live_endpoints(0, all_vrfs[i], f[0]);
            leaves = leaf_bound(endpoints, f[0]);
            leaf_limit += leaves;
            node_limit += leaves + (leaves + half_keys(f[0])) / (half_keys(f[0]) + 1) + t.height;
            check(t.height <= height_bound(leaves, f[0]),
                  $sformatf("batch %0d: vrf %0d %s height %0d for %0d endpoints, bound %0d", n, all_vrfs[i],
                            f ? "v6" : "v4", t.height, endpoints, height_bound(leaves, f[0])));
            check(t.thin == 0, $sformatf("batch %0d: vrf %0d %s has %0d nodes below half full", n, all_vrfs[i],
                                         f ? "v6" : "v4", t.thin));
            if (t.height > peak_height) peak_height = t.height;
          end

        // pool use from the free counts
        read_pools(0, free);
        used = 0;
        for (int l = 1; l <= POOL_LEVELS; l++) begin
          last_use[l] = spec_pool_nodes(l) - free[l];
          used += last_use[l];
          if (n == 0) first_use[l] = last_use[l];
          if (last_use[l] > peak_use[l]) peak_use[l] = last_use[l];
        end
        check(last_use[POOL_LEVELS] <= leaf_limit && used <= node_limit,
              $sformatf("batch %0d: POOL_FREE shows %0d leaves and %0d pool nodes in use, bounds %0d and %0d", n,
                        last_use[POOL_LEVELS], used, leaf_limit, node_limit));
      end
      $display("MEASURE long_churn %0d batches of %0d adds and %0d deletes, %0d routes in %0d trees: pool use first %0d/%0d/%0d/%0d/%0d, peak %0d/%0d/%0d/%0d/%0d, last %0d/%0d/%0d/%0d/%0d, height up to %0d",
               batches, changes, changes, count, all_vrfs.size() * (IPV6_EN ? 2 : 1), first_use[1], first_use[2],
               first_use[3], first_use[4], first_use[5], peak_use[1], peak_use[2], peak_use[3], peak_use[4], peak_use[5],
               last_use[1], last_use[2], last_use[3], last_use[4], last_use[5], peak_height);
      foreach (all_vrfs[i])
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) show_tree("long", after[0].tree(agents[0].model.active, all_vrfs[i], f[0]));
      traffic_off(1);
    endtask

    // new random prefixes of the given trees, none already in the shadow state
    function bf_batch random_adds(int card, int vrfs[$], int count);
      bf_batch b;
      bf_tables state;
      b = new_batch();
      state = agents[card].model.shadow().copy();
      for (int i = 0; i < count; i++) begin
        prefix_s p;
        bit family;
        family = IPV6_EN ? 1'(i % 2) : 1'b0;
        do p = stim.random_prefix(VRF_W'(vrfs[i / (IPV6_EN ? 2 : 1) % vrfs.size()]), family, stim.group_entries);
        while (state.find(p.vrf, p.family, p.addr, p.len) >= 0);
        state.add(p);
        add_route(b, p);
      end
      return b;
    endfunction

    // cycles from the first record written to the prepared interrupt
    longint prepared_edge;

    task watch_prepared(int card);
      bf_card_agent a;
      a = agents[card];
      prepared_edge = -1;
      while (prepared_edge < 0) begin
        @(posedge clock_if.clk);
        if (a.vif.irq) prepared_edge = a.now;
      end
    endtask

    task test_update_rate_loaded();
      bf_card_agent a;
      int vrfs[$];
      int preload;
      bf_census after[CARDS];
      bf_batch b;
      bit [31:0] words[$];
      bit [31:0] status;
      bit [31:0] batch_cycles;
      longint first_edge;
      longint accepts_before;
      longint window;
      a = agents[0];
      vrfs = '{0, 3, 4, 6};
      if (!$value$plusargs("preload=%d", preload)) preload = 40;
      min_results = 100000;
      full_load = 1'b1;
      bring_up(1);

      // preload in batches until every tree has three levels of nodes
      for (int round = 0; round < 12; round++) begin
        bf_tables state;
        int shallow;
        b = new_batch();
        state = a.model.shadow().copy();
        shallow = 0;
        foreach (vrfs[i])
          for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
            if (round > 0 && after[0].tree(a.model.active, vrfs[i], f[0]).height >= 2) continue;
            shallow++;
            for (int n = 0; n < preload; n++) begin
              prefix_s p;
              do p = stim.random_prefix(VRF_W'(vrfs[i]), f[0], stim.group_entries);
              while (state.find(p.vrf, p.family, p.addr, p.len) >= 0);
              state.add(p);
              add_route(b, p);
            end
          end
        if (shallow == 0) break;
        commit_and_audit(1, b, $sformatf("after preload %0d", round), after);
      end
      foreach (vrfs[i])
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          bf_tree_shape t;
          t = after[0].tree(a.model.active, vrfs[i], f[0]);
          show_tree("preloaded", t);
          check(t != null && t.height >= 2, $sformatf("vrf %0d %s: preloaded tree of height %0d, 2 wanted", vrfs[i],
                                                      f ? "v6" : "v4", t == null ? 0 : t.height));
        end
      note($sformatf("preloaded %0d routes, pool use %0d/%0d/%0d/%0d/%0d", a.model.shadow().prefixes.size(),
                     after[0].used[1].num(), after[0].used[2].num(), after[0].used[3].num(), after[0].used[4].num(),
                     after[0].used[5].num()));

      // 1,024 new routes under full lookup load, timed by BATCH_CYCLES and by the prepared interrupt
      b = random_adds(0, vrfs, 1024);
      a.reg_write(REG_IRQ_STATUS, 32'hFF);
      a.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_BIT_PREPARED));
      a.open_or_queue(b);
      b.encode(words);
      fork
        watch_prepared(0);
      join_none
      a.write_words(words[0:0]);
      first_edge = a.now;
      accepts_before = a.accepts;
      words.pop_front();
      a.write_words(words);
      while (prepared_edge < 0) @(negedge clock_if.clk);
      window = prepared_edge - first_edge;
      check(a.accepts - accepts_before >= window * 15 / 16 - 16,
            $sformatf("%0d lookups accepted in %0d cycles, not full load", a.accepts - accepts_before, window));
      a.reg_read(REG_BATCH_STATUS, status);
      check(status[2:0] == STATE_PREPARED, $sformatf("batch state %0d (reason %0d), expected prepared", status[2:0], status[7:4]));
      a.reg_read(REG_BATCH_CYCLES, batch_cycles);
      $display("MEASURE update_rate_loaded BATCH_CYCLES %0d, %0d cycles from the first record written, for %0d routes into %0d trees of height 2 or more holding %0d routes (requirement %0d)",
               batch_cycles, window, b.routes(), vrfs.size() * (IPV6_EN ? 2 : 1),
               a.model.tables[a.model.active].prefixes.size(), UPDATE_RATE_LIMIT);
      check(batch_cycles != 0 && batch_cycles <= UPDATE_RATE_LIMIT,
            $sformatf("BATCH_CYCLES %0d, requirement %0d", batch_cycles, UPDATE_RATE_LIMIT));
      check(window <= UPDATE_RATE_LIMIT, $sformatf("%0d cycles from the first record written to prepared, requirement %0d",
                                                   window, UPDATE_RATE_LIMIT));
      a.reg_write(REG_IRQ_ENABLE, 32'h0);
      a.reg_write(REG_IRQ_STATUS, 32'hFF);
      begin
        bit [31:0] outcome[CARDS];
        coordinate(1, b.number, lead_ns, 400000, 600000, outcome);
        check(outcome[0][IRQ_COMMIT], "the timed batch was not committed");
        settle(1, 400000);
        check_epochs(1);
        clear_irqs(1);
      end
      audit(0, "after the timed batch", after[0]);
      foreach (vrfs[i])
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) show_tree("after", after[0].tree(a.model.active, vrfs[i], f[0]));
      traffic_off(1);
    endtask

    // every churn batch ends with the census and the free counts
    virtual task audit_batch(int card);
      bf_census census;
      super.audit_batch(card);
      audit(card, "after a churn batch", census);
      audits++;
    endtask

    // runs
    virtual task run_more();
      case (test_name)
        "leaf_join": test_leaf_join();
        "nested_routes": test_nested_routes();
        "equal_neighbours": test_equal_neighbours();
        "adjacent_batch": test_adjacent_batch();
        "steady_churn": test_steady_churn();
        "long_churn": test_long_churn();
        "update_rate_loaded": test_update_rate_loaded();
        default: super.run_more();
      endcase
    endtask
  endclass

endpackage
