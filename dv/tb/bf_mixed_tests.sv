package bf_mixed_test_pkg;
  import bf_pkg::*;
  import bf_model_pkg::*;
  import bf_tb_stim_pkg::*;
  import bf_tb_pkg::*;
  import bf_test_pkg::*;
  import bf_update_test_pkg::*;
  import bf_recovery_pkg::*;
  import bf_table_test_pkg::*;
  import bf_sorted_test_pkg::*;

  localparam int HOST_ENTRY_MAX_W = (HOST_ENTRY_A_W > HOST_ENTRY_B_W) ? HOST_ENTRY_A_W : HOST_ENTRY_B_W;

  typedef enum int {
    ROUND_COMMIT,
    ROUND_MALFORMED,
    ROUND_COUNT,
    ROUND_DESCRIPTOR,
    ROUND_LOST_VOTE,
    ROUND_ACL_ERROR,
    ROUND_HOST_ERROR,
    ROUND_CARD_RESET,
    ROUND_SCRUB_DURING,
    ROUND_LOOKUP_ERROR_DURING
  } round_e;

  class bf_mixed_tests extends bf_sorted_tests;
    bit feed_paused[CARDS];
    int chassis;
    bit [BATCH_W-1:0] number;
    int route_changes;
    int rule_changes;

    function new(bf_card_agent cards[$], bf_fabric network, bf_backdoor tables, string name);
      super.new(cards, network, tables, name);
      route_changes = 20;
      rule_changes = 14;
      table_lead = 6000;
      lead = 6000;
    endfunction

    virtual task run_more();
      case (test_name)
        "mixed_churn": test_mixed_churn();
        default: super.run_more();
      endcase
    endtask

    // lookups at 15 in 16 on every card, held back on a card while its error counts are measured
    task feed_paced(int card);
      bf_card_agent a;
      a = agents[card];
      while (!feed_stop) begin
        request_t q;
        bf_tables t;
        int epoch;
        while ((a.requests.size() >= 16 || feed_paused[card]) && !feed_stop) @(negedge clock_if.clk);
        if (feed_stop) break;
        epoch = $urandom_range(1);
        t = a.model.tables[epoch];
        q = table_stim.random_request(t, lookup_vrfs, 1'b1);
        if ($urandom_range(99) < acl_steer_percent) q = steered_request(t, q);
        a.requests.push_back(q);
      end
    endtask

    task paced_traffic_on(int mask);
      feed_stop = 1'b0;
      for (int c = 0; c < card_count; c++) begin
        feed_paused[c] = 1'b0;
        if (mask[c]) begin
          fork
            automatic int card = c;
            feed_paced(card);
            tally_results(card);
          join_none
        end
      end
    endtask

    task pause_card(int card);
      feed_paused[card] = 1'b1;
      @(negedge clock_if.clk);
      agents[card].drain();
      repeat (64) @(negedge clock_if.clk);
    endtask

    function void resume_card(int card);
      feed_paused[card] = 1'b0;
    endfunction

    // batches
    function void insert_at_random(bf_batch b, bf_record r);
      int at;
      at = $urandom_range(b.records.size());
      b.records.insert(at, r);
    endfunction

    // tree and host routes, acl rules, ranges, descriptors, default actions, next hops and groups in one batch
    function bf_batch mixed_batch(bit [BATCH_W-1:0] batch_number);
      bf_card_model model;
      bf_batch routes;
      bf_batch rules;
      bf_batch b;
      int i;
      int j;
      model = agents[SUPERVISOR].model;
      routes = host_batch(model, route_changes, 45, batch_number);
      rules = acl_batch(model, rule_changes, 1'b0, batch_number);
      b = new(batch_number);
      i = 0;
      j = 0;
      while (i < routes.records.size() || j < rules.records.size()) begin
        if (j >= rules.records.size() || (i < routes.records.size() && $urandom_range(1) == 0))
          b.records.push_back(routes.records[i++]);
        else
          b.records.push_back(rules.records[j++]);
      end
      repeat ($urandom_range(3)) begin
        bf_record r;
        r = new(REC_NH_SET);
        r.nh_index = NH_W'($urandom_range(table_stim.nh_entries - 1));
        r.nh_data = $urandom;
        insert_at_random(b, r);
      end
      if ($urandom_range(1) == 0) insert_at_random(b, table_stim.random_group($urandom_range(table_stim.group_entries - 1)));
      b.fill_covers(model.shadow());
      return b;
    endfunction

    function bit touches_tuple(bf_batch b, int tuple);
      foreach (b.records[i])
        if ((b.records[i].kind == REC_ACL_ADD || b.records[i].kind == REC_ACL_DEL || b.records[i].kind == REC_TUPLE_SET) &&
            b.records[i].tuple == tuple)
          return 1'b1;
      return 1'b0;
    endfunction

    // every acl rule of the batch's tuples holds fewer than its limit, so one more add always fits
    function int acl_add_index(bf_batch b);
      bf_tables state;
      bf_record r;
      acl_key_s key;
      int tuples[$];
      foreach (b.records[i]) if (b.records[i].kind == REC_ACL_ADD) return i;
      state = after(agents[SUPERVISOR].model.shadow(), b);
      foreach (state.acl.rules[t]) if (state.acl.rules[t].size() < acl_stim.rule_limit) tuples.push_back(t);
      tuples.shuffle();
      foreach (tuples[k])
        if (acl_stim.random_key(state.acl, tuples[k], state, key)) begin
          r = acl_stim.rule_record(1'b1, tuples[k], key, table_stim.nh_entries, table_stim.group_entries);
          b.records.push_back(r);
          return b.records.size() - 1;
        end
      return -1;
    endfunction

    // full reload of a line card after its reset, acl state included
    function bf_batch mixed_reload(bf_tables state, bit [BATCH_W-1:0] batch_number);
      bf_batch b;
      bf_batch rules;
      b = reload_batch(state, batch_number);
      rules = new(batch_number);
      for (int side = 0; side < 2; side++)
        for (int n = 0; n < PORT_RANGES; n++) begin
          bf_record r;
          r = new(REC_RANGE_SET);
          r.range_side = side;
          r.range_number = n;
          r.range_low = state.acl.range_low[side][n];
          r.range_high = state.acl.range_high[side][n];
          rules.records.push_back(r);
        end
      for (int t = 0; t < TUPLES; t++) rules.records.push_back(acl_stim.tuple_record(t, state.acl.tuples[t]));
      begin
        bf_record r;
        r = new(REC_DEFAULT_SET);
        r.acl_action = state.acl.default_action;
        rules.records.push_back(r);
      end
      for (int t = 0; t < TUPLES; t++)
        for (int k = 0; k < state.acl.rules[t].size(); k++) begin
          bf_record r;
          r = new(REC_ACL_ADD);
          r.tuple = t;
          r.acl_key = state.acl.rules[t][k].key;
          r.rank = state.acl.rules[t][k].rank;
          r.acl_action = state.acl.rules[t][k].action;
          rules.records.push_back(r);
        end
      b.records = {rules.records, b.records};
      return b;
    endfunction

    // checks
    task audit_cards(int mask);
      for (int c = 0; c < card_count; c++) begin
        if (!mask[c]) continue;
        expect_table_counts(c);
        audit_batch(c);
      end
    endtask

    // after an abort, every card of the mask holds its epoch, free counts and table counts of before the batch
    task expect_restored(int mask, string when);
      bit [31:0] pools_after[POOL_LEVELS+1];
      bit [31:0] counts_after[2 + TUPLES / 2];
      for (int c = 0; c < card_count; c++) begin
        if (!mask[c]) continue;
        check(agents[c].model.active == epoch_before[c], $sformatf("card %0d %s: epoch changed", c, when));
        expect_table_counts(c);
        expect_pools(c, pools_before[c], when);
        read_counts(c, counts_after);
        foreach (counts_after[i])
          check(counts_after[i] == counts_before[c][i], $sformatf("card %0d %s: table count %0d reads %h, %h before the batch", c,
                                                                  when, i, counts_after[i], counts_before[c][i]));
      end
      check_epochs(mask);
    endtask

    function void abort_in_model(int mask, bit [31:0] outcome[CARDS], bit [BATCH_W-1:0] batch_number);
      for (int c = 0; c < card_count; c++)
        if (mask[c] && outcome[c][IRQ_ABORT]) agents[c].abort_delivered(batch_number);
    endfunction

    // lookups at the routes and rules of aborted batches, once a later batch is active, so a leftover in a shadow copy shows
    bf_batch discarded[$];

    task probe_discarded();
      for (int c = 0; c < card_count; c++) begin
        bf_card_agent a;
        a = agents[c];
        if (feed_paused[c]) continue;

        // the feeder is held meanwhile, because it would refill the request queue first in every cycle
        feed_paused[c] = 1'b1;
        foreach (discarded[n])
          foreach (discarded[n].records[i]) begin
            bf_record r;
            request_t q;
            bf_tables t;
            r = discarded[n].records[i];
            if (r.kind != REC_ROUTE_ADD && r.kind != REC_ACL_ADD) continue;
            t = a.model.tables[a.model.active];
            q = table_stim.random_request(t, lookup_vrfs, 1'b1);
            if (r.kind == REC_ROUTE_ADD) begin
              q.vrf = r.vrf;
              q.family = r.family;
              q.dst_addr = r.addr;
            end else begin
              acl_tuple_s d;

              // a key written under an earlier descriptor may hold a port above the last range label
              d = t.acl.tuples[r.tuple];
              if ((d.src_mode == ACL_PORT_RANGE && r.acl_key.src_port >= PORT_RANGES) ||
                  (d.dst_mode == ACL_PORT_RANGE && r.acl_key.dst_port >= PORT_RANGES))
                continue;
              q = acl_stim.request_for(t.acl, r.tuple, r.acl_key, q);
            end
            while (a.requests.size() >= 16) @(negedge clock_if.clk);
            a.requests.push_back(q);
            cover_hit("mixed_discarded_probed");
          end
        feed_paused[c] = 1'b0;
      end
      discarded.delete();
      step("aborted batches probed");
    endtask

    function void step(string what);
      note(what);
      $fflush();
    endfunction

    // rounds
    task commit_mixed();
      bf_batch b;
      b = mixed_batch(number++);
      commit_round(chassis, b, table_lead, 1'b1);
      step($sformatf("batch %0d committed", b.number));
      probe_discarded();
      audit_cards(chassis);
      step($sformatf("batch %0d audited", b.number));
    endtask

    task malformed_round();
      bf_batch b;
      bf_record r;
      int kind;
      int vrf_pick;
      b = mixed_batch(number++);
      kind = $urandom_range(2);
      if (kind == 0) begin
        // an acl add whose head gives two words
        r = new(REC_BATCH_END);
        r.raw_kind = REC_ACL_ADD;
        r.raw_words = 2;
      end else if (kind == 1) begin
        // an address bit set below the prefix length
        vrf_pick = $urandom_range(route_vrfs.size() - 1);
        r = table_stim.route_add(route4(route_vrfs[vrf_pick], 32'h0A00_0000, 24,
                                        $urandom_range(table_stim.nh_entries - 1)));
        r.addr[7:0] = 8'($urandom_range(255, 1));
      end else begin
        r = table_stim.random_group($urandom_range(table_stim.group_entries - 1));
        r.size = 0;
      end
      cover_hit($sformatf("mixed_malformed_%0d", kind));
      insert_at_random(b, r);
      note($sformatf("batch %0d: malformed record of kind %0d at a random place", b.number, kind));
      failing_round(chassis, b, FAIL_MALFORMED);
      discarded.push_back(b);
      audit_cards(chassis);
    endtask

    task count_round();
      bf_batch b;
      b = mixed_batch(number++);
      b.count_adjust = int'($urandom_range(2, 1)) * (($urandom_range(1) == 0) ? -1 : 1);
      note($sformatf("batch %0d: batch end count off by %0d", b.number, b.count_adjust));
      failing_round(chassis, b, FAIL_COUNT);
      discarded.push_back(b);
      audit_cards(chassis);
    endtask

    task descriptor_round();
      bf_batch b;
      bf_tables t;
      int held[$];
      int tuple;
      int pick;
      b = mixed_batch(number++);
      t = agents[SUPERVISOR].model.tables[agents[SUPERVISOR].model.active];
      foreach (t.acl.rules[n]) if (t.acl.rules[n].size() > 0) held.push_back(n);
      if (held.size() == 0) begin
        check(1'b0, "no tuple holds a rule for the descriptor change");
        return;
      end
      pick = $urandom_range(held.size() - 1);
      tuple = held[pick];
      insert_at_random(b, acl_stim.tuple_record(tuple, acl_stim.random_descriptor()));
      cover_hit("mixed_descriptor_change_refused");
      note($sformatf("batch %0d: descriptor change of tuple %0d, which holds %0d rules", b.number, tuple, t.acl.rules[tuple].size()));
      failing_round(chassis, b, FAIL_MALFORMED);
      discarded.push_back(b);
      audit_cards(chassis);
    endtask

    task lost_vote_round();
      bf_batch b;
      bit [31:0] outcome[CARDS];
      int muted;
      b = mixed_batch(number++);
      muted = $urandom_range(card_count - 1, 1);
      note_counts(chassis);
      deliver_batch(chassis, b, BATCH_PREPARED);
      fabric.mute_source = muted;
      fabric.mute_until = agents[SUPERVISOR].now + 6000;
      decide(chassis, chassis, b.number, 3000, outcome);
      expect_outcome(chassis, outcome, 1'b0, b.number);
      check(outcome[SUPERVISOR][IRQ_VOTE_TIMEOUT], $sformatf("no vote timeout with the vote of card %0d lost", muted));
      abort_in_model(chassis, outcome, b.number);
      discarded.push_back(b);
      settle(chassis, 200000);
      wait_coordinator_idle();
      fabric.mute_source = -1;
      agents[SUPERVISOR].reg_expect(REG_COORD_STATUS, (32'(b.number) << 16) | 32'h0000_00A0, 32'hFFFF_00B0,
                                    "COORD_STATUS after the vote timeout");
      expect_restored(chassis, $sformatf("after the vote timeout of batch %0d", b.number));
      check_protocol(chassis, "after the vote timeout");
      clear_irqs(chassis);
      audit_cards(chassis);
      note($sformatf("batch %0d aborted by the vote timeout of card %0d", b.number, muted));
    endtask

    // a double-bit error in a row that the batch's acl or host installer reads fails the batch on the supervisor alone
    task builder_error_round(bit host);
      bf_batch b;
      target_s target;
      bit [ECC_WORD_W-1:0] clean;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      bit [31:0] uncorr_before;
      bit [31:0] uncorr_after;
      int line_cards;
      string what;
      b = mixed_batch(number++);
      target = '{table_id: TABLE_CODE_ACL, level: 0, addr: 0, member: -1, way: 0, bucket: 0, tuple: 0, key: '{default: 0},
                 name: ""};
      if (host) begin
        prefix_s held[$];
        prefix_s p;
        int way;
        int bucket;
        int pick;

        // a new result for a route the card holds, so the installer reads the row found to hold it
        ecc_host = active_hosts(SUPERVISOR);
        ecc_tables = agents[SUPERVISOR].model.tables[agents[SUPERVISOR].model.active];
        foreach (ecc_tables.prefixes[i]) if (host_table(ecc_tables.prefixes[i]) != 0) held.push_back(ecc_tables.prefixes[i]);
        if (held.size() == 0) begin
          check(1'b0, $sformatf("no host route held for the row error of batch %0d", b.number));
          return;
        end
        pick = $urandom_range(held.size() - 1);
        p = held[pick];
        host_spot(ecc_host, p, way, bucket);
        if (way < 0) begin
          check(1'b0, $sformatf("host route %s not found in the supervisor's rows", prefix_text(p)));
          return;
        end
        p.ecmp = 1'b0;
        p.index = NH_W'($urandom_range(table_stim.nh_entries - 1));
        b.records.push_back(table_stim.route_add(p));
        target.table_id = host_table(p) == 2 ? TABLE_CODE_HOST_B : TABLE_CODE_HOST_A;
        target.way = way;
        target.bucket = bucket;
        target.addr = (way << 16) | bucket;
        what = $sformatf("host row %h of table %0d, read for %s", target.addr, target.table_id, prefix_text(p));
      end else begin
        bf_record r;
        int at;
        at = acl_add_index(b);
        if (at < 0) begin
          check(1'b0, $sformatf("batch %0d holds no acl add for the row error", b.number));
          return;
        end
        r = b.records[at];
        target.tuple = r.tuple;
        target.way = $urandom_range(1);
        target.key = r.acl_key;
        target.bucket = acl_bucket(r.acl_key, target.way);
        target.addr = acl_row_id(target.tuple, target.way, target.bucket);
        what = $sformatf("acl row %h, read by an add of tuple %0d", target.addr, target.tuple);
      end
      b.fill_covers(agents[SUPERVISOR].model.shadow());
      line_cards = chassis & ~(1 << SUPERVISOR);

      note_counts(chassis);
      pause_card(SUPERVISOR);
      agents[SUPERVISOR].reg_read(REG_UNCORR_COUNT, uncorr_before);
      agents[SUPERVISOR].reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_UNCORRECTABLE));
      inject(target, 2, clean);
      note($sformatf("batch %0d: double-bit error in %s", b.number, what));
      fork
        deliver_batch(line_cards, b, BATCH_PREPARED);
        deliver_batch(1 << SUPERVISOR, b, BATCH_FAILED);
      join
      agents[SUPERVISOR].reg_read(REG_BATCH_STATUS, status);
      check(status[7:4] == REASON_UNCORRECTABLE, $sformatf("supervisor: batch %0d failure reason %0d, expected %0d", b.number,
                                                            status[7:4], REASON_UNCORRECTABLE));
      decide(chassis, chassis, b.number, 400000, outcome);
      expect_outcome(chassis, outcome, 1'b0, b.number);
      agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, {16'(1 << SUPERVISOR), 16'(line_cards)}, 32'hFFFF_FFFF,
                                    "COORD_VOTES with the supervisor's NACK");
      abort_in_model(chassis, outcome, b.number);
      discarded.push_back(b);
      settle(chassis, 200000);
      agents[SUPERVISOR].wait_batch_state(BATCH_IDLE, 200000, status);
      agents[SUPERVISOR].reg_read(REG_UNCORR_COUNT, uncorr_after);
      check(uncorr_after - uncorr_before == 1, $sformatf("%s: UNCORR_COUNT rose by %0d over the failed batch, expected 1", what,
                                                         uncorr_after - uncorr_before));
      agents[SUPERVISOR].reg_expect(REG_UNCORR_WHERE, {4'(target.table_id), 28'(target.addr)}, 32'hFFFF_FFFF,
                                    $sformatf("UNCORR_WHERE after the failed batch, %s", what));
      agents[SUPERVISOR].reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_UNCORRECTABLE), 32'(1 << IRQ_UNCORRECTABLE),
                                    $sformatf("IRQ_STATUS uncorrectable after the failed batch, %s", what));
      restore(target, clean);
      expect_restored(chassis, $sformatf("after the abort of batch %0d", b.number));
      check_protocol(chassis, "after the uncorrectable row");
      wait_coordinator_idle();
      clear_irqs(chassis);
      resume_card(SUPERVISOR);
      cover_hit($sformatf("mixed_row_failed_batch_table_%0d", target.table_id));
      audit_cards(chassis);
    endtask

    // line card reset in mid-batch, vote timeout, held ABORT, then a full reload beside the next batch
    task card_reset_round();
      int victim;
      int others;
      int flips_before;
      bf_batch delta;
      bf_batch reload;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      bit [31:0] part_status;
      victim = $urandom_range(card_count - 1, 1);
      others = chassis & ~(1 << victim);
      delta = mixed_batch(number++);
      flips_before = agents[victim].flips;
      note_counts(others);
      fork
        deliver_batch(others, delta, BATCH_PREPARED);
        begin
          send_part(victim, delta, $urandom_range(90, 30));
          repeat ($urandom_range(300, 0)) @(negedge clock_if.clk);
          agents[victim].reg_read(REG_BATCH_STATUS, status);
          cover_hit($sformatf("mixed_reset_in_batch_state_%0d", status[2:0]));
          reset_card(victim);
        end
      join
      check_empty(victim);
      fabric.closed[victim] = 1'b0;
      note($sformatf("card %0d reset in batch %0d", victim, delta.number));

      decide(chassis, others, delta.number, 8000, outcome);
      expect_outcome(others, outcome, 1'b0, delta.number);
      if (COORD_EN) check(outcome[SUPERVISOR][IRQ_VOTE_TIMEOUT], "no vote timeout with a card reset in mid-batch");
      abort_in_model(others, outcome, delta.number);
      discarded.push_back(delta);
      settle(chassis, 400000);
      begin
        int n;
        n = 0;
        while (agents[victim].model.part.errors + agents[victim].model.part.holds == 0 && n < 100000) begin
          @(negedge clock_if.clk);
          n++;
        end
        check(n < 100000, $sformatf("model: card %0d saw no decision for batch %0d after its reset", victim, delta.number));
        repeat (200) @(negedge clock_if.clk);
      end
      agents[victim].reg_read(REG_IRQ_STATUS, status);
      agents[victim].reg_read(REG_PART_STATUS, part_status);
      check(agents[victim].flips == flips_before, $sformatf("card %0d activated batch %0d after its reset", victim, delta.number));
      check(status[IRQ_COMMIT] == 1'b0 && status[IRQ_ABORT] == 1'b0,
            $sformatf("card %0d: IRQ_STATUS %h, a decision for a lost batch took effect", victim, status));
      check(part_status[6] == agents[victim].model.part.held,
            $sformatf("card %0d: PART_STATUS %h, the model %s an ABORT", victim, part_status,
                      agents[victim].model.part.held ? "holds" : "holds no"));
      expect_restored(others, $sformatf("after the abort of batch %0d", delta.number));
      check_protocol(chassis, "after the reset card's abort");
      wait_coordinator_idle();
      clear_irqs(chassis);

      delta = mixed_batch(number++);
      reload = mixed_reload(after(agents[SUPERVISOR].model.shadow(), delta), delta.number);
      fork
        deliver_batch(others, delta, BATCH_PREPARED);
        deliver_batch(1 << victim, reload, BATCH_PREPARED);
      join
      coordinate(chassis, delta.number, table_lead, 400000, 600000, outcome);
      expect_outcome(chassis, outcome, 1'b1, delta.number);
      settle(chassis, 400000);
      check(agents[victim].flip_edge == agents[SUPERVISOR].flip_edge,
            $sformatf("card %0d activated its reload at edge %0d, the supervisor at %0d", victim, agents[victim].flip_edge,
                      agents[SUPERVISOR].flip_edge));
      same_tables(victim, SUPERVISOR);
      check_epochs(chassis);
      check_protocol(chassis, "after the reload");
      clear_irqs(chassis);
      audit_cards(chassis);
      note($sformatf("card %0d reloaded with %0d records in batch %0d", victim, reload.records.size(), delta.number));
    endtask

    // tree image of the active epoch read from the card, for the paths of lookups
    function bf_tree_image active_image(int card);
      bf_tree_image image;
      bit epoch;
      image = new();
      epoch = agents[card].model.active;
      for (int v = 0; v < (1 << VRF_IDX_W); v++)
        for (int f = 0; f < (IPV6_EN ? 2 : 1); f++) begin
          int levels[$];
          int addrs[$];
          int height;
          levels.push_back(0);
          addrs.push_back(bf_tree_image::root_addr(epoch, v, f[0]));
          height = 0;
          while (levels.size() > 0) begin
            bit [NODE_CODE_W-1:0] code;
            node_t node;
            int level;
            int addr;
            int next;
            level = levels.pop_back();
            addr = addrs.pop_back();
            backdoor.node(card, level, addr, 1'b0, code);
            if (node_decode(code, node) >= 2) begin
              check(1'b0, $sformatf("card %0d: uncorrectable node %0d of level %0d before an error trial", card, addr, level));
              continue;
            end
            image.nodes[bf_tree_image::node_key(level, addr)] = node;
            if (level == 0) height = node.header.height;
            if (level == POOL_LEVELS || (level == 0 && height == 0)) continue;
            next = (level == 0) ? (LEVELS - height) : (level + 1);
            for (int i = 0; i <= int'(node.header.count); i++) begin
              levels.push_back(next);
              addrs.push_back(int'(node.child[i]));
            end
          end
        end
      return image;
    endfunction

    // host routes where the card holds them, entries valid in either epoch
    function bf_host_image active_hosts(int card);
      bf_host_image image;
      image = new();
      for (int table_b = 0; table_b < 2; table_b++)
        for (int w = 0; w < HOST_WAYS; w++)
          for (int b = 0; b < (table_b ? HOST_B_BUCKETS : HOST_A_BUCKETS); b++) begin
            bit [HOST_CODE_W-1:0] code;
            bit [HOST_CODE_W-1:0] row;
            int row_w;
            int entry_w;
            int key_w;
            int used;
            backdoor.host(card, table_b[0], w, b, 1'b0, code);
            row_w = table_b ? HOST_B_ROW_W : HOST_A_ROW_W;
            entry_w = table_b ? HOST_ENTRY_B_W : HOST_ENTRY_A_W;
            key_w = table_b ? HOST_B_KEY_W : HOST_A_KEY_W;
            row = '0;
            for (int g = 0; g < (row_w + 63) / 64; g++) begin
              bit [63:0] data;
              void'(secded_decode(code[72*g+:72], 64, data));
              row[64*g+:64] = data;
            end
            used = 0;
            for (int e = 0; e < HOST_ENTRIES; e++) begin
              bit [HOST_ENTRY_MAX_W-1:0] entry;
              entry = HOST_ENTRY_MAX_W'(row >> (e * entry_w));
              if (!entry[key_w + HOST_HALF_W - 1] && !entry[key_w + 2 * HOST_HALF_W - 1]) continue;
              if (table_b) image.rows_b[w][b][used*HOST_ENTRY_B_W+:HOST_ENTRY_B_W] = entry[HOST_ENTRY_B_W-1:0];
              else image.rows_a[w][b][used*HOST_ENTRY_A_W+:HOST_ENTRY_A_W] = entry[HOST_ENTRY_A_W-1:0];
              used++;
            end
            if (table_b) image.used_b[w][b] = used;
            else image.used_a[w][b] = used;
          end
      return image;
    endfunction

    // the supervisor's active tables, as the error trials of the table tests read them
    function void trial_state();
      bf_card_model model;
      model = agents[SUPERVISOR].model;
      ecc_image = active_image(SUPERVISOR);
      ecc_tables = model.tables[model.active].copy();
      ecc_host = active_hosts(SUPERVISOR);
      model.image = ecc_image;
    endfunction

    function target_s named(target_s target, string when);
      target.name = $sformatf("%s, table %0d address %h", when, target.table_id, target.addr);
      return target;
    endfunction

    // single- and double-bit errors under lookups of the supervisor, between batches, the tables taken in turn
    int trial_tables[$];

    task lookup_error_trials(int picks);
      pause_card(SUPERVISOR);
      trial_state();
      for (int n = 0; n < picks; n++) begin
        int table_id;
        if (trial_tables.size() == 0) begin
          trial_tables = '{0, POOL_LEVELS, TABLE_CODE_GROUP, TABLE_CODE_NH, TABLE_CODE_HOST_A, TABLE_CODE_HOST_B, TABLE_CODE_ACL};
          for (int l = 1; l < POOL_LEVELS; l++)
            foreach (ecc_image.nodes[key])
              if (int'(key >> 32) == l) begin
                trial_tables.push_back(l);
                break;
              end
          trial_tables.shuffle();
        end
        table_id = trial_tables.pop_front();
        for (int bits = 1; bits <= 2; bits++) begin
          target_s target;
          target = pick_target(table_id);
          if (target.table_id < 0) continue;
          target = named(target, "between batches");
          ecc_trial(target, bits, 60);
          step($sformatf("trial of %s, %0d-bit error", target.name, bits));
        end
      end
      agents[SUPERVISOR].model.image = null;
      resume_card(SUPERVISOR);
    endtask

    // a single-bit error that the scrubbers must count once and write back, with the batch given running meanwhile
    task scrub_check(target_s target, bf_batch b);
      bf_card_agent a;
      bit [ECC_WORD_W-1:0] clean;
      bit [ECC_WORD_W-1:0] now_code;
      bit [31:0] corr_before;
      bit [31:0] corr_after;
      bit [31:0] passes;
      bit [31:0] passes_start;
      a = agents[SUPERVISOR];
      pause_card(SUPERVISOR);
      a.reg_read(REG_CORR_COUNT, corr_before);
      inject(target, 1, clean);
      a.reg_read(REG_SCRUB_PASSES, passes_start);
      a.reg_write(REG_SCRUB, 32'h1);
      if (b != null) begin
        commit_round(chassis, b, table_lead, 1'b1);
        audit_cards(chassis & ~(1 << SUPERVISOR));
      end
      for (int n = 0; n < 1500; n++) begin
        a.reg_read(REG_SCRUB_PASSES, passes);
        if (passes - passes_start >= 2) break;
        a.wait_cycles(64);
      end
      a.reg_write(REG_SCRUB, 32'h0);
      check(passes - passes_start >= 2, $sformatf("%s: the scrubber did not finish two passes", target.name));
      a.reg_read(REG_CORR_COUNT, corr_after);
      check(corr_after - corr_before == 1, $sformatf("%s: CORR_COUNT rose by %0d under the scrubber, expected 1", target.name,
                                                     corr_after - corr_before));
      a.reg_expect(REG_CORR_WHERE, {4'(target.table_id), 28'(target.addr)}, 32'hFFFF_FFFF,
                   $sformatf("CORR_WHERE after the scrubber, %s", target.name));
      stored_word(target, now_code);
      check(now_code == clean, $sformatf("%s: the scrubber did not write the corrected word back", target.name));
      if (now_code == clean) cover_hit($sformatf("mixed_scrub_write_back_%s_table_%0d", b == null ? "between" : "during",
                                                 target.table_id));
      restore(target, clean);
      resume_card(SUPERVISOR);
      if (b != null) audit_cards(1 << SUPERVISOR);
    endtask

    // one single-bit error in a root slot, a leaf, a row of each host table and an acl row, all scrubbed in the same passes
    task scrub_between();
      target_s targets[$];
      bit [ECC_WORD_W-1:0] clean[$];
      bit [31:0] wheres[$];
      bit [31:0] corr_before;
      bit [31:0] corr_after;
      bit [31:0] where;
      bit [31:0] passes;
      bit [31:0] passes_start;
      int tables[$];
      bf_card_agent a;
      a = agents[SUPERVISOR];
      pause_card(SUPERVISOR);
      trial_state();
      tables = '{0, POOL_LEVELS, TABLE_CODE_HOST_A, TABLE_CODE_HOST_B, TABLE_CODE_ACL};
      foreach (tables[i]) begin
        target_s target;
        target = pick_target(tables[i]);
        if (target.table_id < 0) continue;
        targets.push_back(named(target, "scrubbed between batches"));
      end
      agents[SUPERVISOR].model.image = null;
      a.reg_read(REG_CORR_COUNT, corr_before);
      foreach (targets[i]) begin
        bit [ECC_WORD_W-1:0] word;
        inject(targets[i], 1, word);
        clean.push_back(word);
        wheres.push_back({4'(targets[i].table_id), 28'(targets[i].addr)});
      end
      a.reg_read(REG_SCRUB_PASSES, passes_start);
      a.reg_write(REG_SCRUB, 32'h1);
      for (int n = 0; n < 1500; n++) begin
        a.reg_read(REG_SCRUB_PASSES, passes);
        if (passes - passes_start >= 2) break;
        a.wait_cycles(64);
      end
      a.reg_write(REG_SCRUB, 32'h0);
      step($sformatf("SCRUB_PASSES from %0d to %0d", passes_start, passes));
      check(passes - passes_start >= 2, "the scrubbers did not finish two passes between batches");
      a.reg_read(REG_CORR_COUNT, corr_after);
      check(corr_after - corr_before == 32'(targets.size()),
            $sformatf("CORR_COUNT rose by %0d under the scrubbers, expected %0d, one for each damaged word", corr_after - corr_before,
                      targets.size()));
      a.reg_read(REG_CORR_WHERE, where);
      check(where inside {wheres}, $sformatf("CORR_WHERE %h names none of the %0d scrubbed words", where, targets.size()));
      foreach (targets[i]) begin
        bit [ECC_WORD_W-1:0] now_code;
        stored_word(targets[i], now_code);
        check(now_code == clean[i], $sformatf("%s: the scrubber did not write the corrected word back", targets[i].name));
        if (now_code == clean[i]) cover_hit($sformatf("mixed_scrub_write_back_between_table_%0d", targets[i].table_id));
        restore(targets[i], clean[i]);
      end
      resume_card(SUPERVISOR);
    endtask

    // a row of a tuple that the batch leaves alone, so only the acl scrubber reads it while the batch is open
    task scrub_during_round();
      bf_batch b;
      target_s target;
      int quiet[$];
      int pick;
      b = mixed_batch(number++);
      for (int t = 0; t < TUPLES; t++) if (!touches_tuple(b, t)) quiet.push_back(t);
      if (quiet.size() == 0) begin
        commit_round(chassis, b, table_lead, 1'b1);
        audit_cards(chassis);
        return;
      end
      target = '{table_id: TABLE_CODE_ACL, level: 0, addr: 0, member: -1, way: 0, bucket: 0, tuple: 0, key: '{default: 0},
                 name: ""};
      pick = $urandom_range(quiet.size() - 1);
      target.tuple = quiet[pick];
      target.way = $urandom_range(1);
      target.bucket = $urandom_range(ACL_BUCKETS - 1);
      target.addr = acl_row_id(target.tuple, target.way, target.bucket);
      scrub_check(named(target, $sformatf("scrubbed during batch %0d", b.number)), b);
    endtask

    // an error under lookups of the supervisor while its builder runs a batch that cannot read the word
    task lookup_error_during_round();
      bf_batch b;
      target_s target;
      int bits;
      b = mixed_batch(number++);
      bits = $urandom_range(2, 1);
      pause_card(SUPERVISOR);
      trial_state();
      target.table_id = -1;
      if ($urandom_range(1) == 0)
        for (int tries = 0; tries < 20; tries++) begin
          target = pick_target(TABLE_CODE_ACL);
          if (target.table_id < 0 || !touches_tuple(b, target.tuple)) break;
          target.table_id = -1;
        end
      if (target.table_id < 0) target = pick_target(TABLE_CODE_NH);
      fork
        deliver_batch(chassis, b, BATCH_PREPARED);
        if (target.table_id >= 0) ecc_trial(named(target, $sformatf("during batch %0d", b.number)), bits, 120);
      join
      agents[SUPERVISOR].model.image = null;
      resume_card(SUPERVISOR);
      if (target.table_id >= 0) cover_hit($sformatf("mixed_error_during_batch_table_%0d", target.table_id));
      begin
        bit [31:0] outcome[CARDS];
        coordinate(chassis, b.number, table_lead, 400000, 600000, outcome);
        expect_outcome(chassis, outcome, 1'b1, b.number);
        settle(chassis, 400000);
        check_epochs(chassis);
        clear_irqs(chassis);
      end
      audit_cards(chassis);
    endtask

    task test_mixed_churn();
      round_e schedule[$];
      round_e specials[$];
      int rounds;
      int loss;
      bit scrubbed;
      int wanted[$];
      bit table_rounds;
      bit chassis_rounds;

      // one card takes the rounds of the tables, five cards with +chassis_rounds the lost vote and the line card reset, and
      // five cards without it every round
      chassis_rounds = card_count > 1;
      table_rounds = card_count == 1 || !$test$plusargs("chassis_rounds");
      if ($test$plusargs("chassis_rounds") && card_count < 5) begin
        check(1'b0, "mixed_churn +chassis_rounds needs the five-card testbench");
        return;
      end
      if (!ACL_EN || !HOST_EN) begin
        check(1'b0, "mixed_churn needs a build with host tables and the acl stage");
        return;
      end
      chassis = (1 << card_count) - 1;

      // the log is flushed now and then, so a long run shows how far it got
      fork
        forever begin
          repeat (4000) @(negedge clock_if.clk);
          $fflush();
        end
      join_none
      // a floor for every card, lower for the five rounds of +chassis_rounds
      min_results = (table_rounds ? 20000 : 5000) * card_count;
      if ($value$plusargs("fabric_loss=%d", loss)) begin
        fabric.drop_percent = loss;
        fabric.duplicate_percent = loss;
        fabric.max_delay = 200;
      end
      start(card_count);
      acl_steer_percent = 40;
      agents[SUPERVISOR].reg_write(REG_SCRUB, 32'h0);
      agents[SUPERVISOR].reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_UNCORRECTABLE));
      paced_traffic_on(chassis);
      commit_round(chassis, acl_setup_batch(16'd1), table_lead, 1'b1);
      number = 2;

      // one tree of each family grows past its root, so that leaves of level 5 are read
      begin
        bf_batch b;
        b = mixed_batch(number++);
        for (int f = 0; f < 2; f++)
          for (int n = 0; n < 30; n++) begin
            prefix_s p;
            p = table_stim.random_prefix(VRF_W'(route_vrfs[f]), f[0], table_stim.group_entries);
            if (host_table(p) == 0) b.records.push_back(table_stim.route_add(p));
          end
        b.fill_covers(agents[SUPERVISOR].model.shadow());
        commit_round(chassis, b, table_lead, 1'b1);
        audit_cards(chassis);
      end

      if (table_rounds)
        specials = '{ROUND_MALFORMED, ROUND_COUNT, ROUND_DESCRIPTOR, ROUND_ACL_ERROR, ROUND_HOST_ERROR, ROUND_SCRUB_DURING,
                     ROUND_LOOKUP_ERROR_DURING};
      if (chassis_rounds) specials = {specials, ROUND_LOST_VOTE, ROUND_CARD_RESET};
      specials.shuffle();
      foreach (specials[i]) begin
        schedule.push_back(specials[i]);
        if (i % 2 == 1 || i == specials.size() - 1) schedule.push_back(ROUND_COMMIT);
      end
      if (!$value$plusargs("rounds=%d", rounds)) rounds = schedule.size();
      scrubbed = 1'b0;
      wanted = '{0, POOL_LEVELS, TABLE_CODE_GROUP, TABLE_CODE_NH, TABLE_CODE_HOST_A, TABLE_CODE_HOST_B, TABLE_CODE_ACL};

      for (int i = 0; i < rounds && i < schedule.size(); i++) begin
        step($sformatf("round %0d: %s from batch %0d", i, schedule[i].name(), number));
        case (schedule[i])
          ROUND_COMMIT: begin
            commit_mixed();
            lookup_error_trials(3);
            if (!scrubbed) scrub_between();
            scrubbed = 1'b1;
          end
          ROUND_MALFORMED: malformed_round();
          ROUND_COUNT: count_round();
          ROUND_DESCRIPTOR: descriptor_round();
          ROUND_LOST_VOTE: lost_vote_round();
          ROUND_ACL_ERROR: builder_error_round(1'b0);
          ROUND_HOST_ERROR: builder_error_round(1'b1);
          ROUND_CARD_RESET: card_reset_round();
          ROUND_SCRUB_DURING: scrub_during_round();
          default: lookup_error_during_round();
        endcase
      end
      traffic_off(chassis);

      // no error was placed in a line card, whose scrubbers ran throughout
      for (int c = 1; c < card_count; c++) begin
        bit [31:0] passes;
        agents[c].reg_expect(REG_CORR_COUNT, 32'h0, 32'hFFFF_FFFF, $sformatf("CORR_COUNT of line card %0d", c));
        agents[c].reg_expect(REG_UNCORR_COUNT, 32'h0, 32'hFFFF_FFFF, $sformatf("UNCORR_COUNT of line card %0d", c));
        agents[c].reg_read(REG_SCRUB_PASSES, passes);
        check(passes > 0, $sformatf("line card %0d: SCRUB_PASSES is 0, its scrubbers never finished a pass", c));
      end
      if (rounds >= schedule.size() && chassis_rounds) check(cover_count("line_card_reset_alone") == 1, "no line card was reset");
      if (rounds >= schedule.size() && table_rounds) begin
        for (int source = 1; source <= 3; source++)
          check(cover_count($sformatf("result_source_%0d", source)) >= 100,
                $sformatf("only %0d results from route source %0d", cover_count($sformatf("result_source_%0d", source)), source));
        for (int action = 0; action < 3; action++)
          check(cover_count($sformatf("result_acl_action_%0d", action)) >= 100,
                $sformatf("only %0d results with ACL action %0d", cover_count($sformatf("result_acl_action_%0d", action)), action));
        check(cover_count($sformatf("mixed_row_failed_batch_table_%0d", TABLE_CODE_ACL)) == 1, "the acl row error round did not end");
        check(cover_count($sformatf("mixed_row_failed_batch_table_%0d", TABLE_CODE_HOST_A)) +
              cover_count($sformatf("mixed_row_failed_batch_table_%0d", TABLE_CODE_HOST_B)) == 1, "the host row error round did not end");
        foreach (wanted[i])
          check(cover_count($sformatf("ecc_2_bit_table_%0d", wanted[i])) > 0,
                $sformatf("no lookup met a double-bit error in table %0d", wanted[i]));
      end
    endtask
  endclass

endpackage
