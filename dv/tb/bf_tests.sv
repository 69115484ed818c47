package bf_test_pkg;
  import bf_pkg::*;
  import bf_model_pkg::*;
  import bf_tb_stim_pkg::*;
  import bf_tb_cover_pkg::*;
  import bf_tb_pkg::*;

  localparam int SUPERVISOR = 0;

  // table access by hierarchical reference, given by the top level
  virtual class bf_backdoor;
    pure virtual function void node(int card, int level, int addr, bit write, inout bit [NODE_CODE_W-1:0] code);
    pure virtual function void group(int card, int addr, bit write, inout bit [GROUP_WORD_W-1:0] code);
    pure virtual function void nh(int card, int addr, bit write, inout bit [NH_CODE_W-1:0] code);
    pure virtual function bit is_free(int card, int level, int index);

    // ACL bucket rows of card 0, in builds with the ACL stage
    virtual function void acl_row(int card, int tuple, int way, int bucket, bit write, inout bit [4095:0] code);
    endfunction

    virtual function int acl_row_width();
      return 0;
    endfunction
    pure virtual function void host(int card, bit table_b, int way, int bucket, bit write,
                                    inout bit [HOST_CODE_W-1:0] code);
  endclass

  class bf_tests;
    bf_card_agent agents[$];
    bf_fabric fabric;
    bf_backdoor backdoor;
    virtual bf_card_if clock_if;
    int card_count;
    string test_name;
    int min_checks;
    longint min_results;
    bit feed_stop;

    function new(bf_card_agent cards[$], bf_fabric network, bf_backdoor tables, string name);
      agents = cards;
      fabric = network;
      backdoor = tables;
      card_count = cards.size();
      clock_if = cards[0].vif;
      test_name = name;
      min_checks = 1;
      min_results = 0;
      feed_stop = 1'b0;
    endfunction

    task load_tables(int card, bf_tree_image image, bf_tables t);
      bit [NODE_CODE_W-1:0] code;
      bit [GROUP_WORD_W-1:0] group_code;
      bit [NH_CODE_W-1:0] nh_code;
      for (int addr = 0; addr < ROOT_SLOTS; addr++) begin
        longint key;
        key = bf_tree_image::node_key(0, addr);
        code = image.nodes.exists(key) ? node_encode(image.nodes[key]) : '0;
        backdoor.node(card, 0, addr, 1'b1, code);
      end
      foreach (image.nodes[key]) begin
        if ((key >> 32) != 0) begin
          code = node_encode(image.nodes[key]);
          backdoor.node(card, int'(key >> 32), int'(key & 64'hFFFF_FFFF), 1'b1, code);
        end
      end
      foreach (t.nh[i]) begin
        nh_code = nh_encode(t.nh[i]);
        for (int e = 0; e < 2; e++) backdoor.nh(card, (e << NH_IDX_W) | i, 1'b1, nh_code);
      end
      foreach (t.groups[g]) begin
        group_code = group_encode(t.groups[g].size, t.groups[g].members);
        for (int e = 0; e < 2; e++) backdoor.group(card, (e << GROUP_IDX_W) | g, 1'b1, group_code);
      end
      if (HOST_EN) begin
        bf_host_image host_image;
        bit [HOST_CODE_W-1:0] host_code;
        host_image = new();
        if (!host_image.build(t)) check(1'b0, $sformatf("host image build failed: %s", host_image.error));
        for (int w = 0; w < 2; w++) begin
          for (int b = 0; b < HOST_A_BUCKETS; b++) begin
            host_code = bf_host_image::encode(HOST_CODE_W'(host_image.rows_a[w][b]), HOST_A_ROW_W);
            backdoor.host(card, 1'b0, w, b, 1'b1, host_code);
          end
          for (int b = 0; b < HOST_B_BUCKETS; b++) begin
            host_code = bf_host_image::encode(HOST_CODE_W'(host_image.rows_b[w][b]), HOST_B_ROW_W);
            backdoor.host(card, 1'b1, w, b, 1'b1, host_code);
          end
        end
      end
      agents[card].model.load_both(t);
    endtask

    // reachable nodes must not be free
    // the active roots at once, the shadow roots once the replay after a flip has brought them up to date
    task check_reachable(int card);
      bit [31:0] status;
      walk_reachable(card, 1 << agents[card].model.active);
      agents[card].wait_batch_state(BATCH_IDLE, 100000, status);
      check(status[2:0] == BATCH_IDLE, $sformatf("card %0d: batch state %0d long after a commit", card, status[2:0]));
      walk_reachable(card, 3);
    endtask

    task walk_reachable(int card, int epochs);
      int level_q[$];
      int addr_q[$];
      int height_q[$];
      int visited;
      visited = 0;
      for (int e = 0; e < 2; e++) begin
        if (!epochs[e]) continue;
        for (int v = 0; v < (1 << VRF_IDX_W); v++)
          for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
            level_q.push_back(0);
            addr_q.push_back(bf_tree_image::root_addr(e[0], v, f[0]));
            height_q.push_back(0);
          end
      end
      while (level_q.size() > 0 && visited < 200000) begin
        int level;
        int addr;
        int tree_height;
        int status;
        bit [NODE_CODE_W-1:0] code;
        node_t node;
        level = level_q.pop_front();
        addr = addr_q.pop_front();
        tree_height = height_q.pop_front();
        backdoor.node(card, level, addr, 1'b0, code);
        status = node_decode(code, node);
        visited++;
        check(status < 2, $sformatf("card %0d: uncorrectable node at level %0d address %0d", card, level, addr));
        if (level > 0)
          check(!backdoor.is_free(card, level, addr), $sformatf("card %0d: node %0d of level %0d is reachable and free", card, addr, level));
        if (level == 0) tree_height = node.header.height;
        // a root of height 0 is a leaf whatever its leaf bit, and leaves sit at the last level
        if (level != 0 && level != POOL_LEVELS && node.header.leaf)
          check(1'b0, $sformatf("card %0d: leaf at level %0d address %0d", card, level, addr));
        if (level != POOL_LEVELS && !(level == 0 && tree_height == 0) && status < 2) begin
          int next;
          next = (level == 0) ? (LEVELS - tree_height) : (level + 1);
          if (next > POOL_LEVELS) begin
            check(1'b0, $sformatf("card %0d: internal node at level %0d address %0d", card, level, addr));
            continue;
          end
          for (int i = 0; i <= node.header.count; i++) begin
            level_q.push_back(next);
            addr_q.push_back(int'(node.child[i]));
            height_q.push_back(tree_height);
          end
        end
      end
      check(visited < 200000, $sformatf("card %0d: node walk did not end", card));
    endtask

    // image against the linear model
    task check_image(bf_tree_image image, bf_tables t, bf_stimulus stim, int vrfs[$], int keys);
      foreach (vrfs[i])
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++)
          for (int n = 0; n < keys; n++) begin
            bit [127:0] addr;
            bit [65:0] key;
            route_t walked;
            longint path[$];
            int best;
            addr = stim.random_key(t, VRF_W'(vrfs[i]), f[0]);
            key = address_key(f[0], addr);
            walked = image.walk(1'($urandom_range(1)), vrfs[i], f[0], key, path);
            best = t.match(VRF_W'(vrfs[i]), f[0], key, 1'b1);
            if (best < 0) check(!walked.valid, $sformatf("image: vrf %0d key %h should miss", vrfs[i], key));
            else
              check(walked.valid && walked.length == PLEN_W'(t.prefixes[best].len) && walked.ecmp == t.prefixes[best].ecmp &&
                    walked.index == t.prefixes[best].index,
                    $sformatf("image: vrf %0d key %h walks to len %0d, model %s", vrfs[i], key, walked.length,
                              prefix_text(t.prefixes[best])));
          end
    endtask

    // stimulus tasks
    function bf_tables random_tables(bf_stimulus stim, int vrfs[$], int low, int high);
      bf_tables t;
      t = new();
      for (int i = 0; i < stim.nh_entries; i++) t.nh[i] = $urandom;
      for (int g = 0; g < stim.group_entries; g++) begin
        bf_record r;
        group_s entry;
        r = stim.random_group(g);
        entry.size = 7'(r.size);
        entry.members = r.members;
        t.groups[g] = entry;
      end
      foreach (vrfs[i])
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          int count;
          count = $urandom_range(high, low);
          for (int n = 0; n < count; n++) t.add(stim.random_prefix(VRF_W'(vrfs[i]), f[0], stim.group_entries));
        end
      return t;
    endfunction

    function void tables_vrfs(ref int vrfs[$], ref int request_vrfs[$]);
      vrfs.delete();
      request_vrfs.delete();
      if (REDUCED) for (int v = 0; v < (1 << VRF_IDX_W); v++) vrfs.push_back(v);
      else vrfs = '{0, 1, 2, 77, 4095};
      request_vrfs = vrfs;
      // upper vrf bits are ignored in the reduced build
      if (REDUCED) begin
        request_vrfs.push_back(1 << VRF_IDX_W);
        request_vrfs.push_back((3 << VRF_IDX_W) + 5);
        request_vrfs.push_back(4095);
      end
    endfunction

    task feed(int card, bf_stimulus stim, int count, int vrfs[$]);
      bf_card_agent a;
      a = agents[card];
      for (int i = 0; i < count && !feed_stop; i++) begin
        int epoch;
        while (a.requests.size() >= 16 && !feed_stop) @(negedge clock_if.clk);
        epoch = $urandom_range(1);
        a.requests.push_back(stim.random_request(a.model.tables[epoch], vrfs, 1'b1));
      end
    endtask

    task vary_gaps(int card, int cycles);
      int spent;
      spent = 0;
      while (spent < cycles && !feed_stop) begin
        int span;
        span = $urandom_range(400, 50);
        agents[card].gap_percent = ($urandom_range(3) == 0) ? $urandom_range(60, 5) : 0;
        repeat (span) @(negedge clock_if.clk);
        spent += span;
      end
      agents[card].gap_percent = 0;
    endtask

    task reset_cards(int mask, bit stagger);
      @(negedge clock_if.clk);
      for (int c = 0; c < card_count; c++) if (mask[c]) g_reset(c, 1'b0);
      repeat ($urandom_range(6, 2)) @(negedge clock_if.clk);
      for (int step = 0; step < card_count; step++) begin
        for (int c = 0; c < card_count; c++) if (mask[c] && (!stagger || c == step || (step == 0 && c == 0))) g_reset(c, 1'b1);
        if (stagger) @(negedge clock_if.clk);
      end
      for (int c = 0; c < card_count; c++) if (mask[c]) g_reset(c, 1'b1);
    endtask

    function void g_reset(int card, bit level);
      agents[card].vif.rst_n = level;
    endfunction

    task start_cards(int count, bit stagger);
      int mask;
      if (count > card_count) begin
        check(1'b0, $sformatf("test needs %0d cards, the testbench was built with %0d", count, card_count));
        finish();
      end
      mask = (1 << count) - 1;
      reset_cards(mask, stagger);
      for (int c = 0; c < count; c++) agents[c].wait_ready();
      for (int c = 0; c < count; c++) begin
        agents[c].reg_write(REG_CARD, c);
        agents[c].reg_write(REG_LINK_TIMEOUT, 32'd1500);
        fabric.target_of[c] = c;
      end
    endtask

    // commit through the supervisor
    task deliver_batch(int mask, bf_batch b, int state);
      bit [31:0] status[CARDS];
      // the own fork keeps wait fork off the monitors
      fork
        begin
          for (int c = 0; c < card_count; c++) begin
            if (mask[c]) begin
              fork
                automatic int card = c;
                agents[card].send_batch(b);
              join_none
            end
          end
          wait fork;
        end
      join
      for (int c = 0; c < card_count; c++) begin
        if (mask[c]) begin
          agents[c].wait_batch_state(state, 800000, status[c]);
          check(status[c][2:0] == 3'(state), $sformatf("card %0d: batch %0d state %0d, expected %0d (reason %0d)", c, b.number,
                                                     status[c][2:0], state, status[c][7:4]));
          check(status[c][31:16] == b.number, $sformatf("card %0d: batch status names batch %0d, expected %0d", c,
                                                        status[c][31:16], b.number));
        end
      end
    endtask

    task coordinate(int mask, bit [BATCH_W-1:0] number, longint lead_ns, int timeout_cycles, int limit,
                              output bit [31:0] outcome[CARDS]);
      bf_card_agent s;
      longint unsigned start_time;
      s = agents[SUPERVISOR];
      fabric.clear_decisions();
      for (int c = 0; c < card_count; c++) outcome[c] = '0;
      if (!COORD_EN) begin
        decision_e decision;
        need_coordinator();
        fabric.coordinator.commit(clock_if, agents[0], number, mask, timeout_cycles, lead_ns, limit, decision);
        for (int c = 0; c < card_count; c++) begin
          if (mask[c]) begin
            agents[c].wait_irq((1 << IRQ_COMMIT) | (1 << IRQ_ABORT), limit, outcome[c]);
            check((outcome[c] & ((1 << IRQ_COMMIT) | (1 << IRQ_ABORT))) != 0,
                  $sformatf("card %0d: batch %0d neither committed nor aborted", c, number));
          end
        end
        return;
      end
      s.reg_write(REG_COORD_BATCH, 32'(number));
      s.reg_write(REG_COORD_MASK, 32'(mask));
      s.reg_write(REG_COORD_TIMEOUT, 32'(timeout_cycles));
      s.reg_write(REG_COORD_LEAD_LO, lead_ns[31:0]);
      s.reg_write(REG_COORD_LEAD_HI, lead_ns[63:32]);
      start_time = chassis_time_at(s.now);
      s.reg_write(REG_COORD_START, 32'd1);
      if (mask[SUPERVISOR]) watch_own_commit(number, lead_ns, start_time, limit);
      for (int c = 0; c < card_count; c++) begin
        if (mask[c]) begin
          agents[c].wait_irq((1 << IRQ_COMMIT) | (1 << IRQ_ABORT), limit, outcome[c]);
          check((outcome[c] & ((1 << IRQ_COMMIT) | (1 << IRQ_ABORT))) != 0,
                $sformatf("card %0d: batch %0d neither committed nor aborted", c, number));
        end
      end
    endtask

    // the testbench's coordinator, in builds without one
    task need_coordinator();
      if (fabric.coordinator != null) return;
      fabric.coordinator = new(fabric, CARDS - 1);
      fabric.coordinator_number = CARDS - 1;
      fork
        fabric.coordinator.run(clock_if, agents[0]);
      join_none
    endtask

    // the supervisor's own COMMIT never crosses the fabric, so its time is read once armed
    task watch_own_commit(bit [BATCH_W-1:0] number, longint lead_ns, longint unsigned start_time, int limit);
      bf_card_agent s;
      bit [31:0] part;
      bit [31:0] low;
      bit [31:0] high;
      int n;
      s = agents[SUPERVISOR];
      n = 0;
      forever begin
        s.reg_read(REG_PART_STATUS, part);
        if (part[2]) begin
          s.reg_read(REG_PART_TIME_LO, low);
          s.reg_read(REG_PART_TIME_HI, high);
          check({high, low} >= start_time + lead_ns && {high, low} <= chassis_time_at(s.now) + lead_ns,
                $sformatf("activation time %0d is not the chassis time at the decision plus the lead %0d", {high, low},
                          lead_ns));
          s.commit_delivered(number, {high, low}, s.now, 1'b1);
          cover_hit("own_commit_armed");
          break;
        end
        if (part[31:16] == number && part[1:0] != DECISION_NONE) begin
          check(part[1:0] == DECISION_ABORT, "supervisor activated before its armed state was seen");
          break;
        end
        n += 16;
        if (n > limit) break;
        s.wait_cycles(16);
      end
    endtask

    // after a commit, until every card has flipped in the model
    task settle(int mask, int limit);
      int n;
      bit busy;
      n = 0;
      do begin
        busy = 1'b0;
        for (int c = 0; c < card_count; c++) if (mask[c] && (agents[c].pending || agents[c].batch_open)) busy = 1'b1;
        if (busy) @(negedge clock_if.clk);
        n++;
      end while (busy && n < limit);
      for (int c = 0; c < card_count; c++)
        if (mask[c])
          check(!agents[c].pending && !agents[c].batch_open,
                $sformatf("card %0d: batch still open in the model (pending %0d)", c, agents[c].pending));
      repeat (LATENCY + 8) @(negedge clock_if.clk);
    endtask

    task check_epochs(int mask);
      for (int c = 0; c < card_count; c++)
        if (mask[c]) agents[c].reg_expect(REG_STATUS, {30'b0, agents[c].model.active, 1'b1}, 32'h3, "STATUS");
    endtask

    task clear_irqs(int mask);
      for (int c = 0; c < card_count; c++) if (mask[c]) agents[c].reg_write(REG_IRQ_STATUS, 32'hFF);
    endtask

    task commit_round(int mask, bf_batch b, longint lead_ns, bit expect_commit);
      bit [31:0] outcome[CARDS];
      deliver_batch(mask, b, expect_commit ? BATCH_PREPARED : BATCH_FAILED);
      coordinate(mask, b.number, lead_ns, 400000, 600000, outcome);
      for (int c = 0; c < card_count; c++)
        if (mask[c])
          check(outcome[c][expect_commit ? IRQ_COMMIT : IRQ_ABORT],
                $sformatf("card %0d: batch %0d outcome irq %h, expected %s", c, b.number, outcome[c],
                          expect_commit ? "commit" : "abort"));
      settle(mask, 400000);
      if (expect_commit && fabric.commit_seen) begin
        for (int c = 0; c < card_count; c++) begin
          if (mask[c]) begin
            bit [31:0] low;
            bit [31:0] high;
            agents[c].reg_read(REG_PART_TIME_LO, low);
            agents[c].reg_read(REG_PART_TIME_HI, high);
            check({high, low} == fabric.commit_time, $sformatf("card %0d: PART_TIME %0d, COMMIT carried %0d", c, {high, low},
                                                               fabric.commit_time));
          end
        end
      end
      check_epochs(mask);
      clear_irqs(mask);
    endtask

    function longint lead_cycles(longint lead_ns);
      return (lead_ns * 1000) / 1739 + 1;
    endfunction

    // tests
    task test_lookup_random();
      bf_card_agent a;
      bf_stimulus stim;
      int vrfs[$];
      int request_vrfs[$];
      a = agents[0];
      stim = new();
      min_results = 6000;
      reset_cards(1, 1'b0);
      a.wait_ready();
      tables_vrfs(vrfs, request_vrfs);
      for (int phase = 0; phase < 2; phase++) begin
        bf_tables t;
        bf_tree_image image;
        t = random_tables(stim, vrfs, 4, 30);
        for (int n = 0; n < 50; n++) t.add(stim.random_prefix(VRF_W'(vrfs[0]), 1'b0, stim.group_entries));
        image = new();
        image.placed = (phase == 0);
        if (!image.build(t)) check(1'b0, $sformatf("image build failed: %s", image.error));
        check_image(image, t, stim, vrfs, 100);
        a.drain();
        load_tables(0, image, t);
        feed_stop = 1'b0;
        fork
          feed(0, stim, 4000, request_vrfs);
          vary_gaps(0, 4000);
        join
        a.drain();
      end
    endtask

    task test_default_route_max();
      bf_card_agent a;
      bf_stimulus stim;
      bf_tables t;
      bit [127:0] v4_keys[$];
      bit [127:0] v6_keys[$];
      min_results = 200;
      a = agents[0];
      stim = new();
      reset_cards(1, 1'b0);
      a.wait_ready();
      t = new();
      for (int i = 0; i < 16; i++) t.nh[i] = $urandom;
      begin
        group_s g;
        g.size = 7'd5;
        for (int m = 0; m < MEMBERS; m++) g.members[m] = 16'($urandom_range(15));
        t.groups[0] = g;
      end
      t.add('{vrf: 0, family: 0, addr: 128'h0, len: 0, ecmp: 0, index: 1});
      t.add('{vrf: 0, family: 0, addr: 128'hFFFF_FFFF, len: 32, ecmp: 0, index: 2});
      t.add('{vrf: 1, family: 0, addr: 128'h0, len: 0, ecmp: 0, index: 3});
      t.add('{vrf: 1, family: 0, addr: 128'hFFFF_FFFF, len: 32, ecmp: 0, index: 4});
      t.add('{vrf: 1, family: 0, addr: 128'hFFFF_FFFE, len: 31, ecmp: 1, index: 0});
      t.add('{vrf: 1, family: 0, addr: 128'h0, len: 32, ecmp: 0, index: 5});
      t.add('{vrf: 2, family: 0, addr: 128'hFFFF_FFFF, len: 32, ecmp: 0, index: 6});
      t.add('{vrf: 3, family: 0, addr: 128'h0, len: 0, ecmp: 0, index: 7});
      if (IPV6_EN) begin
        t.add('{vrf: 0, family: 1, addr: 128'h0, len: 0, ecmp: 0, index: 8});
        t.add('{vrf: 0, family: 1, addr: {64'hFFFF_FFFF_FFFF_FFFF, 64'h0}, len: 64, ecmp: 0, index: 9});
        t.add('{vrf: 1, family: 1, addr: 128'h0, len: 64, ecmp: 0, index: 10});
        t.add('{vrf: 1, family: 1, addr: {64'hFFFF_FFFF_FFFF_FFFE, 64'h0}, len: 63, ecmp: 1, index: 0});
      end
      v4_keys = '{128'h0, 128'h1, 128'h7FFF_FFFF, 128'h8000_0000, 128'hFFFF_FFFD, 128'hFFFF_FFFE, 128'hFFFF_FFFF,
                  {96'hFFFF_FFFF_FFFF_FFFF_FFFF_FFFF, 32'h0}, {96'h1, 32'hFFFF_FFFF}};
      v6_keys = '{128'h0, 128'h1, {64'h0, 64'hFFFF_FFFF_FFFF_FFFF}, {64'h1, 64'h0}, {64'hFFFF_FFFF_FFFF_FFFE, 64'h0},
                  {64'hFFFF_FFFF_FFFF_FFFF, 64'h0}, {64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF},
                  {64'h7FFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF}};
      for (int phase = 0; phase < 2; phase++) begin
        bf_tree_image image;
        image = new();
        image.placed = (phase == 0);
        if (!image.build(t)) check(1'b0, $sformatf("image build failed: %s", image.error));
        a.drain();
        load_tables(0, image, t);
        for (int v = 0; v < 5; v++)
          for (int f = 0; f < 2; f++)
            for (int rep = 0; rep < 3; rep++) begin
              bit [127:0] keys[$];
              keys = f ? v6_keys : v4_keys;
              foreach (keys[i]) begin
                request_t q;
                int vrf_list[$];
                vrf_list = '{v};
                q = stim.random_request(t, vrf_list, 1'b0);
                q.family = f[0];
                q.dst_addr = keys[i];
                a.requests.push_back(q);
              end
            end
        a.drain();
      end
    endtask

    task test_first_lookup_after_init();
      bf_card_agent a;
      bf_stimulus stim;
      int vrfs[$];
      min_results = 400;
      a = agents[0];
      stim = new();
      vrfs = '{0, 1};
      for (int round = 0; round < 3; round++) begin
        // the request is offered only once reset is asserted, so it cannot be taken before
        @(negedge clock_if.clk);
        g_reset(0, 1'b0);
        if (round == 2) repeat ($urandom_range(4, 1)) @(negedge clock_if.clk);
        a.requests.push_back(stim.random_request(a.model.tables[0], vrfs, 1'b1));
        repeat ($urandom_range(6, 2)) @(negedge clock_if.clk);
        g_reset(0, 1'b1);
        a.wait_ready();
        repeat (4) @(negedge clock_if.clk);
        check(a.first_accept_cycle == a.ready_rise,
              $sformatf("round %0d: first lookup accepted in cycle %0d, TREADY rose in cycle %0d", round,
                        a.first_accept_cycle, a.ready_rise));
        cover_hit("lookup_waiting_through_init");
        feed_stop = 1'b0;
        feed(0, stim, 200, vrfs);
        a.drain();
      end
    endtask

    task test_reset_mid_traffic();
      bf_card_agent a;
      bf_stimulus stim;
      int vrfs[$];
      int request_vrfs[$];
      a = agents[0];
      stim = new();
      min_results = 1500;
      fabric.manual[0] = 1'b1;
      reset_cards(1, 1'b0);
      a.wait_ready();
      tables_vrfs(vrfs, request_vrfs);
      for (int round = 0; round < 3; round++) begin
        bf_tables t;
        bf_tree_image image;
        int in_flight;
        bit [63:0] frame_beats[6];
        bit aw_taken;
        bit w_taken;
        bit b_seen;
        bit r_seen;
        bit ar_taken;
        bit fab_taken;
        bit [31:0] card_number;
        bit [31:0] data;
        int beat;
        t = random_tables(stim, vrfs, 4, 20);
        image = new();
        image.placed = 1'($urandom_range(1));
        if (!image.build(t)) check(1'b0, $sformatf("image build failed: %s", image.error));
        a.drain();
        load_tables(0, image, t);
        feed_stop = 1'b0;
        fork
          feed(0, stim, 100000, request_vrfs);
          begin
            repeat ($urandom_range(600, 200)) @(negedge clock_if.clk);
            in_flight = a.expected.size();
            if (in_flight > 0) cover_hit("reset_with_lookups_in_flight");
            a.vif.rst_n = 1'b0;
            repeat ($urandom_range(4, 1)) @(negedge clock_if.clk);
            a.vif.rst_n = 1'b1;
            while (a.since_rise != 2) @(negedge clock_if.clk);

            // first cycle out of reset
            foreach (frame_beats[i]) frame_beats[i] = {$urandom, $urandom};
            frame_beats[5] = {32'b0, ~frame_crc(frame_beats)};
            card_number = 32'($urandom_range(15));
            a.vif.s_axil_awvalid = 1'b1;
            a.vif.s_axil_awaddr = REG_CARD;
            a.vif.s_axil_wvalid = 1'b1;
            a.vif.s_axil_wdata = card_number;
            a.vif.s_axil_wstrb = 4'hF;
            a.vif.s_axil_bready = 1'b1;
            a.vif.s_axil_arvalid = 1'b1;
            a.vif.s_axil_araddr = REG_ID;
            a.vif.s_axil_rready = 1'b1;
            a.vif.s_fab_tvalid = 1'b1;
            a.vif.s_fab_tdata = frame_beats[0];
            a.vif.s_fab_tlast = 1'b0;
            @(posedge clock_if.clk);
            aw_taken = a.vif.s_axil_awready;
            w_taken = a.vif.s_axil_wready;
            ar_taken = a.vif.s_axil_arready;
            fab_taken = a.vif.s_fab_tready;
            check(aw_taken && w_taken && ar_taken && !fab_taken,
                  $sformatf("first cycle after reset: awready %b wready %b arready %b fab_tready %b (expected 1 1 1 0)", aw_taken,
                            w_taken, ar_taken, fab_taken));
            beat = fab_taken ? 1 : 0;
            b_seen = 1'b0;
            r_seen = 1'b0;
            for (int n = 0; n < 64; n++) begin
              @(negedge clock_if.clk);
              a.vif.s_axil_awvalid = a.vif.s_axil_awvalid && !aw_taken;
              a.vif.s_axil_wvalid = a.vif.s_axil_wvalid && !w_taken;
              a.vif.s_axil_arvalid = a.vif.s_axil_arvalid && !ar_taken;
              a.vif.s_axil_bready = !b_seen;
              a.vif.s_axil_rready = !r_seen;
              a.vif.s_fab_tvalid = (beat <= FRAME_BEATS);
              a.vif.s_fab_tdata = frame_beats[beat > FRAME_BEATS ? FRAME_BEATS : beat];
              a.vif.s_fab_tlast = (beat == FRAME_BEATS);
              @(posedge clock_if.clk);
              if (a.vif.s_axil_awvalid && a.vif.s_axil_awready) aw_taken = 1'b1;
              if (a.vif.s_axil_wvalid && a.vif.s_axil_wready) w_taken = 1'b1;
              if (a.vif.s_axil_arvalid && a.vif.s_axil_arready) ar_taken = 1'b1;
              if (a.vif.s_fab_tvalid && a.vif.s_fab_tready) beat++;
              if (!b_seen && a.vif.s_axil_bvalid && a.vif.s_axil_bready) begin
                b_seen = 1'b1;
                check(a.vif.s_axil_bresp == RESP_OKAY, "CARD write after reset not OKAY");
              end
              if (!r_seen && a.vif.s_axil_rvalid && a.vif.s_axil_rready) begin
                r_seen = 1'b1;
                check(a.vif.s_axil_rdata == 32'h4246_4942 && a.vif.s_axil_rresp == RESP_OKAY,
                      $sformatf("ID read after reset gives %h resp %0d", a.vif.s_axil_rdata, a.vif.s_axil_rresp));
              end
            end
            check(b_seen && r_seen && beat > FRAME_BEATS,
                  $sformatf("first-cycle accesses unfinished: write %b read %b frame beats %0d", b_seen, r_seen, beat));
            @(negedge clock_if.clk);
            a.vif.s_axil_awvalid = 1'b0;
            a.vif.s_axil_wvalid = 1'b0;
            a.vif.s_axil_arvalid = 1'b0;
            a.vif.s_axil_bready = 1'b0;
            a.vif.s_axil_rready = 1'b0;
            a.vif.s_fab_tvalid = 1'b0;
            a.vif.s_fab_tlast = 1'b0;
            a.reg_expect(REG_CARD, card_number, 32'hF, "CARD after the first-cycle write");
            a.wait_ready();
            a.reg_expect(REG_CRC_COUNT, 32'd1, 32'hFFFF_FFFF, "CRC_COUNT after a bad frame in the first cycle");
            a.reg_expect(REG_STATUS, 32'h1, 32'h3, "STATUS after reset");
            repeat (LATENCY + 4) @(negedge clock_if.clk);
            check(a.first_accept_cycle == a.ready_rise,
                  $sformatf("after reset the waiting lookup was accepted in cycle %0d, TREADY rose in %0d", a.first_accept_cycle,
                            a.ready_rise));
            repeat ($urandom_range(800, 300)) @(negedge clock_if.clk);
            feed_stop = 1'b1;
          end
        join
        a.drain();
      end
      fabric.manual[0] = 1'b0;
    endtask

    task test_registers();
      bf_card_agent a;
      bit [31:0] data;
      bit [1:0] resp;
      bit [15:0] unmapped[$];
      bit [31:0] build;
      a = agents[0];
      min_checks = 60;
      reset_cards(1, 1'b0);
      a.wait_ready();

      // identity and reset values
      build = {27'b0, HOST_EN, REDUCED, COORD_EN, ACL_EN, IPV6_EN};
      a.reg_expect(REG_ID, 32'h4246_4942, 32'hFFFF_FFFF, "ID");
      a.reg_expect(REG_BUILD, build, 32'hFFFF_FFFF, "BUILD");
      a.reg_expect(REG_CARD, 32'h0, 32'hFFFF_FFFF, "CARD reset");
      a.reg_expect(REG_STATUS, 32'h1, 32'hFFFF_FFFF, "STATUS after initialization");
      a.reg_expect(REG_CQ_WINDOW, 32'h0, 32'hFFFF_FFFF, "CQ_WINDOW read");
      a.reg_expect(REG_CQ_FREE, 32'(CQ_DEPTH), 32'hFFFF_FFFF, "CQ_FREE reset");
      a.reg_expect(REG_BATCH_STATUS, 32'h0, 32'hFFFF_FFFF, "BATCH_STATUS reset");
      for (int l = 1; l <= POOL_LEVELS; l++)
        a.reg_expect(REG_POOL_FREE1 + 16'(4 * (l - 1)), 32'(level_nodes(l)), 32'hFFFF_FFFF, $sformatf("POOL_FREE%0d reset", l));
      a.reg_expect(REG_CORR_COUNT, 32'h0, 32'hFFFF_FFFF, "CORR_COUNT reset");
      a.reg_expect(REG_UNCORR_COUNT, 32'h0, 32'hFFFF_FFFF, "UNCORR_COUNT reset");
      a.reg_expect(REG_CRC_COUNT, 32'h0, 32'hFFFF_FFFF, "CRC_COUNT reset");
      a.reg_expect(REG_RETX_COUNT, 32'h0, 32'hFFFF_FFFF, "RETX_COUNT reset");
      a.reg_expect(REG_SCRUB, 32'h1, 32'hFFFF_FFFF, "SCRUB reset");
      a.reg_expect(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS reset");
      a.reg_expect(REG_IRQ_ENABLE, 32'h0, 32'hFFFF_FFFF, "IRQ_ENABLE reset");
      a.reg_expect(REG_LINK_TIMEOUT, 32'h0, 32'hFFFF_FFFF, "LINK_TIMEOUT reset");
      if (COORD_EN) begin
        a.reg_expect(REG_COORD_TIMEOUT, 32'h0, 32'hFFFF_FFFF, "COORD_TIMEOUT reset");
        a.reg_expect(REG_COORD_LEAD_LO, 32'h0, 32'hFFFF_FFFF, "COORD_LEAD_LO reset");
        a.reg_expect(REG_COORD_LEAD_HI, 32'h0, 32'hFFFF_FFFF, "COORD_LEAD_HI reset");
      end

      // writes to read-only registers answer OKAY and change nothing
      begin
        bit [15:0] read_only[$];
        read_only = '{REG_ID, REG_BUILD, REG_STATUS, REG_CQ_FREE, REG_BATCH_STATUS, REG_CORR_COUNT, REG_CRC_COUNT};
        foreach (read_only[i]) begin
          a.axil_write(read_only[i], 32'h5A5A_A5A5, 4'hF, resp);
          check(resp == RESP_OKAY, $sformatf("write to read-only %h answered %0d", read_only[i], resp));
        end
        a.reg_expect(REG_ID, 32'h4246_4942, 32'hFFFF_FFFF, "ID after a write");
        a.reg_expect(REG_BUILD, build, 32'hFFFF_FFFF, "BUILD after a write");
        a.reg_expect(REG_STATUS, 32'h1, 32'hFFFF_FFFF, "STATUS after a write");
        a.reg_expect(REG_CQ_FREE, 32'(CQ_DEPTH), 32'hFFFF_FFFF, "CQ_FREE after a write");
        a.reg_expect(REG_CRC_COUNT, 32'h0, 32'hFFFF_FFFF, "CRC_COUNT after a write");
      end

      // read-write fields and reserved bits
      a.reg_write(REG_CARD, 32'hFFFF_FFF5);
      a.reg_expect(REG_CARD, 32'h5, 32'hFFFF_FFFF, "CARD reserved bits");
      a.reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
      a.reg_expect(REG_IRQ_ENABLE, 32'((1 << IRQ_W) - 1), 32'hFFFF_FFFF, "IRQ_ENABLE reserved bits");
      a.reg_write(REG_IRQ_ENABLE, 32'h0);

      // partial strobes change nothing
      for (int s = 0; s < 15; s++) begin
        a.axil_write(REG_CARD, 32'hA, 4'(s), resp);
        check(resp == RESP_SLVERR, $sformatf("CARD write with strobes %h answered %0d", s, resp));
      end
      a.reg_expect(REG_CARD, 32'h5, 32'hFFFF_FFFF, "CARD after partial-strobe writes");

      // coordinator registers
      if (COORD_EN) begin
        a.reg_write(REG_COORD_BATCH, 32'hFFFF_1234);
        a.reg_expect(REG_COORD_BATCH, 32'h1234, 32'hFFFF_FFFF, "COORD_BATCH");
        a.reg_write(REG_COORD_MASK, 32'hFFFF_00A5);
        a.reg_expect(REG_COORD_MASK, 32'h00A5, 32'hFFFF_FFFF, "COORD_MASK");
        a.reg_write(REG_COORD_TIMEOUT, 32'h0000_4321);
        a.reg_expect(REG_COORD_TIMEOUT, 32'h4321, 32'hFFFF_FFFF, "COORD_TIMEOUT");
        a.reg_write(REG_COORD_LEAD_LO, 32'hDEAD_BEEF);
        a.reg_expect(REG_COORD_LEAD_LO, 32'hDEAD_BEEF, 32'hFFFF_FFFF, "COORD_LEAD_LO");
        a.reg_write(REG_COORD_LEAD_HI, 32'h0000_0012);
        a.reg_expect(REG_COORD_LEAD_HI, 32'h12, 32'hFFFF_FFFF, "COORD_LEAD_HI");
      end else begin
        bit [15:0] coordinator[$];
        coordinator = '{REG_COORD_BATCH, REG_COORD_MASK, REG_COORD_TIMEOUT, REG_COORD_LEAD_LO, REG_COORD_LEAD_HI,
                        REG_COORD_START, REG_COORD_STATUS, REG_COORD_VOTES};
        foreach (coordinator[i]) begin
          a.axil_write(coordinator[i], 32'h1, 4'hF, resp);
          check(resp == RESP_SLVERR, $sformatf("write to coordinator register %h answered %0d", coordinator[i], resp));
          a.axil_read(coordinator[i], data, resp);
          check(resp == RESP_SLVERR, $sformatf("read of coordinator register %h answered %0d", coordinator[i], resp));
        end
      end
      a.reg_write(REG_LINK_TIMEOUT, 32'h0000_0400);
      a.reg_expect(REG_LINK_TIMEOUT, 32'h400, 32'hFFFF_FFFF, "LINK_TIMEOUT");

      // unmapped addresses
      unmapped = '{16'h0010, 16'h001C, 16'h0028, 16'h003C, 16'h0054, 16'h0058, 16'h0088, 16'h00FC, 16'h0130, 16'h013C,
                   16'h014C, 16'h0200, 16'h8000, 16'hFFFC};
      foreach (unmapped[i]) begin
        a.axil_read(unmapped[i], data, resp);
        check(resp == RESP_SLVERR && data == 32'h0, $sformatf("read of unmapped %h gives %h resp %0d", unmapped[i], data, resp));
        a.axil_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, resp);
        check(resp == RESP_SLVERR, $sformatf("write to unmapped %h answered %0d", unmapped[i], resp));
      end
      a.reg_expect(REG_CARD, 32'h5, 32'hFFFF_FFFF, "CARD after unmapped writes");

      // interrupt status, set by an uncorrectable root word
      begin
        bf_tables t;
        bf_tree_image image;
        bf_stimulus stim;
        int vrfs[$];
        bit [NODE_CODE_W-1:0] code;
        int root;
        stim = new();
        vrfs = '{0};
        t = new();
        for (int i = 0; i < 4; i++) t.nh[i] = $urandom;
        t.add('{vrf: 0, family: 0, addr: 128'h0, len: 0, ecmp: 0, index: 1});
        image = new();
        void'(image.build(t));
        load_tables(0, image, t);
        a.model.image = image;

        // The scrubber is stopped before the error is planted, because it counts a double-bit error again on every
        // pass and sets the status bit while the test clears it. Scrub reads already in flight are counted by then.
        a.reg_write(REG_SCRUB, 32'h0);
        a.reg_expect(REG_SCRUB, 32'h0, 32'hFFFF_FFFF, "SCRUB cleared");
        repeat (64) @(negedge clock_if.clk);
        a.reg_expect(REG_UNCORR_COUNT, 32'h0, 32'hFFFF_FFFF, "UNCORR_COUNT before the error");
        root = bf_tree_image::root_addr(1'b0, 0, 1'b0);
        backdoor.node(0, 0, root, 1'b0, code);
        code[5] ^= 1'b1;
        code[9] ^= 1'b1;
        backdoor.node(0, 0, root, 1'b1, code);
        a.model.bad_node[bf_tree_image::node_key(0, root)] = 1'b1;
        a.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_UNCORRECTABLE));
        for (int n = 0; n < 4; n++) begin
          request_t q;
          q = stim.random_request(t, vrfs, 1'b0);
          q.family = 1'b0;
          a.requests.push_back(q);
        end
        a.drain();
        repeat (8) @(negedge clock_if.clk);
        a.reg_expect(REG_UNCORR_COUNT, 32'd4, 32'hFFFF_FFFF, "UNCORR_COUNT after four lookups through the root slot");
        a.reg_expect(REG_UNCORR_WHERE, 32'(root), 32'hFFFF_FFFF, "UNCORR_WHERE after four lookups through the root slot");
        check(a.vif.irq === 1'b1, "irq low with the uncorrectable status bit set and enabled");
        a.reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_UNCORRECTABLE), 32'hFF, "IRQ_STATUS after an uncorrectable word");
        a.reg_write(REG_IRQ_STATUS, 32'h0);
        a.reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_UNCORRECTABLE), 32'hFF, "IRQ_STATUS after writing 0");
        a.reg_write(REG_IRQ_ENABLE, 32'h0);
        repeat (2) @(negedge clock_if.clk);
        check(a.vif.irq === 1'b0, "irq high with every enable clear");
        a.reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_UNCORRECTABLE));
        a.reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_UNCORRECTABLE));
        a.reg_expect(REG_IRQ_STATUS, 32'h0, 32'hFF, "IRQ_STATUS after write one to clear");
        repeat (2) @(negedge clock_if.clk);
        check(a.vif.irq === 1'b0, "irq high after the status bit was cleared");

        a.reg_write(REG_IRQ_STATUS, 32'hFF);
        a.reg_expect(REG_IRQ_STATUS, 32'h0, 32'hFF, "IRQ_STATUS after the errors stopped");
        a.reg_expect(REG_UNCORR_COUNT, 32'd4, 32'hFFFF_FFFF, "UNCORR_COUNT with the scrubber stopped");
        a.reg_write(REG_IRQ_ENABLE, 32'h0);
      end
    endtask

    // front-door tests
    function bf_stimulus front_door_stimulus();
      bf_stimulus stim;
      stim = new();
      // a batch that touches more than 32 next-hop, group and root entries fails with a log overflow in the reduced build
      stim.nh_entries = 16;
      stim.group_entries = 8;
      return stim;
    endfunction

    // next hops and groups only, so the batch stays within the touched-entry log
    function bf_batch first_batch(bf_stimulus stim, bit [BATCH_W-1:0] number);
      bf_batch b;
      b = new(number);
      stim.fill_next_hops(b, stim.nh_entries);
      stim.fill_groups(b, stim.group_entries);
      return b;
    endfunction

    task traffic_on(int mask, bf_stimulus stim, int vrfs[$]);
      feed_stop = 1'b0;
      for (int c = 0; c < card_count; c++) begin
        if (mask[c]) begin
          fork
            automatic int card = c;
            feed(card, stim, 1 << 30, vrfs);
            vary_gaps(card, 1 << 30);
          join_none
        end
      end
    endtask

    task traffic_off(int mask);
      feed_stop = 1'b1;
      for (int c = 0; c < card_count; c++) if (mask[c]) agents[c].drain();
    endtask

    task test_churn();
      bf_stimulus stim;
      int vrfs[$];
      int request_vrfs[$];
      int mask;
      int cards;
      int batches;
      longint lead;

      // the tables need one card, the commit under frame loss three
      cards = (card_count > 1) ? 3 : 1;
      mask = (1 << cards) - 1;
      if (!$value$plusargs("batches=%d", batches)) batches = 8;
      min_results = 20000;
      stim = front_door_stimulus();
      fabric.drop_percent = 5;
      fabric.duplicate_percent = 5;
      if (cards > 1) fabric.loss_period = 16;
      fabric.max_delay = 80;
      lead = 40000;
      start_cards(cards, 1'b1);
      tables_vrfs(vrfs, request_vrfs);
      traffic_on(mask, stim, request_vrfs);
      for (int n = 1; n <= batches; n++) begin
        bf_batch b;
        if (n == 1) b = first_batch(stim, 16'(n));
        else b = stim.random_batch(agents[0].model.shadow(), vrfs, 40, stim.group_entries, IPV6_EN, 16'(n));
        commit_round(mask, b, lead, 1'b1);
        for (int c = 0; c < cards; c++) audit_batch(c);
      end
      traffic_off(mask);
      if (cards > 1) begin
        check(cover_count("frame_dropped_chosen") > 0, $sformatf("the fabric dropped no chosen frame of %0d", fabric.exposed));
        check(cover_count("frame_duplicated_chosen") > 0,
              $sformatf("the fabric duplicated no chosen frame of %0d", fabric.exposed));
        note($sformatf("fabric: %0d frames sent, %0d dropped (%0d chosen), %0d duplicated (%0d chosen)", fabric.sent,
                       fabric.dropped, cover_count("frame_dropped_chosen"), cover_count("frame_duplicated"),
                       cover_count("frame_duplicated_chosen")));
      end
    endtask

    // walk and free counts after a batch, extended by derived classes
    virtual task audit_batch(int card);
      check_reachable(card);
    endtask

    task test_update_rate();
      bf_stimulus stim;
      bf_batch b;
      int vrfs[$];
      int request_vrfs[$];
      bit [31:0] status;
      bit [31:0] cycles;
      bf_card_agent a;
      a = agents[0];
      min_results = 20000;
      stim = front_door_stimulus();
      start_cards(1, 1'b0);
      tables_vrfs(vrfs, request_vrfs);

      // full load, with no idle stretches
      feed_stop = 1'b0;
      a.gap_percent = 0;
      fork
        feed(0, stim, 1 << 30, request_vrfs);
      join_none
      commit_round(1, first_batch(stim, 16'd1), 20000, 1'b1);
      b = new(16'd2);
      begin
        bf_tables state;
        state = a.model.shadow().copy();
        while (b.routes() < 1024) begin
          prefix_s p;
          int vrf_pick;
          vrf_pick = $urandom_range(vrfs.size() - 1);
          p = stim.random_prefix(VRF_W'(vrfs[vrf_pick]), IPV6_EN ? 1'($urandom_range(1)) : 1'b0,
                                 stim.group_entries);
          if (state.find(p.vrf, p.family, p.addr, p.len) >= 0) continue;
          state.add(p);
          b.records.push_back(stim.route_add(p));
        end
      end
      deliver_batch(1, b, BATCH_PREPARED);
      a.reg_read(REG_BATCH_CYCLES, cycles);
      $display("MEASURE update_rate BATCH_CYCLES %0d for %0d routes (requirement 150000)", cycles, b.routes());
      check(cycles != 0 && cycles <= 150000, $sformatf("BATCH_CYCLES %0d for 1024 routes, requirement 150000", cycles));
      begin
        bit [31:0] outcome[CARDS];
        coordinate(1, b.number, 20000, 400000, 600000, outcome);
        check(outcome[0][IRQ_COMMIT], "update_rate batch not committed");
        settle(1, 400000);
      end
      repeat (20000) @(negedge clock_if.clk);
      traffic_off(1);
      check_reachable(0);
    endtask

    task test_commit_chassis();
      bf_stimulus stim;
      int vrfs[$];
      int request_vrfs[$];
      int mask;
      mask = (1 << card_count) - 1;
      min_results = 20000;
      stim = front_door_stimulus();
      fabric.max_delay = 120;
      start_cards(card_count, 1'b1);
      tables_vrfs(vrfs, request_vrfs);
      traffic_on(mask, stim, request_vrfs);
      for (int n = 1; n <= 4; n++) begin
        bf_batch b;
        if (n == 1) b = first_batch(stim, 16'(n));
        else b = stim.random_batch(agents[0].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'(n));
        commit_round(mask, b, 30000, 1'b1);
        for (int c = 0; c < card_count; c++)
          check(agents[c].flips == n, $sformatf("card %0d flipped %0d times after %0d commits", c, agents[c].flips, n));
      end
      traffic_off(mask);
      check(cover_count("accept_one_cycle_before_tick") > 0, "no card accepted a lookup one cycle count_before an activation");
      check(cover_count("accept_at_tick") > 0, "no card accepted a lookup in an activation cycle");
    endtask

    task test_failed_batch();
      bf_stimulus stim;
      int vrfs[$];
      int request_vrfs[$];
      int mask;
      int cards;
      bit [31:0] pools_before[CARDS][POOL_LEVELS+1];
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      bf_batch good;
      bf_batch bad;
      bf_batch retry;
      cards = 4;
      mask = (1 << cards) - 1;
      min_results = 10000;
      stim = front_door_stimulus();
      start_cards(cards, 1'b1);
      tables_vrfs(vrfs, request_vrfs);
      traffic_on(mask, stim, request_vrfs);
      commit_round(mask, first_batch(stim, 16'd1), 30000, 1'b1);

      // malformed record on one card
      for (int c = 0; c < cards; c++)
        for (int l = 1; l <= POOL_LEVELS; l++) agents[c].reg_read(REG_POOL_FREE1 + 16'(4 * (l - 1)), pools_before[c][l]);
      good = stim.random_batch(agents[0].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd2);
      bad = new(16'd2);
      foreach (good.records[i]) begin
        bad.records.push_back(good.records[i]);
        if (i == good.records.size() / 2) begin
          bf_record r;
          r = new(REC_BATCH_END);
          r.raw_kind = REC_ACL_ADD;
          r.raw_words = 2;
          bad.records.push_back(r);
        end
      end
      deliver_batch(mask & ~4, good, BATCH_PREPARED);
      deliver_batch(4, bad, BATCH_FAILED);
      agents[2].reg_read(REG_BATCH_STATUS, status);
      check(status[7:4] == FAIL_MALFORMED, $sformatf("card 2 failure reason %0d, expected malformed", status[7:4]));
      agents[2].reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_FAILED), 32'(1 << IRQ_FAILED), "IRQ_STATUS batch failed");
      coordinate(mask, 16'd2, 30000, 400000, 600000, outcome);
      for (int c = 0; c < cards; c++)
        check(outcome[c][IRQ_ABORT] && !outcome[c][IRQ_COMMIT], $sformatf("card %0d: outcome %h, expected abort", c, outcome[c]));
      check(fabric.votes_nack[2] > 0, "no NACK vote seen from card 2");
      settle(mask, 100000);
      repeat (4000) @(negedge clock_if.clk);
      for (int c = 0; c < cards; c++)
        for (int l = 1; l <= POOL_LEVELS; l++)
          agents[c].reg_expect(REG_POOL_FREE1 + 16'(4 * (l - 1)), pools_before[c][l], 32'hFFFF_FFFF,
                               $sformatf("POOL_FREE%0d after abort", l));
      check_epochs(mask);
      clear_irqs(mask);

      // lost vote
      for (int c = 0; c < cards; c++)
        for (int l = 1; l <= POOL_LEVELS; l++) agents[c].reg_read(REG_POOL_FREE1 + 16'(4 * (l - 1)), pools_before[c][l]);
      good = stim.random_batch(agents[0].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd3);
      deliver_batch(mask, good, BATCH_PREPARED);
      fabric.mute_source = 3;
      fabric.mute_until = agents[0].now + 60000;
      coordinate(mask, 16'd3, 30000, 20000, 600000, outcome);
      for (int c = 0; c < cards; c++)
        check(outcome[c][IRQ_ABORT] && !outcome[c][IRQ_COMMIT], $sformatf("card %0d: outcome %h, expected abort", c, outcome[c]));
      check(outcome[0][IRQ_VOTE_TIMEOUT], "supervisor did not raise the vote timeout");
      if (COORD_EN)
        agents[0].reg_expect(REG_COORD_STATUS, (32'd3 << 16) | 32'h0000_00A0, 32'hFFFF_00B0, "COORD_STATUS after the vote timeout");
      fabric.mute_source = -1;
      settle(mask, 100000);
      repeat (4000) @(negedge clock_if.clk);
      for (int c = 0; c < cards; c++)
        for (int l = 1; l <= POOL_LEVELS; l++)
          agents[c].reg_expect(REG_POOL_FREE1 + 16'(4 * (l - 1)), pools_before[c][l], 32'hFFFF_FFFF,
                               $sformatf("POOL_FREE%0d after the vote timeout", l));
      check_epochs(mask);
      clear_irqs(mask);

      // the retry of the lost batch commits
      retry = new(16'd4);
      retry.records = good.records;
      commit_round(mask, retry, 30000, 1'b1);
      for (int c = 0; c < cards; c++) check_reachable(c);
      traffic_off(mask);
    endtask

    task test_duplicate_commit();
      bf_stimulus stim;
      int vrfs[$];
      int request_vrfs[$];
      int mask;
      longint lead;
      mask = 7;
      lead = 20000;
      min_results = 10000;
      stim = front_door_stimulus();
      start_cards(3, 1'b1);
      tables_vrfs(vrfs, request_vrfs);
      traffic_on(mask, stim, request_vrfs);
      fabric.echo_kind = FRM_COMMIT;
      fabric.echo_cycles = int'(lead_cycles(lead)) + 2000;
      for (int n = 1; n <= 3; n++) begin
        bf_batch b;
        if (n == 1) b = first_batch(stim, 16'(n));
        else b = stim.random_batch(agents[0].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'(n));
        commit_round(mask, b, lead, 1'b1);
        repeat (fabric.echo_cycles + 2000) @(negedge clock_if.clk);
        check_epochs(mask);
        for (int c = 0; c < 3; c++) begin
          check(agents[c].flips == n, $sformatf("card %0d: %0d flips after %0d commits", c, agents[c].flips, n));
          agents[c].reg_expect(REG_IRQ_STATUS, 32'h0, 32'((1 << IRQ_COMMIT) | (1 << IRQ_PROTOCOL) | (1 << IRQ_LATE)),
                               "IRQ_STATUS after a duplicate COMMIT");
        end
      end
      check(fabric.echoes > 0, "no COMMIT was duplicated");
      traffic_off(mask);
    endtask

    task test_late_commit();
      bf_stimulus stim;
      int vrfs[$];
      int request_vrfs[$];
      int mask;
      longint lead;
      bit [31:0] status;
      mask = 7;
      lead = 20000;
      min_results = 10000;
      stim = front_door_stimulus();
      start_cards(3, 1'b1);
      tables_vrfs(vrfs, request_vrfs);
      traffic_on(mask, stim, request_vrfs);
      commit_round(mask, first_batch(stim, 16'd1), lead, 1'b1);
      fabric.hold_kind = FRM_COMMIT;
      fabric.hold_target = 2;
      fabric.hold_cycles = int'(lead_cycles(lead)) + 3000;
      begin
        bit [31:0] outcome[CARDS];
        bf_batch b;
        b = stim.random_batch(agents[0].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd2);
        deliver_batch(mask, b, BATCH_PREPARED);
        coordinate(mask, b.number, lead, 400000, 600000, outcome);
        settle(mask, 600000);
        check(agents[2].late_expected, "card 2 received its COMMIT count_before the activation time");
        agents[2].reg_read(REG_IRQ_STATUS, status);
        check(status[IRQ_LATE], "card 2 did not raise the late-activation interrupt");
        agents[1].reg_read(REG_IRQ_STATUS, status);
        check(!status[IRQ_LATE], "card 1 raised the late-activation interrupt");
        check_epochs(mask);
        clear_irqs(mask);
      end
      fabric.hold_kind = -1;
      traffic_off(mask);
    endtask

    task test_supervisor_reset();
      bf_stimulus stim;
      int vrfs[$];
      int request_vrfs[$];
      int mask;
      mask = 15;
      min_results = 5000;
      stim = front_door_stimulus();
      start_cards(4, 1'b1);
      tables_vrfs(vrfs, request_vrfs);
      traffic_on(mask & ~1, stim, request_vrfs);
      commit_round(mask, first_batch(stim, 16'd1), 30000, 1'b1);
      for (int variant = 0; variant < 2; variant++) begin
        bf_batch b;
        bf_card_agent s;
        bit committed;
        bit [31:0] outcome[CARDS];
        s = agents[SUPERVISOR];
        b = stim.random_batch(agents[1].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'(2 + variant));
        deliver_batch(mask, b, BATCH_PREPARED);
        fabric.clear_decisions();
        s.reg_write(REG_COORD_BATCH, 32'(b.number));
        s.reg_write(REG_COORD_MASK, 32'(mask));
        s.reg_write(REG_COORD_TIMEOUT, 32'd400000);
        s.reg_write(REG_COORD_LEAD_LO, 32'd30000);
        s.reg_write(REG_COORD_LEAD_HI, 32'd0);
        s.reg_write(REG_COORD_START, 32'd1);
        if (variant == 0) begin
          int n;
          n = 0;
          while (!fabric.commit_seen && n < 200000) begin
            @(negedge clock_if.clk);
            n++;
          end
          check(fabric.commit_seen, "no COMMIT count_before the supervisor reset");
        end else repeat (2) @(negedge clock_if.clk);
        committed = fabric.commit_seen;
        cover_hit($sformatf("supervisor_reset_after_commit_%0d", committed));
        s.vif.rst_n = 1'b0;
        repeat (4) @(negedge clock_if.clk);
        s.vif.rst_n = 1'b1;
        s.wait_ready();

        // the first start after the reset runs recovery for the same batch
        s.reg_write(REG_CARD, 32'(SUPERVISOR));
        s.reg_write(REG_LINK_TIMEOUT, 32'd1500);
        s.reg_write(REG_COORD_BATCH, 32'(b.number));
        s.reg_write(REG_COORD_MASK, 32'(mask));
        s.reg_write(REG_COORD_TIMEOUT, 32'd20000);
        s.reg_write(REG_COORD_LEAD_LO, 32'd30000);
        s.reg_write(REG_COORD_LEAD_HI, 32'd0);
        s.reg_write(REG_COORD_START, 32'd1);
        for (int c = 1; c < 4; c++) begin
          agents[c].wait_irq((1 << IRQ_COMMIT) | (1 << IRQ_ABORT), 600000, outcome[c]);
          check(outcome[c][IRQ_COMMIT] || outcome[c][IRQ_ABORT], $sformatf("card %0d: batch %0d still open after the supervisor reset", c, b.number));
          if (committed) check(outcome[c][IRQ_COMMIT], $sformatf("card %0d: a COMMIT was sent but the card did not commit", c));
          check(outcome[c][IRQ_COMMIT] == outcome[1][IRQ_COMMIT], $sformatf("card %0d decided differently from card 1", c));
        end
        settle(mask & ~1, 400000);
        check_epochs(mask & ~1);
        clear_irqs(mask);
      end
      traffic_off(mask & ~1);
    endtask

    // runs
    task watchdog(longint limit);
      repeat (limit) @(posedge clock_if.clk);
      check(1'b0, $sformatf("watchdog: test %s still running after %0d cycles", test_name, limit));
      finish();
    endtask

    function void finish();
      longint results;
      results = 0;
      foreach (agents[c]) results += agents[c].result_checks;
      cover_report();
      coverage().report();
      $display("SUMMARY %s: %0d checks, %0d cycle checks, %0d errors, %0d results checked, %0d frames sent, %0d dropped", test_name,
               check_count, cycle_check_count, error_count, results, fabric.sent, fabric.dropped);
      if (error_count == 0 && check_count >= min_checks && results >= min_results) begin
        $display("RESULT: PASS %s", test_name);
      end else begin
        if (error_count == 0)
          $display("too few checks: %0d of %0d, results %0d of %0d", check_count, min_checks, results, min_results);
        $display("RESULT: FAIL %s", test_name);
        $error("test %s failed", test_name);
      end
      $finish;
    endfunction

    // nothing of an unknown model entry may reach a result
    task watch_drops(int card);
      int seen;
      seen = 0;
      forever begin
        @(negedge clock_if.clk);
        if (agents[card].model.undefined_count != seen) begin
          seen = agents[card].model.undefined_count;
          check(1'b0, $sformatf("card %0d: stimulus used a next hop or group that was never set", card));
        end
      end
    endtask


    task run(longint limit);
      foreach (agents[c]) begin
        fork
          automatic int card = c;
          agents[card].run_sampler();
          agents[card].run_lookup_driver();
          fabric.run_transmit(card);
          fabric.run_receive(card);
          watch_drops(card);
        join_none
      end
      fork
        watchdog(limit);
      join_none
      case (test_name)
        "lookup_random": test_lookup_random();
        "default_route_max": test_default_route_max();
        "first_lookup_after_init": test_first_lookup_after_init();
        "reset_mid_traffic": test_reset_mid_traffic();
        "registers": test_registers();
        "churn": test_churn();
        "update_rate": test_update_rate();
        "commit_chassis": test_commit_chassis();
        "failed_batch": test_failed_batch();
        "duplicate_commit": test_duplicate_commit();
        "late_commit": test_late_commit();
        "supervisor_reset": test_supervisor_reset();
        default: run_more();
      endcase
      finish();
    endtask

    // tests of derived classes
    virtual task run_more();
      check(1'b0, $sformatf("unknown test %s", test_name));
    endtask
  endclass

endpackage
