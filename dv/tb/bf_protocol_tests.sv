package bf_protocol_test_pkg;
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

  localparam bit [15:0] REG_COORD_SILENT = 16'h012C;
  localparam int IRQ_SILENT = 9;
  localparam int IRQ_OUT_OF_SYNC = 10;
  // edges from a COORD_MASK write to the last frame that the link may still put out to a card it drops
  localparam int UNMASK_SLACK = 64;

  // reserve of pool levels 1 to 5, and the largest batch of route deletes that must prepare
  function automatic int spec_reserve(int level);
    int reduced[5] = '{4, 4, 8, 16, 16};
    int full[5] = '{64, 256, 256, 256, 256};
    return REDUCED ? reduced[level - 1] : full[level - 1];
  endfunction

  localparam int SPEC_GUARANTEED_DELETES = REDUCED ? 4 : 64;
  localparam int SORTER_CHUNK = 64;

  class bf_protocol_tests extends bf_mixed_tests;
    function new(bf_card_agent cards[$], bf_fabric network, bf_backdoor tables, string name);
      super.new(cards, network, tables, name);
    endfunction

    virtual task run_more();
      case (test_name)
        "recovery_cut_link": test_recovery_cut_link(1'b0);
        "recovery_cut_unmask": test_recovery_cut_link(1'b1);
        "lagging_abort": test_lagging_abort();
        "lagging_reset": test_lagging_reset();
        "lagging_recovery": test_lagging_recovery();
        "refused_commit": test_refused_commit();
        "pool_reserve": test_pool_reserve();
        default: super.run_more();
      endcase
    endtask

    task wait_flips(int mask, int flips_before[CARDS], int count, int limit, string what);
      int n;
      bit done;
      n = 0;
      do begin
        done = 1'b1;
        for (int c = 0; c < card_count; c++) if (mask[c] && agents[c].flips < flips_before[c] + count) done = 1'b0;
        if (!done) @(negedge clock_if.clk);
        n++;
      end while (!done && n < limit);
      check(done, $sformatf("%s: not every card of %b activated within %0d cycles", what, mask, limit));
    endtask

    function int decision_count(frame_kind_e kind, bit [BATCH_W-1:0] number, longint unsigned incarnation, int target);
      int count;
      count = 0;
      foreach (fabric.log[i]) begin
        frame_t f;
        f = fabric.log[i].body();
        if (fabric.log[i].source == SUPERVISOR && f.header.kind == kind && f.info.batch == number &&
            f.incarnation == incarnation && (target < 0 || int'(f.header.dst) == target))
          count++;
      end
      return count;
    endfunction

    task expect_irq(int card, int bit_index, bit value, string when);
      bit [31:0] status;
      agents[card].reg_read(REG_IRQ_STATUS, status);
      check(status[bit_index] == value, $sformatf("card %0d %s: IRQ_STATUS %h, bit %0d expected %0d", card, when, status,
                                                  bit_index, value));
    endtask

    // frames of the supervisor's current incarnation
    function longint unsigned supervisor_incarnation();
      return agents[SUPERVISOR].rule_incarnation;
    endfunction

    // COMMIT of batch 3 reaches card 1 alone, the supervisor is reset and card 1 is cut off while recovery runs
    task test_recovery_cut_link(bit unmask);
      int silent;
      int lines;
      int others;
      int flips_before[CARDS];
      int recovery_timeout;
      longint unsigned activation;
      longint start_edge;
      longint unmasked_at;
      bit [31:0] status;
      bf_batch delta;
      bf_batch next;
      if (!COORD_EN) begin
        check(1'b0, "recovery_cut_link needs the coordinator build");
        return;
      end
      silent = 1;
      recovery_timeout = 3000;
      min_results = 30000;
      chassis_start();
      lines = all_cards & ~(1 << SUPERVISOR);
      others = lines & ~(1 << silent);
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;

      // the activation time passes while card 1 is cut off
      lead = 30000;
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd3);
      deliver_batch(all_cards, delta, BATCH_PREPARED);
      fabric.cut_kind = FRM_COMMIT;
      fabric.cut_mask = unmask ? lines : others;
      start_commit(all_cards, 16'd3, 400000);
      begin
        int n;
        n = 0;
        while (!(unmask ? fabric.commit_seen : agents[silent].pending) && n < 200000) begin
          @(negedge clock_if.clk);
          n++;
        end
        check(unmask || agents[silent].pending, "COMMIT of batch 3 did not reach card 1");
        check(fabric.commit_seen, "no COMMIT of batch 3 sent");
      end
      activation = fabric.commit_time;
      reset_card(SUPERVISOR);
      fabric.cut_kind = -1;
      fabric.cut_link(silent);
      check_empty(SUPERVISOR);
      fabric.closed[SUPERVISOR] = 1'b0;
      for (int c = 0; c < card_count; c++)
        if (others[c] || (unmask && c == silent))
          check(!agents[c].pending, $sformatf("COMMIT of batch 3 reached card %0d", c));
      note($sformatf("COMMIT of batch 3 reached %s, activation at %0d, link of card %0d cut", unmask ? "no card" : "card 1 alone",
                     activation, silent));

      // recovery waits for the silent card past its timeout
      next = stim.random_batch(agents[2].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd4);
      send_all(unmask ? others : lines, next);
      fabric.clear_decisions();
      start_edge = agents[SUPERVISOR].now;
      start_commit(lines, 16'd4, recovery_timeout);
      if (!unmask) wait_flips(1 << silent, flips_before, 1, 200000, "card 1 on batch 3 while cut off");
      while (agents[SUPERVISOR].now < start_edge + 3 * recovery_timeout) @(negedge clock_if.clk);
      for (int c = 0; c < card_count; c++) begin
        if (!others[c]) continue;
        check(agents[c].flips == flips_before[c], $sformatf("card %0d activated while card %0d was cut off", c, silent));
        check(agents[c].batch_open, $sformatf("model: card %0d no longer holds batch 3 while card %0d is cut off", c, silent));
        expect_irq(c, IRQ_ABORT, 1'b0, "while the silent card is cut off");
      end
      check(decision_count(FRM_ABORT, 16'd3, supervisor_incarnation(), -1) == 0,
            "recovery sent ABORT of batch 3 while a card that holds its COMMIT was silent");
      agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
      check(status[2:0] == 3'd1 && status[9] && !status[7],
            $sformatf("COORD_STATUS %h while card %0d is silent, expected recovery waiting past its timeout", status, silent));
      agents[SUPERVISOR].reg_expect(REG_COORD_SILENT, 32'(1 << silent), 32'hFFFF_FFFF, "COORD_SILENT");
      agents[SUPERVISOR].reg_read(REG_IRQ_STATUS, status);
      check(status[IRQ_SILENT] && !status[IRQ_VOTE_TIMEOUT],
            $sformatf("supervisor IRQ_STATUS %h while card %0d is silent, expected interrupt %0d alone", status, silent,
                      IRQ_SILENT));

      // raised again at every further timeout
      agents[SUPERVISOR].reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_SILENT));
      agents[SUPERVISOR].wait_cycles(recovery_timeout + 200);
      agents[SUPERVISOR].reg_read(REG_IRQ_STATUS, status);
      check(status[IRQ_SILENT], $sformatf("supervisor IRQ_STATUS %h, interrupt %0d not raised again", status, IRQ_SILENT));
      note("recovery still waits for the silent card");

      if (unmask) begin
        // card 1 holds no COMMIT, which its PART_STATUS shows, so software takes it out of recovery and batch 4
        agents[silent].reg_read(REG_PART_STATUS, status);
        check(!status[2] && status[31:16] == 16'd2 && status[1:0] == DECISION_COMMIT,
              $sformatf("card %0d: PART_STATUS %h, expected batch 2 its last decision and nothing armed", silent, status));
        agents[SUPERVISOR].reg_write(REG_COORD_MASK, 32'(others));
        unmasked_at = agents[SUPERVISOR].now;
        for (int c = 0; c < card_count; c++) begin
          bit [31:0] outcome;
          if (!others[c]) continue;
          agents[c].wait_irq(1 << IRQ_ABORT, 200000, outcome);
          check(outcome[IRQ_ABORT] && !outcome[IRQ_COMMIT],
                $sformatf("card %0d: IRQ_STATUS %h, expected batch 3 aborted once card %0d left the mask", c, outcome, silent));
        end
        wait_flips(others, flips_before, 1, 400000, "batch 4 without the card taken out");
        for (int c = 0; c < card_count; c++)
          if (others[c])
            check(agents[c].flip_edge == agents[2].flip_edge,
                  $sformatf("card %0d activated batch 4 at edge %0d, card 2 at %0d", c, agents[c].flip_edge, agents[2].flip_edge));
        settle(others, 100000);
        agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
        check(status[6] && !status[9] && status[5:4] == DECISION_COMMIT && status[31:16] == 16'd4,
              $sformatf("COORD_STATUS %h after recovery without card %0d and batch 4", status, silent));
        agents[SUPERVISOR].reg_expect(REG_COORD_SILENT, 32'h0, 32'hFFFF_FFFF, "COORD_SILENT after recovery");
        agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, {16'h0, 16'(others)}, 32'hFFFF_FFFF, "COORD_VOTES of batch 4");
        // requests of the new coordinator sent before the mask write are allowed, and one frame can still be leaving the port
        foreach (fabric.log[i]) begin
          frame_t f;
          f = fabric.log[i].body();
          if (fabric.log[i].source != SUPERVISOR || int'(f.header.dst) != silent || f.header.kind == FRM_ACK
              || f.incarnation != supervisor_incarnation())
            continue;
          if (fabric.log[i].sent > unmasked_at + UNMASK_SLACK)
            check(1'b0, $sformatf("card %0d, taken out of the mask at edge %0d, was sent %s at edge %0d", silent, unmasked_at,
                                  fabric.log[i].text(), fabric.log[i].sent));
          else if (f.header.kind != FRM_STATUS_REQ)
            check(1'b0, $sformatf("card %0d was sent %s during recovery", silent, fabric.log[i].text()));
        end
        check(agents[silent].flips == flips_before[silent] && agents[silent].batch_open,
              $sformatf("card %0d left batch 3 while out of the mask", silent));
        fabric.restore_link(silent);
        check_protocol(lines, "after recovery without the silent card");
        check_epochs(lines);
        wait_coordinator_idle();
        cover_hit("recovery_unmasked");

        // a card left out of every later mask keeps its batch, so only its active trees are walked
        agents[silent].reg_read(REG_BATCH_STATUS, status);
        check(status[2:0] == BATCH_PREPARED && status[31:16] == 16'd3,
              $sformatf("card %0d: BATCH_STATUS %h, expected batch 3 still held", silent, status));
        walk_reachable(silent, 1 << agents[silent].model.active);
        for (int c = 1; c < card_count; c++) if (c != silent) check_reachable(c);
        traffic_off(all_cards);
        return;
      end

      // the link comes back and recovery finishes with COMMIT of batch 3 at its time
      fabric.restore_link(silent);
      wait_flips(others, flips_before, 1, 200000, "batch 3 after the link came back");
      for (int c = 0; c < card_count; c++) begin
        bit [31:0] low;
        bit [31:0] high;
        if (!lines[c]) continue;
        agents[c].reg_read(REG_PART_TIME_LO, low);
        agents[c].reg_read(REG_PART_TIME_HI, high);
        check({high, low} == activation, $sformatf("card %0d: PART_TIME %0d, batch 3 was armed for %0d", c, {high, low},
                                                   activation));
        expect_irq(c, IRQ_ABORT, 1'b0, "after recovery");
        if (others[c]) expect_irq(c, IRQ_LATE, 1'b1, "after the late COMMIT of batch 3");
      end
      clear_irqs(lines);
      note("batch 3 activated on every line card after the link came back");

      // batch 4 follows on every line card
      wait_flips(lines, flips_before, 2, 400000, "batch 4 after recovery");
      for (int c = 0; c < card_count; c++)
        if (lines[c])
          check(agents[c].flip_edge == agents[2].flip_edge,
                $sformatf("card %0d activated batch 4 at edge %0d, card 2 at %0d", c, agents[c].flip_edge, agents[2].flip_edge));
      settle(lines, 100000);
      agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
      check(status[6] && status[5:4] == DECISION_COMMIT && status[31:16] == 16'd4,
            $sformatf("COORD_STATUS %h after recovery and batch 4", status));
      check_protocol(lines, "after recovery");
      check_epochs(lines);
      wait_coordinator_idle();
      cover_hit("recovery_waited_for_silent_card");
      for (int c = 1; c < card_count; c++) check_reachable(c);
      traffic_off(all_cards);
      check(cover_count("link_cut") > 0, "no link cut");
    endtask

    // ABORT of batch 3 lost on a cut link, so card 3 lags with batch 3 held and batch 4 written behind it
    task lag_on_abort(int lagging, int ack_wait, output bf_batch next);
      int failing;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      bf_batch delta;
      bf_batch bad;
      failing = 4;
      agents[SUPERVISOR].reg_write(REG_COORD_ACK_WAIT, 32'(ack_wait));
      delta = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd3);
      bad = new(16'd3);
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
        deliver_batch(all_cards & ~(1 << failing), delta, BATCH_PREPARED);
        deliver_batch(1 << failing, bad, BATCH_FAILED);
      join

      // the vote of the lagging card is in before its link goes, and its ABORT is held back until then
      fabric.hold_kind = FRM_ABORT;
      fabric.hold_target = lagging;
      fabric.hold_cycles = 1_000_000;
      fabric.clear_decisions();
      fork
        decide(all_cards, all_cards & ~(1 << lagging), 16'd3, 400000, outcome);
        begin
          int n;
          n = 0;
          while (fabric.votes_yes[lagging] == 0 && n < 200000) begin
            @(negedge clock_if.clk);
            n++;
          end
          repeat (fabric.max_delay + 40) @(negedge clock_if.clk);
          fabric.cut_link(lagging);
        end
      join
      expect_outcome(all_cards & ~(1 << lagging), outcome, 1'b0, 16'd3);
      fabric.hold_kind = -1;
      begin
        int n;
        n = 0;
        do begin
          agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
          if (status[2:0] != 3'd0) agents[SUPERVISOR].wait_cycles(256);
          n += 256;
        end while (status[2:0] != 3'd0 && n < 4 * ack_wait + 20000);
      end
      check(status[2:0] == 3'd0 && status[8] && status[5:4] == DECISION_ABORT && status[31:16] == 16'd3,
            $sformatf("COORD_STATUS %h, expected batch 3 aborted without every acknowledgement", status));
      agents[SUPERVISOR].reg_expect(REG_COORD_UNACKED, 32'(1 << lagging), 32'hFFFF_FFFF, "COORD_UNACKED");
      check(agents[lagging].batch_open, $sformatf("model: card %0d took the ABORT of batch 3 over a cut link", lagging));
      settle(all_cards & ~(1 << lagging), 100000);
      // the outcome of the next batch is read from these bits
      check_protocol(all_cards & ~(1 << lagging), "after batch 3 aborted");
      clear_irqs(all_cards & ~(1 << lagging));
      note($sformatf("batch 3 aborted while card %0d was cut off", lagging));

      next = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd4);
    endtask

    // a lagging card that was not reset returns with batch 3 held and batch 4 behind it
    task test_lagging_abort();
      int lagging;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      int flips_before[CARDS];
      bf_batch next;
      if (!COORD_EN) begin
        check(1'b0, "lagging_abort needs the coordinator build");
        return;
      end
      lagging = 3;
      min_results = 20000;
      chassis_start();
      lag_on_abort(lagging, 4000, next);
      send_all(all_cards, next);
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;

      // the link comes back and the card must take the decision it owes
      fabric.restore_link(lagging);
      begin
        int n;
        n = 0;
        do begin
          agents[SUPERVISOR].reg_read(REG_COORD_UNACKED, status);
          if (status != 0) agents[SUPERVISOR].wait_cycles(256);
          n += 256;
        end while (status != 0 && n < 100000);
        check(status == 0, $sformatf("COORD_UNACKED %h long after card %0d came back", status, lagging));
      end
      expect_irq(lagging, IRQ_ABORT, 1'b1, "after it came back");
      expect_irq(lagging, IRQ_OUT_OF_SYNC, 1'b0, "after it came back");
      agents[lagging].wait_batch_state(BATCH_PREPARED, 400000, status);
      check(status[2:0] == BATCH_PREPARED && status[31:16] == 16'd4,
            $sformatf("card %0d: BATCH_STATUS %h after it came back, expected batch 4 prepared", lagging, status));
      check(!agents[lagging].pending && agents[lagging].flips == flips_before[lagging],
            $sformatf("card %0d activated after it came back", lagging));
      expect_irq(lagging, IRQ_COMMIT, 1'b0, "after it came back");
      check_protocol(1 << lagging, "after it came back");
      clear_irqs(1 << lagging);
      note($sformatf("card %0d left the lagging cards and prepared batch 4", lagging));

      // batch 4 with the card commits everywhere
      for (int c = 0; c < card_count; c++) agents[c].wait_batch_state(BATCH_PREPARED, 400000, status);
      coordinate(all_cards, 16'd4, lead, 400000, 600000, outcome);
      expect_outcome(all_cards, outcome, 1'b1, 16'd4);
      settle(all_cards, 400000);
      same_flip_edge(all_cards, 16'd4);
      check_protocol(all_cards, "after batch 4");
      check_epochs(all_cards);
      wait_coordinator_idle();
      cover_hit("lagging_card_took_abort");
      for (int c = 0; c < card_count; c++) check_reachable(c);
      traffic_off(all_cards);
    endtask

    // deletes get records of their own, whose covers are those of the batch they are put in
    function bf_record fresh_record(bf_record r);
      if (r.kind != REC_ROUTE_DEL) return r;
      return stim.route_delete(r.prefix());
    endfunction

    // card 3 owes the ABORT of batch 3 across a supervisor reset, after batch 4 committed without it
    task test_lagging_reset();
      int lagging;
      int others;
      int lines;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      int flips_before[CARDS];
      bf_batch next;
      bf_batch last;
      bf_batch catch_up;
      if (!COORD_EN) begin
        check(1'b0, "lagging_reset needs the coordinator build");
        return;
      end
      lagging = 3;
      min_results = 20000;
      chassis_start();
      lines = all_cards & ~(1 << SUPERVISOR);
      others = all_cards & ~(1 << lagging);
      lag_on_abort(lagging, 4000, next);

      // batch 4 commits without the lagging card
      deliver_batch(others, next, BATCH_PREPARED);
      coordinate(others, 16'd4, lead, 400000, 600000, outcome);
      expect_outcome(others, outcome, 1'b1, 16'd4);
      settle(others, 400000);
      clear_irqs(others);

      // batch 5, and for the lagging card batch 4's records ahead of it under the number 5
      last = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd5);
      catch_up = new(16'd5);
      foreach (next.records[i]) catch_up.records.push_back(fresh_record(next.records[i]));
      foreach (last.records[i]) catch_up.records.push_back(fresh_record(last.records[i]));
      catch_up.fill_covers(agents[lagging].model.tables[agents[lagging].model.active]);
      fork
        send_all(others & ~(1 << SUPERVISOR), last);
        send_all(1 << lagging, catch_up);
      join
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;
      note("batch 4 committed without card 3, batch 5 written, supervisor reset");

      // the supervisor forgets that card 3 lags, and recovery finishes batch 4
      reset_card(SUPERVISOR);
      check_empty(SUPERVISOR);
      fabric.closed[SUPERVISOR] = 1'b0;
      fabric.restore_link(lagging);
      fabric.clear_decisions();
      start_commit(lines, 16'd5, 20000);

      // recovery's COMMIT of batch 4 is refused by the lagging card, and the finished record in PREPARE 5 makes it
      // discard batch 3 out of sync, because it voted YES on it
      wait_flips(lines, flips_before, 1, 600000, "batch 5 after the supervisor reset");
      agents[lagging].reg_read(REG_PART_STATUS, status);
      check(status[7], $sformatf("card %0d: PART_STATUS %h, out-of-sync bit not set", lagging, status));
      expect_irq(lagging, IRQ_OUT_OF_SYNC, 1'b1, "after the finished record of batch 4");
      check(agents[lagging].model.part.out_of_sync && agents[lagging].model.part.lost_batch == 16'd3,
            $sformatf("model: card %0d did not discard batch 3 out of sync", lagging));
      for (int c = 0; c < card_count; c++)
        if (lines[c] && c != lagging) expect_irq(c, IRQ_OUT_OF_SYNC, 1'b0, "after recovery");
      check_protocol(lines, "after recovery and batch 5");
      for (int c = 0; c < card_count; c++)
        if (lines[c])
          check(agents[c].flip_edge == agents[1].flip_edge,
                $sformatf("card %0d activated batch 5 at edge %0d, card 1 at %0d", c, agents[c].flip_edge, agents[1].flip_edge));
      settle(lines, 100000);
      agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
      check(status[6] && status[5:4] == DECISION_COMMIT && status[31:16] == 16'd5,
            $sformatf("COORD_STATUS %h after recovery and batch 5", status));
      same_tables(lagging, 1);
      check_epochs(lines);
      wait_coordinator_idle();
      cover_hit("lagging_card_caught_up");
      for (int c = 1; c < card_count; c++) check_reachable(c);
      traffic_off(all_cards);
      check(cover_count("finished_record_out_of_sync") > 0, "model: no batch discarded out of sync");
    endtask

    // card 1 votes YES on batch 3 and is reset before any COMMIT of 3 reaches it, so it refuses the COMMIT that follows its
    // reset, and software then writes it batch 3 again in breach of the reload rule
    task test_refused_commit();
      int victim;
      int pair;
      int log_start;
      int flips_before[CARDS];
      longint saved_lead;
      longint unsigned activation;
      bit found;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      bit [31:0] low;
      bit [31:0] high;
      bf_batch delta;
      bf_batch reload;
      bf_batch next;
      if (!COORD_EN) begin
        check(1'b0, "refused_commit needs the coordinator build");
        return;
      end
      victim = 1;
      pair = (1 << SUPERVISOR) | (1 << victim);
      min_results = 20000;
      chassis_start();
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;

      // batch 3 on the pair, every COMMIT to card 1 lost
      // The lead must cover the reset, the retransmission and the rebuild of batch 3, so that the rebuilt batch is
      // armed before its time and its flip cycle is known exactly.
      saved_lead = lead;
      if (!$value$plusargs("refused_lead=%d", lead)) lead = 60000;
      delta = stim.random_batch(agents[victim].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd3);
      deliver_batch(pair, delta, BATCH_PREPARED);
      reload = reload_batch(agents[SUPERVISOR].model.shadow(), 16'd3);
      fabric.cut_kind = FRM_COMMIT;
      fabric.cut_mask = 1 << victim;
      start_commit(pair, 16'd3, 400000);
      begin
        int n;
        n = 0;
        while (!agents[SUPERVISOR].pending && n < 400000) begin
          @(negedge clock_if.clk);
          n++;
        end
      end
      check(agents[SUPERVISOR].pending && fabric.commit_seen && fabric.commit_batch == 16'd3,
            "the supervisor did not arm batch 3");
      check(fabric.votes_yes[victim] > 0, $sformatf("card %0d did not vote YES on batch 3", victim));
      activation = fabric.commit_time;

      // card 1 loses batch 3 and its vote with the reset
      reset_card(victim);
      check_empty(victim);
      fabric.closed[victim] = 1'b0;
      fabric.cut_kind = -1;
      fabric.cut_mask = 0;
      begin
        int n;
        n = 0;
        while (agents[victim].model.part.refusals == 0 && n < 200000) begin
          @(negedge clock_if.clk);
          n++;
        end
      end
      check(agents[victim].model.part.refused && agents[victim].model.part.refused_batch == 16'd3 &&
            agents[victim].model.part.refused_time == activation,
            $sformatf("model: card %0d kept no refused COMMIT of batch 3 at %0d", victim, activation));
      wait_coordinator_idle();
      agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
      check(status[5:4] == DECISION_COMMIT && status[31:16] == 16'd3,
            $sformatf("COORD_STATUS %h, expected batch 3 committed", status));
      agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, {16'h0, 16'(pair)}, 32'hFFFF_FFFF, "COORD_VOTES of batch 3");
      agents[victim].reg_read(REG_PART_STATUS, status);
      check(status[1:0] == DECISION_NONE && status[31:16] == 16'd0 && !status[2] && !status[6] && !status[7],
            $sformatf("card %0d: PART_STATUS %h after the refused COMMIT, expected no decision and nothing armed", victim,
                      status));
      check_protocol(1 << victim, "after the refused COMMIT of batch 3");
      check(agents[victim].flips == flips_before[victim], $sformatf("card %0d flipped on the refused COMMIT", victim));
      note($sformatf("card %0d refused the COMMIT of batch 3 for %0d", victim, activation));

      // batch 3 written again, armed by the refused COMMIT once it is prepared
      agents[victim].send_batch(reload);
      agents[victim].wait_batch_state(BATCH_PREPARED, 800000, status);
      check(status[2:0] == BATCH_PREPARED && status[31:16] == 16'd3,
            $sformatf("card %0d: BATCH_STATUS %h, expected batch 3 prepared", victim, status));
      agents[victim].settle_finished(agents[victim].now);
      check(agents[victim].pending && !agents[victim].late_expected,
            $sformatf("model: card %0d armed batch 3 %s", victim, agents[victim].pending ?
                      "after its activation time, the lead is too short for the rebuild" : "not at all"));
      agents[victim].reg_read(REG_PART_STATUS, status);
      agents[victim].reg_read(REG_PART_TIME_LO, low);
      agents[victim].reg_read(REG_PART_TIME_HI, high);
      check(status[2] && status[1:0] == DECISION_COMMIT && status[31:16] == 16'd3 && !status[7],
            $sformatf("card %0d: PART_STATUS %h, expected batch 3 committed and armed", victim, status));
      check({high, low} == activation, $sformatf("card %0d: PART_TIME %0d, the refused COMMIT carried %0d", victim,
                                                 {high, low}, activation));
      cover_hit("refused_commit_rewritten");
      note($sformatf("card %0d armed batch 3 at edge %0d, %0d edges before its flip", victim, agents[victim].now,
                     agents[victim].flip_due - agents[victim].now));

      // both cards flip in the activation cycle
      wait_flips(pair, flips_before, 1, int'(lead_cycles(lead)) + 20000, "batch 3");
      check(agents[victim].flip_edge == agents[SUPERVISOR].flip_edge,
            $sformatf("card %0d activated batch 3 at edge %0d, the supervisor at %0d", victim, agents[victim].flip_edge,
                      agents[SUPERVISOR].flip_edge));
      settle(pair, 400000);
      expect_irq(victim, IRQ_COMMIT, 1'b1, "after batch 3");
      expect_irq(victim, IRQ_LATE, 1'b0, "after batch 3");
      expect_irq(victim, IRQ_OUT_OF_SYNC, 1'b0, "after batch 3");
      check_protocol(pair, "after batch 3");
      check_epochs(pair);
      same_tables(victim, SUPERVISOR);
      for (int c = 0; c < card_count; c++)
        if (!pair[c])
          check(agents[c].flips == flips_before[c], $sformatf("card %0d outside the mask flipped", c));
      clear_irqs(pair);
      lead = saved_lead;

      // the next vote reports batch 3 committed at the refused COMMIT's time
      next = stim.random_batch(agents[SUPERVISOR].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd4);
      log_start = fabric.log.size();
      commit_round(pair, next, lead, 1'b1);
      found = 1'b0;
      for (int i = log_start; i < fabric.log.size(); i++) begin
        frame_t f;
        f = fabric.log[i].body();
        if (fabric.log[i].source == victim && f.header.kind == FRM_VOTE && f.info.batch == 16'd4 && !found) begin
          found = 1'b1;
          check(f.info.vote == VOTE_YES && f.info.last_batch == 16'd3 && f.info.last_decision == DECISION_COMMIT &&
                f.time_ns == activation,
                $sformatf("card %0d voted %0d on batch 4 with last %0d/%0d at %0d, expected YES after batch 3 committed at %0d",
                          victim, f.info.vote, f.info.last_batch, f.info.last_decision, f.time_ns, activation));
        end
      end
      check(found, $sformatf("card %0d sent no VOTE on batch 4", victim));
      check(agents[victim].flip_edge == agents[SUPERVISOR].flip_edge,
            $sformatf("card %0d activated batch 4 at edge %0d, the supervisor at %0d", victim, agents[victim].flip_edge,
                      agents[SUPERVISOR].flip_edge));
      check_protocol(pair, "after batch 4");
      for (int c = 0; c < card_count; c++) check_reachable(c);
      traffic_off(all_cards);
      check(cover_count("refused_commit_armed") > 0, "model: no batch armed by a refused COMMIT");
    endtask

    // first STATUS or VOTE that a card sent to the supervisor's current incarnation, from a place in the fabric log on
    function bit report_from(int card, int log_start, output frame_t report);
      report = '0;
      for (int i = log_start; i < fabric.log.size(); i++) begin
        frame_t f;
        f = fabric.log[i].body();
        if (fabric.log[i].source == card && (f.header.kind == FRM_STATUS || f.header.kind == FRM_VOTE) &&
            f.peer_incarnation == supervisor_incarnation()) begin
          report = f;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // card 2 misses COMMIT 3 and card 1 loses its acknowledgement, so both lag and batch 4 aborts on them; card 1 learns
    // that from the finished record and settles batch 4 once it is written, after it has reported to the recovery that
    // follows a supervisor reset, so the COMMIT of 3 that recovery sends is older than card 1's last decided batch
    task test_lagging_recovery();
      int leading;
      int lagging;
      int pair;
      int lines;
      int ack_wait;
      int log_start;
      int flips_before[CARDS];
      int flips_mid[CARDS];
      longint unsigned activation;
      bit [31:0] outcome[CARDS];
      bit [31:0] status;
      bit [31:0] low;
      bit [31:0] high;
      frame_t report;
      bf_batch third;
      bf_batch dropped;
      bf_batch fifth;
      bf_batch sixth;
      if (!COORD_EN) begin
        check(1'b0, "lagging_recovery needs the coordinator build");
        return;
      end
      leading = 1;
      lagging = 2;
      pair = (1 << leading) | (1 << lagging);
      ack_wait = 4000;
      min_results = 20000;
      chassis_start();
      lines = all_cards & ~(1 << SUPERVISOR);
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;

      // batch 3, card 2 cut off after its vote and card 1 as it takes the COMMIT
      agents[SUPERVISOR].reg_write(REG_COORD_ACK_WAIT, 32'(ack_wait));
      third = stim.random_batch(agents[leading].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd3);
      deliver_batch(all_cards, third, BATCH_PREPARED);
      fabric.hold_kind = FRM_COMMIT;
      fabric.hold_target = lagging;
      fabric.hold_cycles = 1_000_000;
      fabric.clear_decisions();
      fork
        decide(all_cards, all_cards & ~(1 << lagging), 16'd3, 400000, outcome);
        begin
          int n;
          n = 0;
          while (fabric.votes_yes[lagging] == 0 && n < 200000) begin
            @(negedge clock_if.clk);
            n++;
          end
          repeat (fabric.max_delay + 40) @(negedge clock_if.clk);
          fabric.cut_link(lagging);
        end
        begin
          int n;
          n = 0;
          while (!agents[leading].pending && n < 400000) begin
            @(negedge clock_if.clk);
            n++;
          end
          // the acknowledgement leaves the card some cycles after the COMMIT's last beat, so it is lost with the link
          check(agents[leading].pending, "COMMIT of batch 3 did not reach card 1");
          fabric.cut_link(leading);
        end
      join
      activation = fabric.commit_time;
      fabric.hold_kind = -1;
      expect_outcome(all_cards & ~(1 << lagging), outcome, 1'b1, 16'd3);
      begin
        int n;
        n = 0;
        do begin
          agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
          if (status[2:0] != 3'd0) agents[SUPERVISOR].wait_cycles(256);
          n += 256;
        end while (status[2:0] != 3'd0 && n < 4 * ack_wait + 20000);
      end
      check(status[2:0] == 3'd0 && status[8] && status[5:4] == DECISION_COMMIT && status[31:16] == 16'd3,
            $sformatf("COORD_STATUS %h, expected batch 3 committed without every acknowledgement", status));
      agents[SUPERVISOR].reg_expect(REG_COORD_UNACKED, 32'(pair), 32'hFFFF_FFFF, "COORD_UNACKED after batch 3");
      settle(all_cards & ~(1 << lagging), 400000);
      check(agents[lagging].batch_open && agents[lagging].flips == flips_before[lagging],
            $sformatf("model: card %0d took the COMMIT of batch 3 over a cut link", lagging));
      check_protocol(all_cards & ~(1 << lagging), "after batch 3");
      clear_irqs(all_cards & ~(1 << lagging));
      note($sformatf("batch 3 committed at %0d, cards %0d and %0d lag", activation, leading, lagging));

      // batch 4 asks the two lagging cards alone, which count as NACK votes and get no frame of it
      dropped = stim.random_batch(agents[leading].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd4);
      fifth = stim.random_batch(agents[leading].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd5);
      start_commit(pair, 16'd4, 20000);
      begin
        int n;
        n = 0;
        do begin
          agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
          if (status[2:0] != 3'd0 || status[31:16] != 16'd4) agents[SUPERVISOR].wait_cycles(256);
          n += 256;
        end while ((status[2:0] != 3'd0 || status[31:16] != 16'd4) && n < 4 * ack_wait + 20000);
      end
      check(status[2:0] == 3'd0 && status[5:4] == DECISION_ABORT && status[31:16] == 16'd4,
            $sformatf("COORD_STATUS %h, expected batch 4 aborted", status));
      agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, {16'(pair), 16'h0}, 32'hFFFF_FFFF, "COORD_VOTES of batch 4");
      agents[SUPERVISOR].reg_expect(REG_COORD_UNACKED, 32'(pair), 32'hFFFF_FFFF, "COORD_UNACKED after batch 4");
      foreach (fabric.log[i]) begin
        frame_t f;
        f = fabric.log[i].body();
        if (fabric.log[i].source == SUPERVISOR && pair[f.header.dst] && f.info.batch == 16'd4 &&
            (f.header.kind == FRM_PREPARE || f.header.kind == FRM_COMMIT || f.header.kind == FRM_ABORT))
          check(1'b0, $sformatf("lagging card %0d was sent %s", f.header.dst, fabric.log[i].text()));
      end

      // card 1 acknowledges a copy of COMMIT 3 once its link returns, and the STATUS request that ends its lag
      // carries batch 4's abort
      fabric.restore_link(leading);
      begin
        int n;
        n = 0;
        do begin
          agents[SUPERVISOR].reg_read(REG_COORD_UNACKED, status);
          if (status != 32'(1 << lagging)) agents[SUPERVISOR].wait_cycles(256);
          n += 256;
        end while (status != 32'(1 << lagging) && n < 100000);
        check(status == 32'(1 << lagging), $sformatf("COORD_UNACKED %h long after card %0d came back", status, leading));
      end
      begin
        int n;
        n = 0;
        while (!(agents[leading].model.part.finished && agents[leading].model.part.finished_batch == 16'd4) && n < 20000) begin
          @(negedge clock_if.clk);
          n++;
        end
      end
      check(agents[leading].model.part.finished && agents[leading].model.part.finished_batch == 16'd4 &&
            agents[leading].model.part.finished_decision == DECISION_ABORT,
            $sformatf("card %0d was sent no finished record of batch 4 aborted", leading));
      agents[leading].reg_read(REG_PART_STATUS, status);
      check(status[1:0] == DECISION_COMMIT && status[31:16] == 16'd3 && !status[2] && !status[6],
            $sformatf("card %0d: PART_STATUS %h, expected batch 3 committed as its last decision", leading, status));
      check_protocol(1 << leading, "after it left the lagging cards");
      agents[leading].wait_cycles(2000);
      note($sformatf("batch 4 aborted on the lag, card %0d knows it from the finished record", leading));

      // the supervisor forgets the lag and the finished record, and its recovery waits for card 2
      reset_card(SUPERVISOR);
      check_empty(SUPERVISOR);
      fabric.closed[SUPERVISOR] = 1'b0;
      send_all(lines & ~(1 << leading), fifth);
      log_start = fabric.log.size();
      start_commit(lines, 16'd5, 20000);
      begin
        int n;
        n = 0;
        while (!report_from(leading, log_start, report) && n < 200000) begin
          @(negedge clock_if.clk);
          n++;
        end
      end
      check(report_from(leading, log_start, report), $sformatf("card %0d did not report to recovery", leading));
      check(report.info.last_decision == DECISION_COMMIT && report.info.last_batch == 16'd3 && report.info.batch == '0 &&
            report.info.vote == VOTE_NONE && report.time_ns == activation,
            $sformatf("card %0d reported last %0d/%0d batch %0d vote %0d time %0d, expected batch 3 committed at %0d",
                      leading, report.info.last_batch, report.info.last_decision, report.info.batch, report.info.vote,
                      report.time_ns, activation));

      // batch 4 is written to card 1 only now, and the finished record settles it as aborted
      agents[leading].send_batch(dropped);
      begin
        int n;
        n = 0;
        do begin
          agents[leading].reg_read(REG_PART_STATUS, status);
          if (status[31:16] != 16'd4) agents[leading].wait_cycles(64);
          n += 64;
        end while (status[31:16] != 16'd4 && n < 400000);
      end
      check(status[31:16] == 16'd4 && status[1:0] == DECISION_ABORT && !status[7],
            $sformatf("card %0d: PART_STATUS %h, expected batch 4 aborted from the finished record", leading, status));
      agents[leading].settle_finished(agents[leading].now);
      check(!agents[leading].batch_open && agents[leading].model.part.last_batch == 16'd4 &&
            agents[leading].model.part.last_decision == DECISION_ABORT,
            $sformatf("model: card %0d did not settle batch 4 from the finished record", leading));
      agents[leading].send_batch(fifth);
      agents[leading].wait_batch_state(BATCH_PREPARED, 400000, status);
      check(status[2:0] == BATCH_PREPARED && status[31:16] == 16'd5,
            $sformatf("card %0d: BATCH_STATUS %h, expected batch 5 prepared", leading, status));
      expect_irq(leading, IRQ_OUT_OF_SYNC, 1'b0, "after batch 4 settled");
      check_protocol(1 << leading, "after batch 4 settled");
      clear_irqs(1 << leading);
      check(decision_count(FRM_COMMIT, 16'd3, supervisor_incarnation(), -1) == 0 &&
            decision_count(FRM_ABORT, 16'd3, supervisor_incarnation(), -1) == 0,
            "recovery decided batch 3 before card 2 reported");

      // card 2 reports, recovery sends COMMIT 3 at card 1's time
      // PREPARE 5 is held back from card 1 so that the state the stale COMMIT left is read before batch 5 moves on
      fabric.hold_kind = FRM_PREPARE;
      fabric.hold_target = leading;
      fabric.hold_cycles = 4000;
      fabric.restore_link(lagging);
      wait_flips(1 << lagging, flips_before, 1, 200000, "card 2 on the COMMIT of batch 3 from recovery");
      check(fabric.commit_seen && fabric.commit_batch == 16'd3 && fabric.commit_time == activation,
            $sformatf("recovery sent COMMIT of batch %0d at %0d, expected batch 3 at %0d", fabric.commit_batch,
                      fabric.commit_time, activation));
      check(agents[lagging].late_expected, $sformatf("card %0d received the COMMIT of batch 3 before its time", lagging));
      agents[lagging].reg_read(REG_PART_TIME_LO, low);
      agents[lagging].reg_read(REG_PART_TIME_HI, high);
      check({high, low} == activation, $sformatf("card %0d: PART_TIME %0d, batch 3 was armed for %0d", lagging, {high, low},
                                                 activation));
      expect_irq(lagging, IRQ_LATE, 1'b1, "after the COMMIT of batch 3 from recovery");
      expect_irq(lagging, IRQ_COMMIT, 1'b1, "after the COMMIT of batch 3 from recovery");
      begin
        int n;
        n = 0;
        while (agents[leading].model.part.stale_decisions == 0 && n < 200000) begin
          @(negedge clock_if.clk);
          n++;
        end
      end
      check(agents[leading].model.part.stale_decisions > 0, $sformatf("COMMIT of batch 3 did not reach card %0d", leading));
      note($sformatf("card %0d took the COMMIT of batch 3 at edge %0d", leading, agents[leading].stale_edge));
      agents[leading].wait_cycles(32);
      agents[leading].reg_read(REG_PART_STATUS, status);
      check(status[1:0] == DECISION_ABORT && status[31:16] == 16'd4 && !status[2],
            $sformatf("card %0d: PART_STATUS %h after the stale COMMIT of batch 3, expected batch 4 aborted and nothing armed",
                      leading, status));
      agents[leading].reg_read(REG_BATCH_STATUS, status);
      check(status[2:0] == BATCH_PREPARED && status[31:16] == 16'd5,
            $sformatf("card %0d: BATCH_STATUS %h after the stale COMMIT of batch 3, expected batch 5 prepared", leading, status));
      agents[leading].reg_read(REG_IRQ_STATUS, status);
      check(!status[IRQ_COMMIT] && !status[IRQ_ABORT] && !status[IRQ_LATE],
            $sformatf("card %0d: IRQ_STATUS %h after the stale COMMIT of batch 3, expected no decision", leading, status));
      check(agents[leading].flips == flips_before[leading] + 1,
            $sformatf("card %0d flipped on the stale COMMIT of batch 3", leading));
      check_protocol(lines, "after the COMMIT of batch 3 from recovery");
      fabric.hold_kind = -1;
      note($sformatf("card %0d activated batch 3 late, card %0d kept batch 4 as its last decision", lagging, leading));

      // batch 5, prepared by recovery, commits on every line card
      for (int c = 0; c < card_count; c++) flips_mid[c] = agents[c].flips;
      wait_flips(lines, flips_mid, 1, 600000, "batch 5 after recovery");
      for (int c = 0; c < card_count; c++)
        if (lines[c])
          check(agents[c].flip_edge == agents[leading].flip_edge,
                $sformatf("card %0d activated batch 5 at edge %0d, card %0d at %0d", c, agents[c].flip_edge, leading,
                          agents[leading].flip_edge));
      settle(lines, 100000);
      agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
      check(status[6] && status[5:4] == DECISION_COMMIT && status[31:16] == 16'd5,
            $sformatf("COORD_STATUS %h after recovery and batch 5", status));
      agents[SUPERVISOR].reg_expect(REG_COORD_UNACKED, 32'h0, 32'hFFFF_FFFF, "COORD_UNACKED after recovery");
      check_protocol(lines, "after batch 5");
      check_epochs(lines);
      clear_irqs(lines);

      // and so does the next one
      sixth = stim.random_batch(agents[leading].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd6);
      deliver_batch(lines, sixth, BATCH_PREPARED);
      coordinate(lines, 16'd6, lead, 400000, 600000, outcome);
      expect_outcome(lines, outcome, 1'b1, 16'd6);
      settle(lines, 400000);
      for (int c = 0; c < card_count; c++)
        if (lines[c])
          check(agents[c].flip_edge == agents[leading].flip_edge,
                $sformatf("card %0d activated batch 6 at edge %0d, card %0d at %0d", c, agents[c].flip_edge, leading,
                          agents[leading].flip_edge));
      check_protocol(lines, "after batch 6");
      check_epochs(lines);
      same_tables(lagging, leading);
      wait_coordinator_idle();
      cover_hit("stale_commit_after_recovery");
      for (int c = 1; c < card_count; c++) check_reachable(c);
      traffic_off(all_cards);
      check(cover_count("stale_commit_ignored") > 0, "model: no stale COMMIT ignored");
    endtask

    // one route under each of count distinct nodes of a level, from the active trees of the supervisor
    function void routes_under(int level, int count, bit family, int tree_vrfs[$], ref prefix_s picked[$]);
      bf_census census;
      bit nodes[int];
      census = census_walk(SUPERVISOR, 1 << agents[SUPERVISOR].model.active, "picking deletes");
      picked.delete();
      foreach (tree_vrfs[i]) begin
        bf_tree_shape t;
        prefix_s live[$];
        t = census.tree(agents[SUPERVISOR].model.active, tree_vrfs[i], family);
        if (t == null) continue;
        live_routes(SUPERVISOR, tree_vrfs[i], family, live);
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

    // a pool level held at its reserve, the guaranteed batch of deletes, a larger one that cannot fit, then every
    // route deleted a chunk at a time
    task test_pool_reserve();
      int tree_vrfs[$];
      int next_route[8];
      int size;
      int level;
      bit [31:0] free[POOL_LEVELS+1];
      int attempts;
      bit committed;
      int failed_mask;
      bit family;
      bf_batch batches[CARDS];
      prefix_s picked[$];
      min_results = 20000;
      family = IPV6_EN;
      tree_vrfs = '{0, 1, 2, 3};
      foreach (next_route[v]) next_route[v] = 0;
      lead_ns = 6000;
      bring_up(1);

      // growing batches take only the margin above the reserve, so single routes fail once it is gone
      size = 256;
      attempts = 0;
      forever begin
        bf_batch b;
        b = new_batch();
        for (int i = 0; i < size; i++) begin
          int v;
          v = tree_vrfs[i % tree_vrfs.size()];
          add_route(b, ascending_route(v, family, next_route[v]));
          next_route[v]++;
        end
        batches[SUPERVISOR] = b;
        try_batch(1, batches, $sformatf("after %0d added routes", size), committed, failed_mask);
        attempts++;
        read_pools(SUPERVISOR, free);
        note($sformatf("batch %0d of %0d routes %s, free %0d/%0d/%0d/%0d/%0d", b.number, size,
                       committed ? "committed" : "failed", free[1], free[2], free[3], free[4], free[5]));
        for (int l = 1; l <= POOL_LEVELS; l++)
          check(free[l] >= spec_reserve(l), $sformatf("POOL_FREE%0d %0d between batches, below its reserve %0d", l, free[l],
                                                       spec_reserve(l)));
        if (!committed) begin
          bit at_reserve;
          foreach (b.records[i]) void'(focus.pop_back());
          for (int i = 0; i < size; i++) next_route[tree_vrfs[i % tree_vrfs.size()]]--;
          if (size == 1) break;
          at_reserve = 1'b0;
          for (int l = 1; l <= POOL_LEVELS; l++) if (free[l] == spec_reserve(l)) at_reserve = 1'b1;
          size = at_reserve ? 1 : size / 2;
        end
        if (attempts > 60) begin
          check(1'b0, "no single route was refused within 60 batches");
          finish();
        end
      end

      // one route more needs a node the margin no longer has, so a level sits at its reserve
      level = 0;
      for (int l = 1; l <= POOL_LEVELS; l++) if (free[l] == spec_reserve(l)) level = l;
      check(level > 0, $sformatf("a single route was refused with free %0d/%0d/%0d/%0d/%0d, no level at its reserve", free[1],
                                 free[2], free[3], free[4], free[5]));
      if (level == 0) begin
        traffic_off(1);
        return;
      end
      note($sformatf("level %0d at its reserve of %0d after %0d batches", level, spec_reserve(level), attempts));
      cover_hit($sformatf("pool_reserve_level_%0d", level));

      // deletes under one node more than the level has free, so they cannot all be copied
      routes_under(level, free[level] + 1, family, tree_vrfs, picked);
      if (picked.size() > free[level]) begin
        bf_batch b;
        b = new_batch();
        foreach (picked[i]) delete_route(b, picked[i]);
        b.fill_covers(agents[SUPERVISOR].model.shadow());
        batches[SUPERVISOR] = b;
        try_batch(1, batches, $sformatf("with %0d deletes under distinct level-%0d nodes", picked.size(), level), committed,
                  failed_mask);
        check(!committed, $sformatf("%0d deletes needing %0d copies at level %0d prepared with %0d free", picked.size(),
                                    picked.size(), level, free[level]));
        cover_hit("pool_reserve_deletes_refused");
      end else begin
        note($sformatf("level %0d holds %0d nodes in the trees, no more than it has free, so no delete batch can exceed it",
                       level, picked.size()));
      end

      // the guaranteed batch, copied wholly from the reserve
      routes_under(level, SPEC_GUARANTEED_DELETES, family, tree_vrfs, picked);
      check(picked.size() == SPEC_GUARANTEED_DELETES, $sformatf("only %0d routes under distinct level-%0d nodes", picked.size(),
                                                                level));
      begin
        bf_batch b;
        b = new_batch();
        foreach (picked[i]) delete_route(b, picked[i]);
        b.fill_covers(agents[SUPERVISOR].model.shadow());
        batches[SUPERVISOR] = b;
        try_batch(1, batches, $sformatf("with the %0d guaranteed deletes", picked.size()), committed, failed_mask);
        check(committed, $sformatf("%0d deletes, the guaranteed batch, did not commit at the reserve of level %0d", picked.size(),
                                   level));
        cover_hit("pool_reserve_guaranteed_deletes");
      end

      // every route goes, a sorter chunk of deletes at a time
      forever begin
        bf_batch b;
        prefix_s live[$];
        live.delete();
        foreach (tree_vrfs[i]) begin
          prefix_s tree[$];
          live_routes(SUPERVISOR, tree_vrfs[i], family, tree);
          foreach (tree[k]) live.push_back(tree[k]);
        end
        if (live.size() == 0) break;
        b = new_batch();
        for (int i = 0; i < live.size() && i < SORTER_CHUNK; i++) delete_route(b, live[i]);
        b.fill_covers(agents[SUPERVISOR].model.shadow());
        batches[SUPERVISOR] = b;
        try_batch(1, batches, $sformatf("with %0d routes left", live.size()), committed, failed_mask);
        check(committed, $sformatf("a chunk of deletes did not commit with %0d routes left", live.size()));
        if (!committed) break;
      end
      read_pools(SUPERVISOR, free);
      for (int l = 1; l <= POOL_LEVELS; l++)
        check(free[l] == spec_pool_nodes(l), $sformatf("POOL_FREE%0d %0d with the table empty, the level holds %0d", l, free[l],
                                                       spec_pool_nodes(l)));
      check(cover_count("pool_reserve_guaranteed_deletes") > 0, "the guaranteed deletes were not tried");
      note($sformatf("table emptied, free %0d/%0d/%0d/%0d/%0d", free[1], free[2], free[3], free[4], free[5]));
      traffic_off(1);
    endtask
  endclass

endpackage
