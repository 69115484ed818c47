package bf_recovery_pkg;
  import bf_pkg::*;
  import bf_model_pkg::*;
  import bf_tb_stim_pkg::*;
  import bf_tb_pkg::*;
  import bf_test_pkg::*;
  import bf_update_test_pkg::*;

  class bf_recovery_tests extends bf_update_tests;
    bf_stimulus stim;
    int vrfs[$];
    int request_vrfs[$];
    longint lead;
    int all_cards;

    function new(bf_card_agent cards[$], bf_fabric network, bf_backdoor tables, string name);
      super.new(cards, network, tables, name);
      lead = 12000;
    endfunction

    virtual task run_more();
      case (test_name)
        "card_reset": test_card_reset();
        "nack_pool": test_nack_pool();
        "stale_commit": test_stale_commit();
        "partial_commit": test_partial_commit();
        "first_cycle_after_reset": test_first_cycle_after_reset();
        "silent_card": test_silent_card();
        "armed_prepare": test_armed_prepare(1'b0);
        "armed_prepare_queued": test_armed_prepare(1'b1);
        "lossy_commit": test_lossy_commit();
        "armed_abort": test_armed_abort();
        default: super.run_more();
      endcase
    endtask

    // chassis up with two batches
    // routes stay in three VRFs, so that a full reload with every next hop and group fits the touched-entry log
    task chassis_start();
      int unused[$];
      int loss;
      all_cards = (1 << card_count) - 1;
      if ($value$plusargs("fabric_loss=%d", loss)) begin
        fabric.drop_percent = loss;
        fabric.duplicate_percent = loss;
        fabric.max_delay = 200;
      end
      stim = front_door_stimulus();
      start_cards(card_count, 1'b1);
      tables_vrfs(unused, request_vrfs);
      vrfs = '{0, 1, 2};
      traffic_on(all_cards, stim, request_vrfs);
      commit_round(all_cards, first_batch(stim, 16'd1), lead, 1'b1);
      commit_round(all_cards, stim.random_batch(agents[1].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd2),
                   lead, 1'b1);
    endtask

    // reset alone, fabric closed until the caller reopens it
    task reset_card(int card);
      bf_card_agent a;
      a = agents[card];
      fabric.closed[card] = 1'b1;
      @(negedge clock_if.clk);
      a.vif.rst_n = 1'b0;
      repeat ($urandom_range(6, 2)) @(negedge clock_if.clk);
      a.vif.rst_n = 1'b1;
      a.reg_write(REG_CARD, 32'(card));
      a.reg_write(REG_LINK_TIMEOUT, 32'd1500);
      a.wait_ready();
      cover_hit(card == SUPERVISOR ? "supervisor_reset_alone" : "line_card_reset_alone");
    endtask

    task check_empty(int card);
      bf_card_agent a;
      a = agents[card];
      a.reg_expect(REG_STATUS, 32'h1, 32'h3, "STATUS after reset");
      a.reg_expect(REG_BATCH_STATUS, 32'h0, 32'hFFFF_FFFF, "BATCH_STATUS after reset");
      a.reg_expect(REG_CQ_FREE, 32'(CQ_DEPTH), 32'hFFFF_FFFF, "CQ_FREE after reset");
      a.reg_expect(REG_PART_STATUS, 32'h0, 32'hFFFF_FFFF, "PART_STATUS after reset");
      a.reg_expect(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after reset");
      for (int l = 1; l <= POOL_LEVELS; l++)
        a.reg_expect(REG_POOL_FREE1 + 16'(4 * (l - 1)), 32'(level_nodes(l)), 32'hFFFF_FFFF,
                     $sformatf("POOL_FREE%0d after reset", l));
    endtask

    // batch cut short
    task send_part(int card, bf_batch b, int percent);
      bit [31:0] words[$];
      bit [31:0] head[$];
      agents[card].open_or_queue(b);
      b.encode(words);
      for (int i = 0; i < (words.size() * percent) / 100; i++) head.push_back(words[i]);
      agents[card].write_words(head);
    endtask

    task send_all(int mask, bf_batch b);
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
    endtask

    function bf_batch renumber(bf_batch b, bit [BATCH_W-1:0] number);
      bf_batch copy;
      copy = new(number);
      copy.records = b.records;
      return copy;
    endfunction

    function bf_tables after(bf_tables shadow, bf_batch b);
      bf_tables t;
      t = shadow.copy();
      b.apply(t);
      return t;
    endfunction

    // full reload of a state
    function bf_batch reload_batch(bf_tables state, bit [BATCH_W-1:0] number);
      bf_batch b;
      b = new(number);
      foreach (state.nh[i]) begin
        bf_record r;
        r = new(REC_NH_SET);
        r.nh_index = NH_W'(i);
        r.nh_data = state.nh[i];
        b.records.push_back(r);
      end
      foreach (state.groups[g]) begin
        bf_record r;
        r = new(REC_GROUP_SET);
        r.group = GROUP_W'(g);
        r.size = int'(state.groups[g].size);
        r.members = state.groups[g].members;
        b.records.push_back(r);
      end
      foreach (state.prefixes[i]) b.records.push_back(stim.route_add(state.prefixes[i]));
      return b;
    endfunction

    function void same_tables(int card, int other);
      bf_tables mine;
      bf_tables theirs;
      mine = agents[card].model.tables[agents[card].model.active];
      theirs = agents[other].model.tables[agents[other].model.active];
      check(mine.prefixes.size() == theirs.prefixes.size(),
            $sformatf("model: card %0d holds %0d routes, card %0d %0d", card, mine.prefixes.size(), other,
                      theirs.prefixes.size()));
      foreach (theirs.prefixes[i]) begin
        prefix_s p;
        p = theirs.prefixes[i];
        check(mine.find(p.vrf, p.family, p.addr, p.len) >= 0,
              $sformatf("model: card %0d lacks %s after its reload", card, prefix_text(p)));
      end
    endfunction

    task start_commit(int mask, bit [BATCH_W-1:0] number, int timeout_cycles);
      bf_card_agent s;
      s = agents[SUPERVISOR];
      fabric.clear_decisions();
      s.reg_write(REG_COORD_BATCH, 32'(number));
      s.reg_write(REG_COORD_MASK, 32'(mask));
      s.reg_write(REG_COORD_TIMEOUT, 32'(timeout_cycles));
      s.reg_write(REG_COORD_LEAD_LO, lead[31:0]);
      s.reg_write(REG_COORD_LEAD_HI, lead[63:32]);
      s.reg_write(REG_COORD_START, 32'd1);
    endtask

    // decision awaited on some cards
    task decide(int mask, int wait_mask, bit [BATCH_W-1:0] number, int timeout_cycles, output bit [31:0] outcome[CARDS]);
      int limit;
      limit = 600000;
      for (int c = 0; c < CARDS; c++) outcome[c] = '0;
      if (!COORD_EN) begin
        decision_e decision;
        fabric.clear_decisions();
        if (fabric.coordinator == null) begin
          fabric.coordinator = new(fabric, CARDS - 1);
          fabric.coordinator_number = CARDS - 1;
          fork
            fabric.coordinator.run(clock_if, agents[0]);
          join_none
        end
        fabric.coordinator.commit(clock_if, agents[0], number, mask, timeout_cycles, lead, limit, decision);
      end else begin
        longint unsigned start_time;
        start_time = chassis_time_at(agents[SUPERVISOR].now);
        start_commit(mask, number, timeout_cycles);
        if (mask[SUPERVISOR] && wait_mask[SUPERVISOR]) watch_own_commit(number, lead, start_time, limit);
      end
      for (int c = 0; c < card_count; c++) begin
        if (wait_mask[c]) begin
          agents[c].wait_irq((1 << IRQ_COMMIT) | (1 << IRQ_ABORT), limit, outcome[c]);
          check((outcome[c] & ((1 << IRQ_COMMIT) | (1 << IRQ_ABORT))) != 0,
                $sformatf("card %0d: batch %0d neither committed nor aborted", c, number));
        end
      end
    endtask

    task expect_outcome(int mask, bit [31:0] outcome[CARDS], bit commit, bit [BATCH_W-1:0] number);
      for (int c = 0; c < card_count; c++)
        if (mask[c])
          check(outcome[c][commit ? IRQ_COMMIT : IRQ_ABORT] && !outcome[c][commit ? IRQ_ABORT : IRQ_COMMIT],
                $sformatf("card %0d: batch %0d outcome %h, expected %s", c, number, outcome[c], commit ? "commit" : "abort"));
    endtask

    // protocol errors against the model
    // the supervisor's own decisions take the internal path, which the model does not see
    task check_protocol(int mask, string when);
      for (int c = 0; c < card_count; c++) begin
        bit [31:0] status;
        if (!mask[c] || (COORD_EN && c == SUPERVISOR)) continue;
        agents[c].reg_read(REG_IRQ_STATUS, status);
        check(status[IRQ_PROTOCOL] == (agents[c].model.part.errors > 0),
              $sformatf("card %0d %s: protocol-error interrupt %0d, the model counts %0d decisions for a batch the card does not hold",
                        c, when, status[IRQ_PROTOCOL], agents[c].model.part.errors));
        if (status[IRQ_PROTOCOL]) agents[c].reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_PROTOCOL));
      end
    endtask

    task read_pools(int card, output bit [31:0] pools[POOL_LEVELS+1]);
      pools[0] = '0;
      for (int l = 1; l <= POOL_LEVELS; l++) agents[card].reg_read(REG_POOL_FREE1 + 16'(4 * (l - 1)), pools[l]);
    endtask

    // freed nodes return after the replay, so the counts are polled
    task expect_pools(int card, bit [31:0] expected[POOL_LEVELS+1], string when);
      bit [31:0] now_free[POOL_LEVELS+1];
      bit equal;
      bit [31:0] status;
      agents[card].wait_batch_state(BATCH_IDLE, 200000, status);
      for (int n = 0; n < 100; n++) begin
        read_pools(card, now_free);
        equal = 1'b1;
        for (int l = 1; l <= POOL_LEVELS; l++) if (now_free[l] != expected[l]) equal = 1'b0;
        if (equal) break;
        agents[card].wait_cycles(500);
      end
      for (int l = 1; l <= POOL_LEVELS; l++)
        check(now_free[l] == expected[l], $sformatf("card %0d %s: POOL_FREE%0d %0d, expected %0d", card, when, l, now_free[l],
                                                    expected[l]));
    endtask

    task wait_coordinator_idle();
      bit [31:0] status;
      if (!COORD_EN) return;
      for (int n = 0; n < 2000; n++) begin
        agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
        if (status[2:0] == 3'd0) break;
        agents[SUPERVISOR].wait_cycles(64);
      end
      check(status[2:0] == 3'd0, $sformatf("coordinator state %0d long after its decision", status[2:0]));
    endtask

    // line card reset in mid-batch
    task test_card_reset();
      int victim;
      int others;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      bit [31:0] part_status;
      victim = 2;
      min_results = 40000;
      chassis_start();
      others = all_cards & ~(1 << victim);

      for (int round = 0; round < 2; round++) begin
        bit [BATCH_W-1:0] number;
        bf_batch delta;
        bf_batch reload;
        int flips_before;
        number = 16'(3 + 2 * round);
        delta = stim.random_batch(agents[1].model.shadow(), vrfs, 25, stim.group_entries, IPV6_EN, number);
        flips_before = agents[victim].flips;
        if (round == 0) begin
          fork
            deliver_batch(others, delta, BATCH_PREPARED);
            begin
              send_part(victim, delta, $urandom_range(90, 30));
              repeat ($urandom_range(300, 0)) @(negedge clock_if.clk);
              agents[victim].reg_read(REG_BATCH_STATUS, status);
              cover_hit($sformatf("card_reset_in_batch_state_%0d", status[2:0]));
              if (agents[victim].expected.size() > 0) cover_hit("card_reset_with_lookups_in_flight");
              reset_card(victim);
            end
          join
          check_empty(victim);
          fabric.closed[victim] = 1'b0;

          note("line card reset with its batch queued or being built");
          // vote timeout aborts everywhere
          decide(all_cards, others, number, 8000, outcome);
          expect_outcome(others, outcome, 1'b0, number);
          if (COORD_EN) check(outcome[SUPERVISOR][IRQ_VOTE_TIMEOUT], "no vote timeout with a card reset in mid-batch");
        end else begin
          deliver_batch(all_cards, delta, BATCH_PREPARED);
          fabric.clear_decisions();
          fabric.mute_source = 3;
          fabric.mute_until = 64'h7FFF_FFFF_FFFF_FFFF;
          fork
            decide(all_cards, others, number, 400000, outcome);
            begin
              int n;
              n = 0;
              while (fabric.votes_yes[victim] == 0 && n < 200000) begin
                @(negedge clock_if.clk);
                n++;
              end
              check(fabric.votes_yes[victim] > 0, $sformatf("card %0d never voted on batch %0d", victim, number));
              repeat (fabric.max_delay + 50) @(negedge clock_if.clk);
              if (agents[victim].expected.size() > 0) cover_hit("card_reset_with_lookups_in_flight");
              reset_card(victim);
              check_empty(victim);
              fabric.closed[victim] = 1'b0;
              fabric.mute_source = -1;
            end
          join

          note("line card reset between its vote and the decision");
          // commit without the reset card
          expect_outcome(others, outcome, 1'b1, number);
        end
        settle(all_cards, 400000);

        // ABORT held, COMMIT refused
        begin
          int n;
          n = 0;
          while (agents[victim].model.part.errors + agents[victim].model.part.holds == 0 && n < 100000) begin
            @(negedge clock_if.clk);
            n++;
          end
          check(n < 100000, $sformatf("model: card %0d saw no decision for batch %0d after its reset", victim, number));
          repeat (200) @(negedge clock_if.clk);
        end
        agents[victim].reg_read(REG_IRQ_STATUS, status);
        agents[victim].reg_read(REG_PART_STATUS, part_status);
        check(agents[victim].flips == flips_before, $sformatf("card %0d activated batch %0d after its reset", victim, number));
        check(status[IRQ_COMMIT] == 1'b0 && status[IRQ_ABORT] == 1'b0,
              $sformatf("card %0d: IRQ_STATUS %h, a decision for a lost batch took effect", victim, status));
        check(part_status[6] == agents[victim].model.part.held,
              $sformatf("card %0d: PART_STATUS %h, the model %s an ABORT", victim, part_status,
                        agents[victim].model.part.held ? "holds" : "holds no"));
        check(part_status[1:0] == agents[victim].model.part.last_decision &&
              part_status[31:16] == agents[victim].model.part.last_batch,
              $sformatf("card %0d: PART_STATUS %h, the model's last decision is %0d for batch %0d", victim, part_status,
                        agents[victim].model.part.last_decision, agents[victim].model.part.last_batch));
        check_protocol(all_cards, "after the decision");
        check_epochs(all_cards);
        wait_coordinator_idle();
        clear_irqs(all_cards);

        note("decision taken without the reset card");
        // reload and rejoin
        number++;
        delta = stim.random_batch(agents[1].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, number);
        reload = reload_batch(after(agents[1].model.shadow(), delta), number);
        fork
          deliver_batch(others, delta, BATCH_PREPARED);
          deliver_batch(1 << victim, reload, BATCH_PREPARED);
        join
        coordinate(all_cards, number, lead, 400000, 600000, outcome);
        expect_outcome(all_cards, outcome, 1'b1, number);
        settle(all_cards, 400000);
        for (int c = 0; c < card_count; c++) begin
          check(agents[c].flip_edge == agents[1].flip_edge,
                $sformatf("card %0d activated batch %0d at edge %0d, card 1 at %0d", c, number, agents[c].flip_edge,
                          agents[1].flip_edge));
        end
        same_tables(victim, 1);
        check_epochs(all_cards);
        check_protocol(all_cards, "after the reload");
        clear_irqs(all_cards);
        for (int c = 0; c < card_count; c++) check_reachable(c);
      end
      traffic_off(all_cards);
      check(cover_count("line_card_reset_alone") == 2, "line card not reset twice");
    endtask

    // batch grown until a pool runs out
    // the routes ascend, so that every leaf left behind a split stays at two thirds and fewer routes are needed
    task exhaust(int card, bf_batch base, output bf_batch grown);
      bf_card_agent a;
      bit [31:0] words[$];
      bit [31:0] status;
      bit [65:0] key;
      bit family;
      bit failed;
      int added;
      int width;
      int unsigned errors_before;
      bf_record last;
      a = agents[card];
      grown = new(base.number);
      foreach (base.records[i]) begin
        grown.records.push_back(base.records[i]);
        base.records[i].encode(words);
      end
      a.write_words(words);
      family = IPV6_EN;
      width = family_width(family);
      key = 66'd1 << (width - 2);
      failed = 1'b0;
      added = 0;
      while (!failed && added < 6000) begin
        words.delete();
        for (int k = 0; k < 32; k++) begin
          prefix_s p;
          bf_record r;
          key += 66'($urandom_range(1000, 2));
          p.vrf = VRF_W'(vrfs[vrfs.size() - 1]);
          p.family = family;
          p.len = width;
          p.addr = key_address(family, key);
          p.ecmp = 1'b0;
          p.index = NH_W'($urandom_range(stim.nh_entries - 1));
          r = stim.route_add(p);
          grown.records.push_back(r);
          r.encode(words);
          added++;
        end
        errors_before = error_count;
        a.write_words(words, 4000);
        a.reg_read(REG_BATCH_STATUS, status);
        failed = status[2:0] == BATCH_DISCARDING || status[2:0] == BATCH_FAILED;
        if (added % 256 == 0 || error_count != errors_before) begin
          bit [31:0] records;
          bit [31:0] free_words;
          bit [31:0] pools[POOL_LEVELS+1];
          a.reg_read(REG_BATCH_RECORDS, records);
          a.reg_read(REG_CQ_FREE, free_words);
          read_pools(card, pools);
          note($sformatf("card %0d: %0d extra routes written, BATCH_STATUS %h, %0d records taken, CQ_FREE %0d, POOL_FREE %0d %0d %0d %0d %0d",
                         card, added, status, records, free_words, pools[1], pools[2], pools[3], pools[4], pools[5]));
        end
        // a builder that stops taking records would hold the rest of the test for hours
        if (error_count != errors_before) begin
          check(1'b0, $sformatf("card %0d: builder stopped after a pool level ran low", card));
          finish();
        end
      end
      check(failed, $sformatf("card %0d: no pool level ran out after %0d extra routes", card, added));
      note($sformatf("card %0d: batch %0d failed after about %0d extra routes", card, base.number, added));
      last = new(REC_BATCH_END);
      last.batch = base.number;
      last.count = grown.records.size();
      words.delete();
      last.encode(words);
      a.write_words(words);
      a.open_or_queue(grown);
    endtask

    // lookups at discarded routes
    task probe(int card, bf_batch grown, int count);
      for (int i = 0; i < count; i++) begin
        bf_record r;
        request_t q;
        int vrf_list[$];
        int pick;
        pick = $urandom_range(grown.records.size() - 1);
        r = grown.records[pick];
        if (r.kind != REC_ROUTE_ADD) continue;
        vrf_list = '{r.vrf};
        q = stim.random_request(agents[card].model.tables[0], vrf_list, 1'b0);
        q.family = r.family;
        q.dst_addr = r.addr;
        agents[card].requests.push_back(q);
      end
      cover_hit("discarded_route_probed");
    endtask

    task expect_nack_reason(int card, bit [BATCH_W-1:0] number, int reason);
      bit seen;
      seen = 1'b0;
      foreach (fabric.log[i]) begin
        frame_t f;
        f = fabric.log[i].body();
        if (fabric.log[i].source == card && f.header.kind == FRM_VOTE && f.info.batch == number && f.info.vote == VOTE_NACK) begin
          seen = 1'b1;
          check(int'(f.info.reason) == reason, $sformatf("card %0d: NACK of batch %0d gives reason %0d, expected %0d", card,
                                                      number, f.info.reason, reason));
        end
      end
      check(seen, $sformatf("card %0d sent no NACK for batch %0d", card, number));
    endtask

    // NACK from pool exhaustion
    task test_nack_pool();
      int victim;
      int others;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      bit [31:0] pools[CARDS][POOL_LEVELS+1];
      bit [31:0] peer_records;
      bit [31:0] victim_records;
      bf_batch delta;
      bf_batch grown;
      victim = 2;
      min_results = 20000;
      chassis_start();
      others = all_cards & ~(1 << victim);

      for (int c = 0; c < card_count; c++) read_pools(c, pools[c]);
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd3);
      fork
        deliver_batch(others, delta, BATCH_PREPARED);
        exhaust(victim, delta, grown);
      join
      note("pool ran out on the failing card");
      agents[victim].wait_batch_state(BATCH_FAILED, 800000, status);
      check(status[2:0] == BATCH_FAILED && status[7:4] == FAIL_POOL && status[31:16] == 16'd3,
            $sformatf("card %0d: BATCH_STATUS %h, expected batch 3 failed with reason %0d", victim, status, FAIL_POOL));
      agents[victim].reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_FAILED), 32'(1 << IRQ_FAILED), "IRQ_STATUS batch failed");
      decide(all_cards, all_cards, 16'd3, 400000, outcome);
      expect_outcome(all_cards, outcome, 1'b0, 16'd3);
      expect_nack_reason(victim, 16'd3, FAIL_POOL);
      if (COORD_EN)
        agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, {16'(1 << victim), 16'(others)}, 32'hFFFF_FFFF, "COORD_VOTES");
      settle(all_cards, 100000);
      for (int c = 0; c < card_count; c++) expect_pools(c, pools[c], "after the abort of batch 3");
      check_epochs(all_cards);
      check_protocol(all_cards, "after the abort of batch 3");
      probe(victim, grown, 100);
      wait_coordinator_idle();
      clear_irqs(all_cards);

      note("batch 3 aborted");
      // retry of the same records
      delta = renumber(delta, 16'd4);
      deliver_batch(all_cards, delta, BATCH_PREPARED);
      agents[1].reg_read(REG_BATCH_RECORDS, peer_records);
      agents[victim].reg_read(REG_BATCH_RECORDS, victim_records);
      check(victim_records == peer_records, $sformatf("card %0d consumed %0d records in the retry, card 1 %0d", victim,
                                                      victim_records, peer_records));
      coordinate(all_cards, 16'd4, lead, 400000, 600000, outcome);
      expect_outcome(all_cards, outcome, 1'b1, 16'd4);
      settle(all_cards, 400000);
      check_epochs(all_cards);
      probe(victim, grown, 100);
      check_protocol(all_cards, "after the retry");
      clear_irqs(all_cards);
      for (int c = 0; c < card_count; c++) check_reachable(c);
      traffic_off(all_cards);
    endtask

    // stale copies sent again
    function void replay(bf_frame frames[$]);
      foreach (frames[i]) begin
        bf_frame again;
        again = frames[i].clone();
        again.due = agents[0].now;
        again.duplicate = 1'b1;
        fabric.enqueue(again);
        cover_hit("stale_frame_replayed");
      end
    endfunction

    function void decision_frames(frame_kind_e kind, bit [BATCH_W-1:0] number, ref bf_frame frames[$]);
      frames.delete();
      foreach (fabric.log[i]) begin
        frame_t f;
        f = fabric.log[i].body();
        if (fabric.log[i].source == SUPERVISOR && f.header.kind == kind && f.info.batch == number)
          frames.push_back(fabric.log[i]);
      end
    endfunction

    task quiet_checks(int mask, int flips_before[CARDS], string when);
      repeat (fabric.max_delay + 200) @(negedge clock_if.clk);
      for (int c = 0; c < card_count; c++) begin
        bit [31:0] status;
        if (!mask[c]) continue;
        check(agents[c].flips == flips_before[c], $sformatf("card %0d activated %s", c, when));
        agents[c].reg_read(REG_IRQ_STATUS, status);
        check(!status[IRQ_COMMIT] && !status[IRQ_LATE], $sformatf("card %0d %s: IRQ_STATUS %h", c, when, status));
      end
      check_protocol(mask, when);
      check_epochs(mask);
    endtask

    // stale COMMIT across a supervisor reset
    task test_stale_commit();
      bf_frame stale[$];
      bf_frame recovery[$];
      bf_batch delta;
      bf_batch bad;
      bf_batch reload;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      int flips_before[CARDS];
      int lines;
      if (!COORD_EN) begin
        check(1'b0, "stale_commit needs the coordinator build");
        return;
      end
      min_results = 30000;
      chassis_start();
      lines = all_cards & ~(1 << SUPERVISOR);

      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd3);
      commit_round(all_cards, delta, lead, 1'b1);
      decision_frames(FRM_COMMIT, 16'd3, stale);
      check(stale.size() >= card_count - 1, $sformatf("only %0d COMMIT frames of batch 3 kept", stale.size()));
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;

      // card 4 prepares batch 4 late, so the decision waits
      reset_card(SUPERVISOR);
      check_empty(SUPERVISOR);
      fabric.closed[SUPERVISOR] = 1'b0;
      delta = stim.random_batch(agents[2].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd4);
      bad = new(16'd4);
      foreach (delta.records[i]) begin
        bad.records.push_back(delta.records[i]);
        if (i == delta.records.size() / 2) begin
          bf_record r;
          r = new(REC_BATCH_END);
          r.raw_kind = REC_ACL_ADD;
          r.raw_words = 2;
          bad.records.push_back(r);
        end
      end
      fork
        deliver_batch(lines & ~(1 << 1) & ~(1 << 4), delta, BATCH_PREPARED);
        deliver_batch(1 << 1, bad, BATCH_FAILED);
      join
      start_commit(lines, 16'd4, 400000);
      begin
        int n;
        n = 0;
        while ((fabric.votes_nack[1] == 0 || fabric.votes_yes[2] == 0 || fabric.votes_yes[3] == 0) && n < 200000) begin
          @(negedge clock_if.clk);
          n++;
        end
        check(n < 200000, "cards 1 to 3 did not vote on batch 4");
      end
      decision_frames(FRM_COMMIT, 16'd3, recovery);
      recovery = recovery.find(f) with (f.body().incarnation == agents[SUPERVISOR].model.link.incarnation);
      cover_hit(recovery.size() > 0 ? "recovery_commit_repeated" : "recovery_without_commit");
      note("cards 1 to 3 voted on batch 4, stale COMMITs replayed");
      replay(stale);
      replay(recovery);
      quiet_checks(lines, flips_before, "on a stale COMMIT while batch 4 is open");

      agents[4].send_batch(delta);
      for (int c = 1; c < card_count; c++) begin
        agents[c].wait_irq(1 << IRQ_ABORT, 600000, outcome[c]);
        check(outcome[c][IRQ_ABORT], $sformatf("card %0d: batch 4 not aborted", c));
      end
      replay(stale);
      quiet_checks(lines, flips_before, "on a stale COMMIT after the ABORT of batch 4");
      for (int c = 1; c < card_count; c++)
        check(agents[c].model.link.stale_drops > 0, $sformatf("model: card %0d dropped no frame of an old incarnation", c));
      settle(lines, 100000);
      // the outcome shows once every card acknowledged the ABORT, which a lossy fabric delays
      wait_coordinator_idle();
      agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
      check(status[6] && status[5:4] == DECISION_ABORT && status[31:16] == 16'd4,
            $sformatf("COORD_STATUS %h after recovery and the abort of batch 4", status));
      clear_irqs(all_cards);

      note("batch 4 aborted, stale COMMITs replayed again");
      // retry with the supervisor reloaded
      delta = renumber(delta, 16'd5);
      reload = reload_batch(after(agents[2].model.shadow(), delta), 16'd5);
      fork
        deliver_batch(lines, delta, BATCH_PREPARED);
        deliver_batch(1 << SUPERVISOR, reload, BATCH_PREPARED);
      join
      coordinate(all_cards, 16'd5, lead, 400000, 600000, outcome);
      expect_outcome(all_cards, outcome, 1'b1, 16'd5);
      settle(all_cards, 400000);
      for (int c = 0; c < card_count; c++) begin
        check(agents[c].flips == flips_before[c] + 1, $sformatf("card %0d flipped %0d times since batch 3", c,
                                                             agents[c].flips - flips_before[c]));
      end
      same_tables(SUPERVISOR, 1);
      check_epochs(all_cards);
      check_protocol(all_cards, "after the retry");
      for (int c = 0; c < card_count; c++) check_reachable(c);
      traffic_off(all_cards);
      check(cover_count("stale_frame_replayed") > 0, "no stale frame replayed");
    endtask

    // COMMIT reaching cards 1 and 2 only
    task test_partial_commit();
      bf_batch delta;
      bf_batch reload;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      int flips_before[CARDS];
      int lines;
      longint unsigned activation;
      if (!COORD_EN) begin
        check(1'b0, "partial_commit needs the coordinator build");
        return;
      end
      min_results = 30000;
      chassis_start();
      lines = all_cards & ~(1 << SUPERVISOR);
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;

      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd3);
      deliver_batch(all_cards, delta, BATCH_PREPARED);
      fabric.cut_kind = FRM_COMMIT;
      fabric.cut_mask = (1 << 3) | (1 << 4);
      start_commit(all_cards, 16'd3, 400000);
      begin
        int n;
        n = 0;
        while (!(agents[1].pending && agents[2].pending) && n < 200000) begin
          @(negedge clock_if.clk);
          n++;
        end
        check(agents[1].pending && agents[2].pending, "COMMIT of batch 3 did not reach cards 1 and 2");
      end
      activation = agents[1].pending_time;
      check(chassis_time_at(agents[0].now) + 5000 < activation, "supervisor reset too close to the activation time");
      note($sformatf("COMMIT of batch 3 reached cards 1 and 2, activation at %0d", activation));
      reset_card(SUPERVISOR);
      fabric.cut_kind = -1;
      check_empty(SUPERVISOR);
      fabric.closed[SUPERVISOR] = 1'b0;
      check(!agents[3].pending && !agents[4].pending, "COMMIT of batch 3 reached cards 3 or 4");

      // batch 4 queued behind batch 3
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd4);
      send_all(lines, delta);
      note("batch 4 written behind batch 3, first start after the supervisor reset");
      start_commit(lines, 16'd4, 200000);
      begin
        int n;
        bit done;
        n = 0;
        do begin
          done = 1'b1;
          for (int c = 1; c < card_count; c++) if (agents[c].flips < flips_before[c] + 1) done = 1'b0;
          if (!done) @(negedge clock_if.clk);
          n++;
        end while (!done && n < 200000);
        check(done, "batch 3 not activated on every line card after recovery");
      end
      for (int c = 1; c < card_count; c++) begin
        bit [31:0] low;
        bit [31:0] high;
        check(agents[c].flip_edge == agents[1].flip_edge,
              $sformatf("card %0d activated batch 3 at edge %0d, card 1 at %0d", c, agents[c].flip_edge, agents[1].flip_edge));
        agents[c].reg_read(REG_PART_TIME_LO, low);
        agents[c].reg_read(REG_PART_TIME_HI, high);
        check({high, low} == activation, $sformatf("card %0d: PART_TIME %0d, the first COMMIT carried %0d", c, {high, low},
                                                   activation));
        agents[c].reg_read(REG_IRQ_STATUS, status);
        check(status[IRQ_COMMIT] && !status[IRQ_LATE] && !status[IRQ_ABORT],
              $sformatf("card %0d: IRQ_STATUS %h after batch 3", c, status));
      end
      note("batch 3 activated on every line card");
      cover_hit("partial_commit_finished");
      clear_irqs(lines);

      // a PREPARE taken while armed is answered once the builder shows the next batch
      begin
        int n;
        bit done;
        n = 0;
        do begin
          done = 1'b1;
          for (int c = 1; c < card_count; c++) if (agents[c].batch_open || agents[c].pending) done = 1'b0;
          if (!done) @(negedge clock_if.clk);
          n++;
        end while (!done && n < 200000);
        check(done, "batch 4 not decided on every line card");
        for (int c = 1; c < card_count; c++) begin
          bit [31:0] outcome_irq;
          check(agents[c].flips == flips_before[c] + 2, $sformatf("card %0d: batch 4 not activated (aborted %0d)", c,
                                                                agents[c].model.part.last_decision == DECISION_ABORT));
          agents[c].wait_irq((1 << IRQ_COMMIT) | (1 << IRQ_ABORT), 20000, outcome_irq);
        end
      end
      for (int c = 1; c < card_count; c++) begin
        check(agents[c].flip_edge == agents[1].flip_edge,
              $sformatf("card %0d activated batch 4 at edge %0d, card 1 at %0d", c, agents[c].flip_edge, agents[1].flip_edge));
      end
      settle(lines, 100000);
      agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
      check(status[6] && status[5:4] == DECISION_COMMIT && status[31:16] == 16'd4 && !status[7],
            $sformatf("COORD_STATUS %h after recovery and batch 4", status));
      check_protocol(lines, "after recovery");
      check_epochs(all_cards);
      wait_coordinator_idle();
      clear_irqs(all_cards);

      note("batch 4 activated on every line card");
      // supervisor rejoins
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd5);
      reload = reload_batch(after(agents[1].model.shadow(), delta), 16'd5);
      fork
        deliver_batch(lines, delta, BATCH_PREPARED);
        deliver_batch(1 << SUPERVISOR, reload, BATCH_PREPARED);
      join
      coordinate(all_cards, 16'd5, lead, 400000, 600000, outcome);
      expect_outcome(all_cards, outcome, 1'b1, 16'd5);
      settle(all_cards, 400000);
      same_tables(SUPERVISOR, 1);
      check_epochs(all_cards);
      for (int c = 0; c < card_count; c++) check_reachable(c);
      traffic_off(all_cards);
      check(cover_count("frame_cut") > 0, "no COMMIT kept from cards 3 and 4");
    endtask
    // source of test frames
    localparam int STRANGER = CARDS - 2;

    function void stranger_frame(int card, frame_kind_e kind, bit [SEQ_W-1:0] seq, bit [SEQ_W-1:0] ack_seq,
                                 longint unsigned peer_incarnation, output beats_t beats);
      frame_t f;
      f = '0;
      f.header.kind = kind;
      f.header.src = CARD_W'(STRANGER);
      f.header.dst = CARD_W'(card);
      f.header.seq = seq;
      f.header.ack_seq = ack_seq;
      f.incarnation = 64'd1_000_001;
      f.peer_incarnation = peer_incarnation;
      frame_pack(f, beats);
    endfunction

    // transfers offered across a reset
    // edge n after rst_n rises ends cycle n - 2, as the reset rules count
    task reset_with_offers(int card, bit during);
      bf_card_agent a;
      beats_t beats;
      int edge_count;
      int beat;
      int aw_cycle;
      int w_cycle;
      int ar_cycle;
      int b_cycle;
      int r_cycle;
      int fab_cycle;
      bit offered;
      bit second;
      bit second_done;
      a = agents[card];
      a.axil_lock.get();
      fabric.manual[card] = 1'b1;
      a.paused = 1'b1;
      stranger_frame(card, FRM_STATUS_REQ, 16'd1, 16'd0, 64'd0, beats);
      aw_cycle = -1;
      w_cycle = -1;
      ar_cycle = -1;
      b_cycle = -1;
      r_cycle = -1;
      fab_cycle = -1;
      beat = 0;
      offered = 1'b0;
      @(negedge clock_if.clk);
      a.vif.s_fab_tvalid = 1'b0;
      a.vif.rst_n = 1'b0;
      repeat (2) @(negedge clock_if.clk);
      if (during) offer_all(a, card, beats, offered);
      repeat ($urandom_range(5, 1)) @(negedge clock_if.clk);
      a.vif.rst_n = 1'b1;
      edge_count = 0;
      second = 1'b0;
      second_done = 1'b0;
      while (edge_count < 60) begin
        bit aw_now;
        bit w_now;
        bit ar_now;
        bit b_now;
        bit r_now;
        @(posedge clock_if.clk);
        edge_count++;
        aw_now = a.vif.s_axil_awvalid && a.vif.s_axil_awready;
        w_now = a.vif.s_axil_wvalid && a.vif.s_axil_wready;
        ar_now = a.vif.s_axil_arvalid && a.vif.s_axil_arready;
        b_now = a.vif.s_axil_bvalid && a.vif.s_axil_bready;
        r_now = a.vif.s_axil_rvalid && a.vif.s_axil_rready;
        if (aw_now && aw_cycle < 0) aw_cycle = edge_count - 2;
        if (w_now && w_cycle < 0) w_cycle = edge_count - 2;
        if (ar_now) ar_cycle = edge_count - 2;
        if (a.vif.s_axil_bvalid && b_cycle < 0) begin
          b_cycle = edge_count - 2;
          check(a.vif.s_axil_bresp == RESP_OKAY, $sformatf("card %0d: write after reset answered %0d", card,
                                                          a.vif.s_axil_bresp));
        end
        if (b_now && second) second_done = 1'b1;
        if (a.vif.s_axil_rvalid && r_cycle < 0) begin
          r_cycle = edge_count - 2;
          check(a.vif.s_axil_rresp == RESP_OKAY && a.vif.s_axil_rdata == 32'h0,
                $sformatf("card %0d: STATUS read after reset gives %h resp %0d, expected 0", card, a.vif.s_axil_rdata,
                          a.vif.s_axil_rresp));
        end
        if (a.vif.s_fab_tvalid && a.vif.s_fab_tready) begin
          if (beat == 0) fab_cycle = edge_count - 2;
          beat++;
        end
        @(negedge clock_if.clk);
        if (!offered && edge_count == 2) offer_all(a, card, beats, offered);

        // the frame names the card's incarnation, known once cycle 2 has started
        if (edge_count == 3) stranger_frame(card, FRM_STATUS_REQ, 16'd1, 16'd0, a.rule_incarnation, beats);
        if (aw_now) a.vif.s_axil_awvalid = 1'b0;
        if (w_now) a.vif.s_axil_wvalid = 1'b0;
        if (ar_now) a.vif.s_axil_arvalid = 1'b0;
        if (b_now) a.vif.s_axil_bready = 1'b0;
        if (r_now) a.vif.s_axil_rready = 1'b0;

        // LINK_TIMEOUT resets to 0, so it is set before the card answers the frame
        if (b_now && !second) begin
          second = 1'b1;
          a.vif.s_axil_awvalid = 1'b1;
          a.vif.s_axil_awaddr = (card == SUPERVISOR) ? REG_CARD : REG_LINK_TIMEOUT;
          a.vif.s_axil_wvalid = 1'b1;
          a.vif.s_axil_wdata = (card == SUPERVISOR) ? 32'd0 : 32'd1500;
          a.vif.s_axil_bready = 1'b1;
        end
        a.vif.s_fab_tvalid = beat <= FRAME_BEATS;
        a.vif.s_fab_tdata = beats[beat > FRAME_BEATS ? FRAME_BEATS : beat];
        a.vif.s_fab_tlast = beat == FRAME_BEATS;
      end
      a.vif.s_fab_tvalid = 1'b0;
      a.vif.s_fab_tlast = 1'b0;
      check(aw_cycle == 1 && w_cycle == 1 && ar_cycle == 1,
            $sformatf("card %0d: write address, data and read address taken in cycles %0d %0d %0d, expected 1", card, aw_cycle,
                      w_cycle, ar_cycle));
      check(b_cycle == 3 && r_cycle == 3,
            $sformatf("card %0d: write response in cycle %0d, read data in cycle %0d, expected 3", card, b_cycle, r_cycle));
      check(fab_cycle == 3 && beat == FRAME_BEATS + 1,
            $sformatf("card %0d: frame's first beat taken in cycle %0d, expected 3, %0d beats taken", card, fab_cycle, beat));
      check(second_done, $sformatf("card %0d: second write after reset not answered", card));
      a.model.link.number = card;
      fabric.manual[card] = 1'b0;
      a.axil_lock.put();
      a.reg_expect(REG_CARD, 32'(card), 32'hFFFF_FFFF, "CARD after reset");
      a.reg_expect(REG_LINK_TIMEOUT, 32'd1500, 32'hFFFF_FFFF, "LINK_TIMEOUT after reset");
      a.wait_ready();
      repeat (4) @(negedge clock_if.clk);
      check(a.first_accept_cycle == a.ready_rise && a.ready_rise == ROOT_SLOTS,
            $sformatf("card %0d: waiting lookup taken in cycle %0d, TREADY rose in cycle %0d", card, a.first_accept_cycle + 1,
                      a.ready_rise + 1));
      cover_hit(during ? "offers_during_reset" : "offers_in_cycle_1");
    endtask

    // one transfer on every input port
    // the supervisor's card number is the reset value, so its first write goes to LINK_TIMEOUT to be seen
    task offer_all(bf_card_agent a, int card, beats_t beats, output bit offered);
      a.vif.s_axil_awvalid = 1'b1;
      a.vif.s_axil_awaddr = (card == SUPERVISOR) ? REG_LINK_TIMEOUT : REG_CARD;
      a.vif.s_axil_wvalid = 1'b1;
      a.vif.s_axil_wdata = (card == SUPERVISOR) ? 32'd1500 : 32'(card);
      a.vif.s_axil_wstrb = 4'hF;
      a.vif.s_axil_bready = 1'b1;
      a.vif.s_axil_arvalid = 1'b1;
      a.vif.s_axil_araddr = REG_STATUS;
      a.vif.s_axil_rready = 1'b1;
      a.vif.s_fab_tvalid = 1'b1;
      a.vif.s_fab_tdata = beats[0];
      a.vif.s_fab_tlast = 1'b0;
      a.paused = 1'b0;
      if (a.requests.size() > 0) begin
        a.vif.s_req_tvalid = 1'b1;
        a.vif.s_req_tdata = a.requests.pop_front();
      end
      offered = 1'b1;
    endtask

    // one answer to the STATUS request
    task expect_status_answer(int card, int log_start);
      int acks;
      int reports;
      frame_t report;
      beats_t beats;
      repeat (400) @(negedge clock_if.clk);
      acks = 0;
      reports = 0;
      for (int i = log_start; i < fabric.log.size(); i++) begin
        frame_t f;
        f = fabric.log[i].body();
        if (fabric.log[i].source != card || int'(f.header.dst) != STRANGER) continue;
        if (f.header.kind == FRM_ACK && f.header.ack_seq == 16'd1) acks++;
        if (f.header.kind == FRM_STATUS) begin
          reports++;
          report = f;
        end
      end
      check(acks == 1 && reports == 1, $sformatf("card %0d answered the STATUS request with %0d ACKs and %0d STATUS frames",
                                                 card, acks, reports));
      if (reports == 0) return;
      check(report.info.last_decision == DECISION_NONE && report.info.last_batch == '0 && report.info.state == BATCH_IDLE &&
            report.info.vote == VOTE_NONE,
            $sformatf("card %0d: STATUS after reset reports state %0d vote %0d last %0d/%0d", card, report.info.state,
                      report.info.vote, report.info.last_batch, report.info.last_decision));
      stranger_frame(card, FRM_ACK, 16'd0, report.header.seq, report.incarnation, beats);
      fabric.inject(card, beats, 1'b0, agents[card].now);
      repeat (4000) @(negedge clock_if.clk);
      reports = 0;
      for (int i = log_start; i < fabric.log.size(); i++) begin
        frame_t f;
        f = fabric.log[i].body();
        if (fabric.log[i].source == card && int'(f.header.dst) == STRANGER && f.header.kind == FRM_STATUS) reports++;
      end
      check(reports == 1, $sformatf("card %0d sent its STATUS %0d times though it was acknowledged", card, reports));
    endtask

    // transfers across resets of two cards
    task test_first_cycle_after_reset();
      int targets[$];
      int others;
      bit [31:0] outcome[CARDS];
      bf_batch delta;
      bf_batch reload;
      min_results = 10000;
      chassis_start();
      targets = '{3, SUPERVISOR};
      foreach (targets[i]) begin
        for (int during = 0; during < 2; during++) begin
          int log_start;
          log_start = fabric.log.size();
          reset_with_offers(targets[i], during[0]);
          expect_status_answer(targets[i], log_start);
          check_empty(targets[i]);
        end
      end

      // both cards rejoin
      others = all_cards & ~(1 << 3) & ~(1 << SUPERVISOR);
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd3);
      reload = reload_batch(after(agents[1].model.shadow(), delta), 16'd3);
      fork
        deliver_batch(others, delta, BATCH_PREPARED);
        deliver_batch(all_cards & ~others, reload, BATCH_PREPARED);
      join
      coordinate(all_cards, 16'd3, lead, 400000, 600000, outcome);
      expect_outcome(all_cards, outcome, 1'b1, 16'd3);
      settle(all_cards, 400000);
      same_tables(3, 1);
      same_tables(SUPERVISOR, 1);
      check_epochs(all_cards);
      for (int c = 0; c < card_count; c++) check_reachable(c);
      traffic_off(all_cards);
      check(cover_count("offers_during_reset") == 2 && cover_count("offers_in_cycle_1") == 2, "not every reset was offered transfers");
    endtask
    localparam bit [15:0] REG_COORD_ACK_WAIT = 16'h0124;
    localparam bit [15:0] REG_COORD_UNACKED = 16'h0128;
    localparam int IRQ_LAGGING = 8;

    // the fabric's first COMMIT after a start can be a copy of COMMIT 3 to the lagging card, so the time is looked up by batch
    task expect_part_time(int mask, bit [BATCH_W-1:0] number);
      longint unsigned activation;
      bit found;
      found = 1'b0;
      foreach (fabric.log[i]) begin
        frame_t f;
        f = fabric.log[i].body();
        if (!found && f.header.kind == FRM_COMMIT && f.info.batch == number) begin
          activation = f.time_ns;
          found = 1'b1;
        end
      end
      check(found, $sformatf("no COMMIT of batch %0d sent", number));
      for (int c = 0; c < card_count; c++) begin
        bit [31:0] low;
        bit [31:0] high;
        if (!mask[c] || !found) continue;
        agents[c].reg_read(REG_PART_TIME_LO, low);
        agents[c].reg_read(REG_PART_TIME_HI, high);
        check({high, low} == activation, $sformatf("card %0d: PART_TIME %0d, COMMIT %0d carried %0d", c, {high, low}, number,
                                                   activation));
      end
    endtask

    // card held in reset across a COMMIT
    task test_silent_card();
      int silent;
      int others;
      int flips_before[CARDS];
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      bf_batch delta;
      bf_batch reload;
      longint unsigned ack_wait;
      if (!COORD_EN) begin
        check(1'b0, "silent_card needs the coordinator build");
        return;
      end
      silent = 3;
      ack_wait = 4000;
      min_results = 20000;
      chassis_start();
      others = all_cards & ~(1 << silent);
      agents[SUPERVISOR].reg_write(REG_COORD_ACK_WAIT, 32'(ack_wait));
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;

      // reset after the YES vote
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd3);
      deliver_batch(all_cards, delta, BATCH_PREPARED);
      fabric.clear_decisions();
      fork
        decide(all_cards, others, 16'd3, 400000, outcome);
        begin
          int n;
          n = 0;
          while (fabric.votes_yes[silent] == 0 && n < 200000) begin
            @(negedge clock_if.clk);
            n++;
          end
          check(fabric.votes_yes[silent] > 0, $sformatf("card %0d never voted on batch 3", silent));
          agents[silent].vif.rst_n = 1'b0;
        end
      join
      expect_outcome(others, outcome, 1'b1, 16'd3);
      begin
        int n;
        n = 0;
        do begin
          agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
          if (status[2:0] != 3'd0) agents[SUPERVISOR].wait_cycles(256);
          n += 256;
        end while (status[2:0] != 3'd0 && n < 4 * int'(ack_wait) + 20000);
      end
      check(status[2:0] == 3'd0 && status[8] && status[5:4] == DECISION_COMMIT && status[31:16] == 16'd3,
            $sformatf("COORD_STATUS %h, expected batch 3 committed without every acknowledgement", status));
      agents[SUPERVISOR].reg_expect(REG_COORD_UNACKED, 32'(1 << silent), 32'hFFFF_FFFF, "COORD_UNACKED");
      agents[SUPERVISOR].reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_LAGGING), 32'(1 << IRQ_LAGGING), "IRQ_STATUS lagging card");
      settle(others, 100000);
      note("batch 3 finished without card 3");

      // next batches while the card is down
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd4);
      clear_irqs(others);
      deliver_batch(others, delta, BATCH_PREPARED);
      coordinate(others, 16'd4, lead, 400000, 600000, outcome);
      expect_outcome(others, outcome, 1'b1, 16'd4);
      settle(others, 400000);
      expect_part_time(others, 16'd4);
      check_epochs(others);
      clear_irqs(others);
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd5);
      deliver_batch(others, delta, BATCH_PREPARED);
      decide(all_cards, others, 16'd5, 400000, outcome);
      expect_outcome(others, outcome, 1'b0, 16'd5);
      agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, {16'(1 << silent), 16'(others)}, 32'hFFFF_FFFF,
                                    "COORD_VOTES with a lagging card");
      foreach (fabric.log[i]) begin
        frame_t f;
        f = fabric.log[i].body();
        if (int'(f.header.dst) == silent && f.info.batch == 16'd5 && f.header.kind != FRM_ACK)
          check(1'b0, $sformatf("lagging card %0d was sent %s", silent, fabric.log[i].text()));
      end
      settle(others, 100000);
      wait_coordinator_idle();

      // card returns and acknowledges
      agents[silent].vif.rst_n = 1'b1;
      fabric.closed[silent] = 1'b1;
      agents[silent].reg_write(REG_CARD, 32'(silent));
      agents[silent].reg_write(REG_LINK_TIMEOUT, 32'd1500);
      agents[silent].wait_ready();
      check_empty(silent);
      fabric.closed[silent] = 1'b0;
      begin
        int n;
        n = 0;
        do begin
          agents[SUPERVISOR].reg_read(REG_COORD_UNACKED, status);
          if (status != 0) agents[SUPERVISOR].wait_cycles(256);
          n += 256;
        end while (status != 0 && n < 40000);
        check(status == 0, $sformatf("COORD_UNACKED %h after card %0d returned", status, silent));
      end
      repeat (200) @(negedge clock_if.clk);
      check(agents[silent].flips == flips_before[silent], $sformatf("card %0d activated batch 3 after its reset", silent));
      check(agents[silent].model.part.errors > 0, $sformatf("model: card %0d never took COMMIT 3", silent));
      check_protocol(all_cards, "after the lagging card returned");
      check_epochs(all_cards);
      for (int c = 0; c < card_count; c++) agents[c].reg_write(REG_IRQ_STATUS, 32'h1FF);

      // reload and rejoin
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd6);
      reload = reload_batch(after(agents[1].model.shadow(), delta), 16'd6);
      fork
        deliver_batch(others, delta, BATCH_PREPARED);
        deliver_batch(1 << silent, reload, BATCH_PREPARED);
      join
      coordinate(all_cards, 16'd6, lead, 400000, 600000, outcome);
      expect_outcome(all_cards, outcome, 1'b1, 16'd6);
      settle(all_cards, 400000);
      for (int c = 0; c < card_count; c++) begin
        check(agents[c].flip_edge == agents[1].flip_edge,
              $sformatf("card %0d activated batch 6 at edge %0d, card 1 at %0d", c, agents[c].flip_edge, agents[1].flip_edge));
      end
      same_tables(silent, 1);
      check_epochs(all_cards);
      for (int c = 0; c < card_count; c++) check_reachable(c);
      traffic_off(all_cards);
    endtask
    function bit all_flipped(int mask, int flips_before[CARDS]);
      for (int c = 0; c < card_count; c++) if (mask[c] && agents[c].flips <= flips_before[c]) return 1'b0;
      return 1'b1;
    endfunction

    function void same_flip_edge(int mask, bit [BATCH_W-1:0] number);
      for (int c = 0; c < card_count; c++)
        if (mask[c])
          check(agents[c].flip_edge == agents[SUPERVISOR].flip_edge,
                $sformatf("card %0d activated batch %0d at edge %0d, the supervisor at %0d", c, number, agents[c].flip_edge,
                          agents[SUPERVISOR].flip_edge));
    endfunction

    // PREPARE of the next batch while a COMMIT is armed
    // with queued clear, nothing of the next batch is written until after the flip, so the builder is idle when asked
    task test_armed_prepare(bit queued);
      bf_batch delta;
      bf_batch next;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      int flips_before[CARDS];
      int votes[CARDS];
      longint unsigned start_time;
      if (!COORD_EN) begin
        check(1'b0, "armed_prepare needs the coordinator build");
        return;
      end
      min_results = 20000;
      chassis_start();
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;

      // batch 3 armed on every card
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd3);
      next = stim.random_batch(after(agents[1].model.shadow(), delta), vrfs, 20, stim.group_entries, IPV6_EN, 16'd4);
      deliver_batch(all_cards, delta, BATCH_PREPARED);
      lead = 20000;
      start_time = chassis_time_at(agents[SUPERVISOR].now);
      start_commit(all_cards, 16'd3, 400000);
      watch_own_commit(16'd3, lead, start_time, 200000);
      begin
        int n;
        bit armed;
        n = 0;
        do begin
          armed = 1'b1;
          for (int c = 1; c < card_count; c++) if (!agents[c].pending) armed = 1'b0;
          if (!armed) @(negedge clock_if.clk);
          n++;
        end while (!armed && n < 200000);
        check(armed, "COMMIT of batch 3 did not reach every line card");
      end
      wait_coordinator_idle();
      for (int c = 0; c < card_count; c++)
        check(agents[c].pending, $sformatf("card %0d activated batch 3 before the coordinator was idle", c));
      if (queued) send_all(all_cards, next);

      // PREPARE of batch 4 before the flip
      lead = 12000;
      start_time = chassis_time_at(agents[SUPERVISOR].now);
      start_commit(all_cards, 16'd4, 400000);
      for (int c = 0; c < card_count; c++) begin
        int n;
        n = 0;
        do begin
          agents[c].reg_read(REG_PART_STATUS, status);
          n++;
        end while (!status[3] && agents[c].pending && n < 4000);
        check(status[3] && status[2] && status[1:0] == DECISION_COMMIT && status[31:16] == 16'd3,
              $sformatf("card %0d: PART_STATUS %h, expected batch 3 armed and the PREPARE of batch 4 open", c, status));
        check(agents[c].pending, $sformatf("card %0d activated batch 3 before the PREPARE of batch 4 was open", c));
      end
      note("PREPARE of batch 4 open on every card while batch 3 is armed");

      begin
        int n;
        n = 0;
        while (!all_flipped(all_cards, flips_before) && n < int'(lead_cycles(20000)) + 20000) begin
          @(negedge clock_if.clk);
          n++;
        end
        check(all_flipped(all_cards, flips_before), "batch 3 not activated on every card");
      end
      same_flip_edge(all_cards, 16'd3);
      note($sformatf("batch 3 activated at edge %0d", agents[SUPERVISOR].flip_edge));
      repeat (50) @(negedge clock_if.clk);
      for (int c = 0; c < card_count; c++) begin
        agents[c].reg_read(REG_IRQ_STATUS, status);
        check(status[IRQ_COMMIT] && !status[IRQ_LATE] && !status[IRQ_ABORT],
              $sformatf("card %0d: IRQ_STATUS %h after batch 3", c, status));
      end
      check_protocol(all_cards, "after batch 3");
      clear_irqs(all_cards);

      // batch 4 written only now, on an idle builder
      if (!queued) begin
        repeat ($urandom_range(2000, 0)) @(negedge clock_if.clk);
        foreach (fabric.log[i]) begin
          frame_t f;
          f = fabric.log[i].body();
          if (f.header.kind == FRM_VOTE && f.info.batch == 16'd4)
            check(1'b0, $sformatf("card %0d voted on batch 4 at edge %0d, before any record of it was written: %s",
                                  fabric.log[i].source, fabric.log[i].sent, fabric.log[i].text()));
        end
      end
      fork
        watch_own_commit(16'd4, lead, start_time, 400000);
        if (!queued) send_all(all_cards, next);
      join
      for (int c = 0; c < card_count; c++) begin
        agents[c].wait_irq((1 << IRQ_COMMIT) | (1 << IRQ_ABORT), 400000, outcome[c]);
        check((outcome[c] & ((1 << IRQ_COMMIT) | (1 << IRQ_ABORT))) != 0, $sformatf("card %0d: batch 4 not decided", c));
      end
      expect_outcome(all_cards, outcome, 1'b1, 16'd4);
      settle(all_cards, 400000);
      same_flip_edge(all_cards, 16'd4);

      // votes given only on the prepared batch
      for (int c = 0; c < CARDS; c++) votes[c] = 0;
      foreach (fabric.log[i]) begin
        frame_t f;
        f = fabric.log[i].body();
        if (f.header.kind != FRM_VOTE || f.info.batch != 16'd4) continue;
        votes[fabric.log[i].source]++;
        check(f.info.vote == VOTE_YES, $sformatf("card %0d answered the PREPARE of batch 4 at edge %0d with %s",
                                                 fabric.log[i].source, fabric.log[i].sent, fabric.log[i].text()));
      end
      for (int c = 1; c < card_count; c++) check(votes[c] > 0, $sformatf("card %0d sent no vote on batch 4", c));
      agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, {16'h0, 16'(all_cards)}, 32'hFFFF_FFFF, "COORD_VOTES of batch 4");
      agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
      check(status[5:4] == DECISION_COMMIT && status[31:16] == 16'd4 && !status[7],
            $sformatf("COORD_STATUS %h after batch 4", status));
      check_protocol(all_cards, "after batch 4");
      check_epochs(all_cards);
      wait_coordinator_idle();
      for (int c = 0; c < card_count; c++) begin
        bf_census census;
        audit(c, "after batch 4", census);
      end
      traffic_off(all_cards);
    endtask
    // frames of one link delivered out of their send order
    function int reordered_frames();
      int count;
      count = 0;
      for (int i = 0; i < fabric.log.size(); i++)
        for (int j = i + 1; j < fabric.log.size() && fabric.log[j].sent < fabric.log[i].sent + fabric.max_delay; j++)
          if (fabric.log[j].source == fabric.log[i].source && fabric.log[j].target == fabric.log[i].target &&
              fabric.log[j].due < fabric.log[i].due)
            count++;
      return count;
    endfunction

    task audit_all(string where);
      for (int c = 0; c < card_count; c++) begin
        bf_census census;
        audit(c, where, census);
      end
    endtask

    // commit cases on a fabric that drops, duplicates, delays and reorders every kind of frame
    task test_lossy_commit();
      int victim;
      int others;
      int flips_before[CARDS];
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      bit [31:0] pools[CARDS][POOL_LEVELS+1];
      bf_batch delta;
      bf_batch grown;
      if (!COORD_EN) begin
        check(1'b0, "lossy_commit needs the coordinator build");
        return;
      end
      victim = 2;
      min_results = 40000;
      fabric.drop_percent = 5;
      fabric.duplicate_percent = 5;
      fabric.max_delay = 200;
      chassis_start();
      others = all_cards & ~(1 << victim);
      lead = 30000;

      // exact activation
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd3);
      commit_round(all_cards, delta, lead, 1'b1);
      same_flip_edge(all_cards, 16'd3);
      note("batch 3 activated in one cycle on every card");

      // duplicate COMMIT after the activation
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;
      fabric.echo_kind = FRM_COMMIT;
      fabric.echo_cycles = int'(lead_cycles(lead)) + 2000;
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd4);
      commit_round(all_cards, delta, lead, 1'b1);
      same_flip_edge(all_cards, 16'd4);
      repeat (fabric.echo_cycles + 2000) @(negedge clock_if.clk);
      fabric.echo_kind = -1;
      for (int c = 0; c < card_count; c++) begin
        check(agents[c].flips == flips_before[c] + 1, $sformatf("card %0d flipped %0d times on batch 4", c,
                                                             agents[c].flips - flips_before[c]));
        agents[c].reg_read(REG_IRQ_STATUS, status);
        check(!status[IRQ_COMMIT] && !status[IRQ_PROTOCOL] && !status[IRQ_LATE],
              $sformatf("card %0d: IRQ_STATUS %h after a duplicate COMMIT of batch 4", c, status));
      end
      check(fabric.echoes > 0, "no COMMIT of batch 4 sent again");
      check_epochs(all_cards);
      note("duplicate COMMITs of batch 4 changed nothing");

      // COMMIT reaching one card after its time
      fabric.hold_kind = FRM_COMMIT;
      fabric.hold_target = victim;
      fabric.hold_cycles = int'(lead_cycles(lead)) + 3000;
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd5);
      deliver_batch(all_cards, delta, BATCH_PREPARED);
      coordinate(all_cards, 16'd5, lead, 400000, 600000, outcome);
      expect_outcome(all_cards, outcome, 1'b1, 16'd5);
      settle(all_cards, 600000);
      fabric.hold_kind = -1;
      same_flip_edge(others, 16'd5);
      check(agents[victim].late_expected, $sformatf("card %0d received the COMMIT of batch 5 before its time", victim));
      for (int c = 0; c < card_count; c++) begin
        agents[c].reg_read(REG_IRQ_STATUS, status);
        check(status[IRQ_LATE] == (c == victim), $sformatf("card %0d: late-activation interrupt %0d", c, status[IRQ_LATE]));
      end
      check_protocol(all_cards, "after the late COMMIT");
      check_epochs(all_cards);
      wait_coordinator_idle();
      clear_irqs(all_cards);
      note("late COMMIT of batch 5 activated at once");

      // NACK from an exhausted pool
      for (int c = 0; c < card_count; c++) read_pools(c, pools[c]);
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd6);
      fork
        deliver_batch(others, delta, BATCH_PREPARED);
        exhaust(victim, delta, grown);
      join
      agents[victim].wait_batch_state(BATCH_FAILED, 800000, status);
      check(status[2:0] == BATCH_FAILED && status[7:4] == FAIL_POOL && status[31:16] == 16'd6,
            $sformatf("card %0d: BATCH_STATUS %h, expected batch 6 failed with reason %0d", victim, status, FAIL_POOL));
      decide(all_cards, all_cards, 16'd6, 400000, outcome);
      expect_outcome(all_cards, outcome, 1'b0, 16'd6);
      expect_nack_reason(victim, 16'd6, FAIL_POOL);
      agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, {16'(1 << victim), 16'(others)}, 32'hFFFF_FFFF, "COORD_VOTES of batch 6");
      settle(all_cards, 100000);
      for (int c = 0; c < card_count; c++) expect_pools(c, pools[c], "after the abort of batch 6");
      audit_all("after the abort of batch 6");
      check_epochs(all_cards);
      check_protocol(all_cards, "after the abort of batch 6");
      wait_coordinator_idle();
      clear_irqs(all_cards);
      note("batch 6 aborted on a NACK");

      // vote lost until the timeout
      delta = renumber(delta, 16'd7);
      deliver_batch(all_cards, delta, BATCH_PREPARED);
      fabric.mute_source = 3;
      fabric.mute_until = agents[0].now + 30000;
      decide(all_cards, all_cards, 16'd7, 20000, outcome);
      expect_outcome(all_cards, outcome, 1'b0, 16'd7);
      check(outcome[SUPERVISOR][IRQ_VOTE_TIMEOUT], "no vote timeout with the vote of card 3 lost");
      settle(all_cards, 100000);
      for (int c = 0; c < card_count; c++) expect_pools(c, pools[c], "after the abort of batch 7");
      audit_all("after the abort of batch 7");
      check_epochs(all_cards);
      wait_coordinator_idle();
      fabric.mute_source = -1;
      agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
      check(status[7] && status[5:4] == DECISION_ABORT && status[31:16] == 16'd7,
            $sformatf("COORD_STATUS %h after the vote timeout of batch 7", status));
      check_protocol(all_cards, "after the abort of batch 7");
      clear_irqs(all_cards);
      note("batch 7 aborted by the vote timeout");

      // retry commits
      delta = renumber(delta, 16'd8);
      commit_round(all_cards, delta, lead, 1'b1);
      same_flip_edge(all_cards, 16'd8);
      probe(victim, grown, 100);
      audit_all("after the retry");
      check_protocol(all_cards, "after the retry");
      traffic_off(all_cards);
      check(cover_count("frame_dropped") > 0 && cover_count("frame_duplicated") > 0, "the fabric dropped or duplicated nothing");
      check(reordered_frames() > 0, "the fabric reordered no frames on a link");
    endtask
    // ABORT of the next batch while a COMMIT is armed
    // the vote times out long before the flip, because every card waits while it is armed
    task test_armed_abort();
      bf_batch delta;
      bf_batch next;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      bit [31:0] pools[CARDS][POOL_LEVELS+1];
      int flips_before[CARDS];
      longint unsigned start_time;
      if (!COORD_EN) begin
        check(1'b0, "armed_abort needs the coordinator build");
        return;
      end
      min_results = 20000;
      chassis_start();
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;

      // batch 3 armed on every card
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd3);
      next = stim.random_batch(after(agents[1].model.shadow(), delta), vrfs, 20, stim.group_entries, IPV6_EN, 16'd4);
      deliver_batch(all_cards, delta, BATCH_PREPARED);
      lead = 20000;
      start_time = chassis_time_at(agents[SUPERVISOR].now);
      start_commit(all_cards, 16'd3, 400000);
      watch_own_commit(16'd3, lead, start_time, 200000);
      begin
        int n;
        bit armed;
        n = 0;
        do begin
          armed = 1'b1;
          for (int c = 1; c < card_count; c++) if (!agents[c].pending) armed = 1'b0;
          if (!armed) @(negedge clock_if.clk);
          n++;
        end while (!armed && n < 200000);
        check(armed, "COMMIT of batch 3 did not reach every line card");
      end
      wait_coordinator_idle();

      // batch 4 times out and its ABORT is held
      start_commit(all_cards, 16'd4, 2000);
      for (int c = 0; c < card_count; c++) begin
        int n;
        n = 0;
        do begin
          agents[c].reg_read(REG_PART_STATUS, status);
          n++;
        end while (!status[6] && agents[c].pending && n < 4000);
        check(status[6] && status[2], $sformatf("card %0d: PART_STATUS %h, expected batch 3 armed and the ABORT of batch 4 held",
                                                c, status));
        check(agents[c].pending, $sformatf("card %0d activated batch 3 before the ABORT of batch 4 was held", c));
      end
      wait_coordinator_idle();
      agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
      check(status[7] && status[5:4] == DECISION_ABORT && status[31:16] == 16'd4,
            $sformatf("COORD_STATUS %h after the vote timeout of batch 4", status));
      agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, 32'h0, 32'hFFFF_FFFF, "COORD_VOTES with every card armed");
      note("ABORT of batch 4 held on every card while batch 3 is armed");

      begin
        int n;
        n = 0;
        while (!all_flipped(all_cards, flips_before) && n < int'(lead_cycles(20000)) + 20000) begin
          @(negedge clock_if.clk);
          n++;
        end
        check(all_flipped(all_cards, flips_before), "batch 3 not activated on every card");
      end
      same_flip_edge(all_cards, 16'd3);
      repeat (50) @(negedge clock_if.clk);
      for (int c = 0; c < card_count; c++) begin
        agents[c].reg_read(REG_IRQ_STATUS, status);
        check(status[IRQ_COMMIT] && !status[IRQ_LATE] && !status[IRQ_ABORT],
              $sformatf("card %0d: IRQ_STATUS %h after batch 3", c, status));
      end
      check_protocol(all_cards, "after batch 3 with the ABORT of batch 4 held");
      clear_irqs(all_cards);
      for (int c = 0; c < card_count; c++) begin
        agents[c].wait_batch_state(BATCH_IDLE, 200000, status);
        read_pools(c, pools[c]);
      end

      // the held ABORT discards batch 4 once it is prepared
      send_all(all_cards, next);
      for (int c = 0; c < card_count; c++) begin
        agents[c].wait_irq(1 << IRQ_ABORT, 400000, outcome[c]);
        check(outcome[c][IRQ_ABORT] && !outcome[c][IRQ_COMMIT], $sformatf("card %0d: IRQ_STATUS %h, expected batch 4 aborted", c,
                                                                        outcome[c]));
      end
      for (int c = 0; c < card_count; c++) begin
        expect_pools(c, pools[c], "after the held ABORT of batch 4");
        agents[c].reg_read(REG_PART_STATUS, status);
        check(!status[6] && !status[2], $sformatf("card %0d: PART_STATUS %h after the held ABORT was taken", c, status));
        check(agents[c].flips == flips_before[c] + 1, $sformatf("card %0d flipped on batch 4", c));
      end
      check(cover_count("held_abort_taken") >= card_count, "the model took no held ABORT");
      audit_all("after the held ABORT of batch 4");
      check_protocol(all_cards, "after the held ABORT of batch 4");
      check_epochs(all_cards);
      wait_coordinator_idle();
      clear_irqs(all_cards);

      // the same records commit
      lead = 12000;
      commit_round(all_cards, renumber(next, 16'd5), lead, 1'b1);
      same_flip_edge(all_cards, 16'd5);
      audit_all("after batch 5");
      check_protocol(all_cards, "after batch 5");
      traffic_off(all_cards);
    endtask
  endclass

endpackage
