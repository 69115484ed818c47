package bf_participant_test_pkg;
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
  import bf_pool_test_pkg::*;

  // batch states 1 and 5 of BATCH_STATUS, the builder applying records and restoring the shadow copy
  localparam int SPEC_BUILDING = 1;
  localparam int SPEC_REPLAYING = 5;
  // edges from the last beat of a frame until PART_STATUS is taken to show it
  localparam int FRAME_HANDLED = 16;
  localparam int HOLD_VOTE_TIMEOUT = 3000;

  // a register value read between the edges start and stop
  typedef struct {
    longint start;
    longint stop;
    bit [31:0] value;
  } reading_s;

  class bf_participant_tests extends bf_pool_tests;
    reading_s batch_log[$];
    reading_s part_log[$];
    bit watching;
    bit watch_ended;

    function new(bf_card_agent cards[$], bf_fabric network, bf_backdoor tables, string name);
      super.new(cards, network, tables, name);
      watching = 1'b0;
      watch_ended = 1'b1;
    endfunction

    virtual task run_more();
      case (test_name)
        "restore_vote": test_restore_vote();
        "held_later_abort": test_held_later_abort();
        default: super.run_more();
      endcase
    endtask

    // BATCH_STATUS back to back, with PART_STATUS between the reads when asked
    task watch_registers(int card, bit with_part);
      bf_card_agent a;
      a = agents[card];
      while (watching) begin
        reading_s r;
        r.start = a.now;
        a.reg_read(REG_BATCH_STATUS, r.value);
        r.stop = a.now;
        batch_log.push_back(r);
        if (with_part) begin
          r.start = a.now;
          a.reg_read(REG_PART_STATUS, r.value);
          r.stop = a.now;
          part_log.push_back(r);
        end
      end
      watch_ended = 1'b1;
    endtask

    task watch_on(int card, bit with_part);
      batch_log.delete();
      part_log.delete();
      watching = 1'b1;
      watch_ended = 1'b0;
      fork
        automatic int watched = card;
        automatic bit both = with_part;
        watch_registers(watched, both);
      join_none
    endtask

    task watch_off();
      watching = 1'b0;
      while (!watch_ended) @(negedge clock_if.clk);
    endtask

    static function bit [31:0] batch_value(bit [BATCH_W-1:0] number, int reason, int state);
      return {number, 8'h0, 4'(reason), 1'b0, 3'(state)};
    endfunction

    // PART_STATUS as the model gives it, with the PREPARE bit from the caller and no vote given
    function bit [31:0] part_expected(int card, bit prepare_open);
      bf_participant_model p;
      p = agents[card].model.part;
      return {p.last_batch, 8'h0, p.out_of_sync, p.held, 2'b00, prepare_open, agents[card].pending, 2'(p.last_decision)};
    endfunction

    function int first_reading(bit [31:0] value);
      foreach (batch_log[i]) if (batch_log[i].value == value) return i;
      return -1;
    endfunction

    function int vote_count(int card, bit [BATCH_W-1:0] number, int log_start);
      int count;
      count = 0;
      for (int i = log_start; i < fabric.log.size(); i++) begin
        frame_t f;
        f = fabric.log[i].body();
        if (fabric.log[i].source == card && f.header.kind == FRM_VOTE && f.info.batch == number) count++;
      end
      return count;
    endfunction

    // Every VOTE of a card for a failed batch from a place in the fabric log on. A frame is built before its last beat
    // leaves, and until the builder shows the batch failed its states only move on towards failed, so a reading of
    // BATCH_STATUS begun after that beat, ahead of the first reading that shows the batch failed or idle, proves the
    // vote was built too early. Once the card has taken an ABORT of the batch it has decided it, and no VOTE on it is
    // due any more.
    function int check_votes(int card, bit [BATCH_W-1:0] number, int reason, int log_start, bit [BATCH_W-1:0] last_batch,
                             decision_e last_decision, longint decided_edge);
      int failed_at;
      int votes;
      failed_at = -1;
      foreach (batch_log[i])
        if (batch_log[i].value[31:16] == number &&
            (batch_log[i].value[2:0] == 3'(BATCH_FAILED) || batch_log[i].value[2:0] == 3'(BATCH_IDLE))) begin
          failed_at = i;
          break;
        end
      votes = 0;
      for (int i = log_start; i < fabric.log.size(); i++) begin
        frame_t f;
        longint sent;
        f = fabric.log[i].body();
        if (fabric.log[i].source != card || f.header.kind != FRM_VOTE || f.info.batch != number) continue;
        votes++;
        sent = fabric.log[i].sent;
        if (decided_edge >= 0 && sent > decided_edge + FRAME_HANDLED) begin
          check(1'b0, $sformatf("card %0d: VOTE on batch %0d at edge %0d (vote %0d reason %0d state %0d last %0d/%0d) after it took the ABORT of the batch at edge %0d",
                                card, number, sent, f.info.vote, f.info.reason, f.info.state, f.info.last_batch,
                                f.info.last_decision, decided_edge));
          continue;
        end
        check(f.info.vote == VOTE_NACK && int'(f.info.reason) == reason && f.info.state == 3'(BATCH_FAILED),
              $sformatf("card %0d: VOTE on batch %0d at edge %0d gives vote %0d reason %0d state %0d, expected NACK, reason %0d and state %0d",
                        card, number, sent, f.info.vote, f.info.reason, f.info.state, reason, BATCH_FAILED));
        check(f.info.last_batch == last_batch && f.info.last_decision == last_decision,
              $sformatf("card %0d: VOTE on batch %0d reports last %0d/%0d, expected %0d/%0d", card, number,
                        f.info.last_batch, f.info.last_decision, last_batch, last_decision));
        for (int j = 0; j < batch_log.size() && (failed_at < 0 || j < failed_at); j++) begin
          if (batch_log[j].start > sent) begin
            check(1'b0, $sformatf("card %0d: VOTE on batch %0d left at edge %0d while BATCH_STATUS read from edge %0d still showed %h",
                                  card, number, sent, batch_log[j].start, batch_log[j].value));
            break;
          end
        end
      end
      return votes;
    endfunction

    task wait_prepare_open(int card, bit [BATCH_W-1:0] number);
      bit [31:0] status;
      int n;
      n = 0;
      do begin
        agents[card].reg_read(REG_PART_STATUS, status);
        if (!status[3]) agents[card].wait_cycles(16);
        n += 16;
      end while (!status[3] && n < 20000);
      check(status == part_expected(card, 1'b1), $sformatf("card %0d: PART_STATUS %h after PREPARE %0d, expected %h", card,
                                                           status, number, part_expected(card, 1'b1)));
    endtask

    // next hops, then a group of size 0, which is malformed
    function bf_batch malformed_batch(bit [BATCH_W-1:0] number, int hops);
      bf_batch b;
      bf_record r;
      b = new(number);
      for (int i = 0; i < hops; i++) begin
        r = new(REC_NH_SET);
        r.nh_index = NH_W'($urandom_range(stim.nh_entries - 1));
        r.nh_data = $urandom;
        b.records.push_back(r);
      end
      r = stim.random_group($urandom_range(stim.group_entries - 1));
      r.size = 0;
      b.records.push_back(r);
      return b;
    endfunction

    // runs of equal readings, for the log
    function void note_readings(string what);
      string text;
      int first;
      text = "";
      first = 0;
      for (int i = 1; i <= batch_log.size(); i++)
        if (i == batch_log.size() || batch_log[i].value != batch_log[first].value) begin
          text = {text, $sformatf(" %h@%0d-%0d", batch_log[first].value, batch_log[first].start, batch_log[i - 1].stop)};
          first = i;
        end
      note($sformatf("%s: BATCH_STATUS%s", what, text));
    endfunction

    // PREPARE to the idle card alone, then a batch that fails there, grown until a pool level runs out where asked;
    // no VOTE until the builder shows the batch failed, then NACK with the reason and state 3, and the abort on it
    task failing_round(int victim, bf_batch b, int reason, bit grow, bit restore_needed, bit [31:0] pools[POOL_LEVELS+1],
                       output bf_batch grown, output bit [31:0] records);
      int log_start;
      int votes;
      bit [BATCH_W-1:0] last_batch;
      decision_e last_decision;
      bit [31:0] status;
      last_batch = agents[victim].model.part.last_batch;
      last_decision = agents[victim].model.part.last_decision;
      grown = b;
      records = '0;

      log_start = fabric.log.size();
      start_commit(1 << victim, b.number, 400000);
      wait_prepare_open(victim, b.number);
      agents[victim].wait_cycles(500);
      check(vote_count(victim, b.number, log_start) == 0, $sformatf("card %0d voted on batch %0d while idle", victim, b.number));

      // the batch fails, is discarded to its batch end and restored
      watch_on(victim, 1'b0);
      if (grow) begin
        exhaust(victim, b, grown);
        agents[victim].reg_read(REG_BATCH_RECORDS, records);
      end else agents[victim].send_batch(b);
      agents[victim].wait_irq(1 << IRQ_ABORT, 400000, status);
      check(status[IRQ_ABORT] && !status[IRQ_COMMIT], $sformatf("card %0d: IRQ_STATUS %h, expected batch %0d aborted", victim,
                                                               status, b.number));
      if (!status[IRQ_ABORT]) begin
        watch_off();
        finish();
      end
      agents[victim].wait_batch_state(BATCH_IDLE, 100000, status);
      check(status[2:0] == BATCH_IDLE, $sformatf("card %0d: BATCH_STATUS %h after the abort of batch %0d", victim, status,
                                                 b.number));
      watch_off();
      note_readings($sformatf("batch %0d", b.number));

      // the votes against the readings
      if (restore_needed)
        check(first_reading(batch_value(b.number, reason, SPEC_REPLAYING)) >= 0,
              $sformatf("card %0d: BATCH_STATUS never read %h", victim, batch_value(b.number, reason, SPEC_REPLAYING)));
      check(first_reading(batch_value(b.number, reason, BATCH_FAILED)) >= 0,
            $sformatf("card %0d: BATCH_STATUS never read %h", victim, batch_value(b.number, reason, BATCH_FAILED)));
      votes = check_votes(victim, b.number, reason, log_start, last_batch, last_decision, agents[victim].abort_edge);
      check(votes > 0, $sformatf("card %0d sent no VOTE on batch %0d", victim, b.number));
      wait_coordinator_idle();
      agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
      check(status[5:4] == DECISION_ABORT && status[31:16] == b.number && !status[7],
            $sformatf("COORD_STATUS %h, expected batch %0d aborted on the NACK", status, b.number));
      agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, {16'(1 << victim), 16'h0}, 32'hFFFF_FFFF, "COORD_VOTES");
      agents[victim].reg_expect(REG_PART_STATUS, part_expected(victim, 1'b0), 32'hFFFF_FFC7, "PART_STATUS after the abort");
      expect_pools(victim, pools, $sformatf("after the abort of batch %0d", b.number));
      check_protocol(1 << victim, $sformatf("after batch %0d", b.number));
      check_epochs(all_cards);
      clear_irqs(1 << victim);
      note($sformatf("batch %0d aborted on %0d VOTE frames", b.number, votes));
    endtask

    // the first VOTE of a card on a batch from a place in the fabric log on, for a message
    function string first_vote(int card, bit [BATCH_W-1:0] number, int log_start);
      for (int i = log_start; i < fabric.log.size(); i++) begin
        frame_t f;
        f = fabric.log[i].body();
        if (fabric.log[i].source == card && f.header.kind == FRM_VOTE && f.info.batch == number)
          return $sformatf("at edge %0d: %s", fabric.log[i].sent, fabric.log[i].text());
      end
      return "none";
    endfunction

    // ABORT 4 reaches the idle card and is held, then batch 4 is written whole and prepares, and the held ABORT
    // discards it as soon as the builder shows it, so the card never votes on batch 4
    task held_then_prepared(int victim, bf_batch b, int log_start);
      int taken_before;
      int held_reads;
      int taken_reads;
      int wrong;
      int votes;
      bit [31:0] status;
      bit [31:0] held_value;
      bit [31:0] taken_value;
      longint edge_before;
      longint delivered;

      edge_before = agents[victim].abort_edge;
      fabric.closed[victim] = 1'b0;
      begin
        int n;
        n = 0;
        while (agents[victim].abort_edge == edge_before && n < 4000) begin
          @(negedge clock_if.clk);
          n++;
        end
      end
      delivered = agents[victim].abort_edge;
      check(delivered != edge_before, $sformatf("card %0d took no ABORT of batch %0d", victim, b.number));
      check(agents[victim].model.part.held && agents[victim].model.part.held_batch == b.number,
            $sformatf("model: card %0d does not hold the ABORT of batch %0d", victim, b.number));
      agents[victim].wait_cycles(FRAME_HANDLED);
      held_value = part_expected(victim, 1'b0);
      agents[victim].reg_expect(REG_PART_STATUS, held_value, 32'hFFFF_FFC7, "PART_STATUS with the ABORT held on the idle card");
      agents[victim].reg_read(REG_BATCH_STATUS, status);
      check(status[2:0] == BATCH_IDLE, $sformatf("card %0d: BATCH_STATUS %h before batch %0d is written, expected idle", victim,
                                                 status, b.number));
      check(vote_count(victim, b.number, log_start) == 0,
            $sformatf("card %0d voted on batch %0d while idle, %s", victim, b.number, first_vote(victim, b.number, log_start)));
      note($sformatf("ABORT of batch %0d delivered to idle card %0d at edge %0d and held", b.number, victim, delivered));

      // batch 4 written whole under back-to-back reads
      taken_before = cover_count("held_abort_taken");
      watch_on(victim, 1'b1);
      agents[victim].send_batch(b);
      check(cover_count("held_abort_taken") > taken_before,
            $sformatf("model: the held ABORT of batch %0d was not taken when the batch was written", b.number));
      taken_value = part_expected(victim, 1'b0);
      agents[victim].wait_irq(1 << IRQ_ABORT, 400000, status);
      check(status[IRQ_ABORT] && status[IRQ_BIT_PREPARED] && !status[IRQ_FAILED] && !status[IRQ_COMMIT],
            $sformatf("card %0d: IRQ_STATUS %h, expected batch %0d prepared and aborted", victim, status, b.number));
      agents[victim].wait_batch_state(BATCH_IDLE, 100000, status);
      check(status[2:0] == BATCH_IDLE && status[31:16] == b.number,
            $sformatf("card %0d: BATCH_STATUS %h after the held ABORT, expected batch %0d discarded", victim, status, b.number));
      agents[victim].wait_cycles(200);
      watch_off();
      note_readings($sformatf("batch %0d", b.number));
      note($sformatf("BATCH_STATUS %s %h", first_reading(batch_value(b.number, 0, BATCH_PREPARED)) >= 0 ? "read" : "never read",
                     batch_value(b.number, 0, BATCH_PREPARED)));

      // held until the builder can show batch 4, taken once it has discarded it
      held_reads = 0;
      taken_reads = 0;
      wrong = 0;
      foreach (part_log[i]) begin
        int previous;
        int next;
        bit [31:0] expected;
        previous = -1;
        next = -1;
        foreach (batch_log[j]) begin
          if (batch_log[j].stop <= part_log[i].start) previous = j;
          if (batch_log[j].start >= part_log[i].stop && next < 0) next = j;
        end
        if (next >= 0 && (batch_log[next].value[2:0] == 3'(SPEC_BUILDING) || batch_log[next].value[31:16] != b.number)) begin
          expected = held_value;
          held_reads++;
        end else if (previous >= 0 && batch_log[previous].value[31:16] == b.number &&
                     batch_log[previous].value[2:0] == 3'(BATCH_IDLE)) begin
          expected = taken_value;
          taken_reads++;
        end else continue;
        if ((part_log[i].value & 32'hFFFF_FFC7) != (expected & 32'hFFFF_FFC7)) begin
          if (wrong == 0)
            check(1'b0, $sformatf("card %0d: PART_STATUS read from edge %0d shows %h, expected %h under FFFF_FFC7", victim,
                                  part_log[i].start, part_log[i].value, expected));
          wrong++;
        end
      end
      check(held_reads > 0 && taken_reads > 0,
            $sformatf("card %0d: %0d PART_STATUS reads before the builder could show batch %0d and %0d after its discard",
                      victim, held_reads, b.number, taken_reads));
      note($sformatf("%0d of %0d PART_STATUS reads with the ABORT held and %0d after it was taken differ", wrong, held_reads,
                     taken_reads));

      votes = vote_count(victim, b.number, log_start);
      check(votes == 0, $sformatf("card %0d: %0d VOTE frames on batch %0d after its ABORT was held, the first %s", victim,
                                  votes, b.number, first_vote(victim, b.number, log_start)));
    endtask

    // batch 3 fails on an idle card that was asked for it; then batch 4, whose ABORT must wait while the builder
    // restores it, or with +pool the first records of batch 3 up to its refusal, so that the restore follows the batch end,
    // or with +prepared batch 4 without its group of size 0, whose ABORT the idle card holds before it is written
    task test_restore_vote();
      int victim;
      int flips_before[CARDS];
      bit pool;
      bit prepared;
      bit [BATCH_W-1:0] last_batch;
      decision_e last_decision;
      bit [31:0] status;
      bit [31:0] records;
      bit [31:0] pools[POOL_LEVELS+1];
      bf_batch bad;
      bf_batch grown;
      prefix_s changed[$];
      int log_start;
      if (!COORD_EN) begin
        check(1'b0, "restore_vote needs the coordinator build");
        return;
      end
      victim = 2;
      pool = $test$plusargs("pool");
      prepared = $test$plusargs("prepared");
      min_results = 20000;
      chassis_start();
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;
      read_pools(victim, pools);

      if (pool) begin
        // The builder restores from the failure on, so a batch end written long after the refusal leaves no
        // restore to see. The refused batch is therefore written again only up to the refusal, where BATCH_RECORDS
        // stood, with its batch end right behind.
        bf_batch exact;
        bf_batch unused;
        bad = stim.random_batch(agents[victim].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd3);
        failing_round(victim, bad, FAIL_POOL, 1'b1, 1'b0, pools, grown, records);
        exact = new(16'd4);
        for (int i = 0; i < grown.records.size() && i < int'(records) + 2; i++) exact.records.push_back(grown.records[i]);
        note($sformatf("batch 3 of %0d records refused with BATCH_RECORDS at %0d, batch 4 takes its first %0d",
                       grown.records.size(), records, exact.records.size()));
        failing_round(victim, exact, FAIL_POOL, 1'b0, 1'b1, pools, unused, records);
      end else begin
        bad = malformed_batch(16'd3, $urandom_range(12, 1));
        note($sformatf("batch 3: %0d next-hop records, then a group of size 0", bad.records.size() - 1));
        failing_round(victim, bad, FAIL_MALFORMED, 1'b0, 1'b1, pools, grown, records);
      end
      check(agents[victim].flips == flips_before[victim], $sformatf("card %0d flipped on a failed batch", victim));

      if (!pool) begin
        // batch 4 is written whole once its vote has timed out, with the ABORT kept off the card
        // The builder restores the shadow from the failure on, so the malformed record comes late and right before
        // the batch end, and the routes and next hops ahead of it leave a long restore once the batch end is taken.
        last_batch = agents[victim].model.part.last_batch;
        last_decision = agents[victim].model.part.last_decision;
        begin
          bf_batch routes;
          bf_batch tail;
          routes = stim.random_batch(agents[victim].model.shadow(), vrfs, 30, stim.group_entries, IPV6_EN, 16'd4);
          tail = malformed_batch(16'd4, 12);
          bad = new(16'd4);
          foreach (routes.records[i]) begin
            bad.records.push_back(routes.records[i]);
            if (routes.records[i].kind == REC_ROUTE_ADD || routes.records[i].kind == REC_ROUTE_DEL)
              changed.push_back(routes.records[i].prefix());
          end
          foreach (tail.records[i]) if (!prepared || i < tail.records.size() - 1) bad.records.push_back(tail.records[i]);
        end
        log_start = fabric.log.size();
        start_commit(1 << victim, 16'd4, HOLD_VOTE_TIMEOUT);
        wait_prepare_open(victim, 16'd4);
        fabric.closed[victim] = 1'b1;
        begin
          int n;
          n = 0;
          while (decision_count(FRM_ABORT, 16'd4, supervisor_incarnation(), victim) == 0 && n < HOLD_VOTE_TIMEOUT + 20000)
          begin
            @(negedge clock_if.clk);
            n++;
          end
        end
        check(decision_count(FRM_ABORT, 16'd4, supervisor_incarnation(), victim) > 0, "no ABORT of batch 4 after its vote timeout");

        if (prepared) held_then_prepared(victim, bad, log_start);
        else begin
          int restored;
          int bracketed;
          int wrong;
          bit restoring;
          bit [31:0] restore_value;
          bit [31:0] held_mask;
          bit [31:0] held_value;
          longint edge_before;
          longint delivered;

          // the ABORT is let through once a read shows the restore
          watch_on(victim, 1'b1);
          restore_value = batch_value(16'd4, FAIL_MALFORMED, SPEC_REPLAYING);
          agents[victim].send_batch(bad);
          restoring = 1'b0;
          begin
            int n;
            n = 0;
            while (!restoring && n < 20000) begin
              @(negedge clock_if.clk);
              n++;
              if (batch_log.size() > 0) begin
                if (batch_log[batch_log.size() - 1].value == restore_value) restoring = 1'b1;
                else if (batch_log[batch_log.size() - 1].value[31:16] == 16'd4) break;
              end
            end
          end
          check(restoring, $sformatf("card %0d: BATCH_STATUS never read %h after the batch end of batch 4", victim,
                                     restore_value));
          edge_before = agents[victim].abort_edge;
          fabric.closed[victim] = 1'b0;
          begin
            int n;
            n = 0;
            while (agents[victim].abort_edge == edge_before && n < 4000) begin
              @(negedge clock_if.clk);
              n++;
            end
          end
          delivered = agents[victim].abort_edge;
          check(delivered != edge_before, $sformatf("card %0d took no ABORT of batch 4", victim));
          agents[victim].wait_irq(1 << IRQ_ABORT, 100000, status);
          check(status[IRQ_ABORT] && !status[IRQ_COMMIT], $sformatf("card %0d: IRQ_STATUS %h, expected batch 4 aborted", victim,
                                                                   status));
          agents[victim].wait_batch_state(BATCH_IDLE, 100000, status);
          check(status[2:0] == BATCH_IDLE, $sformatf("card %0d: BATCH_STATUS %h after the abort of batch 4", victim, status));
          agents[victim].wait_cycles(200);
          watch_off();
          note_readings("batch 4");
          note($sformatf("ABORT of batch 4 delivered to card %0d at edge %0d", victim, delivered));

          // while the restore goes on after the ABORT's arrival, the ABORT is the last decision and waits
          restored = 0;
          foreach (batch_log[i]) if (batch_log[i].start > delivered && batch_log[i].value == restore_value) restored++;
          check(restored > 0, $sformatf("card %0d: the ABORT of batch 4 arrived at edge %0d, after the builder had restored it",
                                        victim, delivered));
          held_mask = 32'hFFFF_00C7;
          held_value = {16'd4, 8'h0, 1'b0, 1'b1, 3'b000, 1'b0, 2'(DECISION_ABORT)};
          bracketed = 0;
          wrong = 0;
          foreach (part_log[i]) begin
            int previous;
            int next;
            if (part_log[i].start <= delivered + FRAME_HANDLED) continue;
            previous = -1;
            next = -1;
            foreach (batch_log[j]) begin
              if (batch_log[j].stop <= part_log[i].start) previous = j;
              if (batch_log[j].start >= part_log[i].stop && next < 0) next = j;
            end
            if (previous < 0 || next < 0 || batch_log[previous].value != restore_value || batch_log[next].value != restore_value)
              continue;
            bracketed++;
            if ((part_log[i].value & held_mask) != held_value) begin
              if (wrong == 0)
                check(1'b0, $sformatf("card %0d: PART_STATUS read from edge %0d shows %h while the builder restores batch 4, expected %h under %h",
                                      victim, part_log[i].start, part_log[i].value, held_value, held_mask));
              wrong++;
            end
          end
          check(bracketed > 0, $sformatf("card %0d: no PART_STATUS read between the ABORT and the end of the restore", victim));
          note($sformatf("%0d of %0d PART_STATUS reads while batch 4 was restored after its ABORT arrived differ from %h", wrong,
                         bracketed, held_value));

          void'(check_votes(victim, 16'd4, FAIL_MALFORMED, log_start, last_batch, last_decision, delivered));
        end

        agents[victim].reg_read(REG_PART_STATUS, status);
        check(status[31:16] == 16'd4 && status[1:0] == DECISION_ABORT && !status[6] && !status[2] && !status[7],
              $sformatf("card %0d: PART_STATUS %h after the held ABORT of batch 4, expected batch 4 aborted, nothing held", victim,
                        status));
        wait_coordinator_idle();
        agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
        check(status[5:4] == DECISION_ABORT && status[31:16] == 16'd4 && status[7],
              $sformatf("COORD_STATUS %h, expected batch 4 aborted by the vote timeout", status));
        agents[SUPERVISOR].reg_expect(REG_COORD_VOTES, 32'h0, 32'hFFFF_FFFF, "COORD_VOTES after the vote timeout of batch 4");
        expect_pools(victim, pools, "after the abort of batch 4");
        check(agents[victim].flips == flips_before[victim], $sformatf("card %0d flipped on batch 4", victim));
        check_protocol(1 << victim, "after batch 4");
        check_epochs(all_cards);
        clear_irqs(1 << victim);
      end

      // the next batch commits on every card, and lookups at the routes of batch 4 answer without them
      begin
        bf_batch next;
        next = stim.random_batch(agents[1].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd5);
        commit_round(all_cards, next, lead, 1'b1);
        same_flip_edge(all_cards, next.number);
      end
      if (changed.size() > 0) begin
        // the lookups of look_at draw from the update tests' own stimulus handle, which this class hides
        bf_update_tests update_view;
        update_view = this;
        update_view.stim = stim;
        look_at(victim, changed);
      end
      check_protocol(all_cards, "after the last batch");
      check_reachable(victim);
      traffic_off(all_cards);
    endtask

    // batch 3 prepared on card 1 with no PREPARE, then ABORT 4: batch 3 is settled from the record the ABORT gives,
    // and PART_STATUS keeps the ABORT of batch 4 held until the builder shows batch 4
    task test_held_later_abort();
      int holder;
      int log_start;
      int readings;
      int wrong;
      int flips_before[CARDS];
      bit found;
      longint edge_before;
      longint delivered;
      bit [31:0] status;
      bit [31:0] held_value;
      bit [31:0] pools[POOL_LEVELS+1];
      bf_batch third;
      bf_batch fourth;
      bf_batch fifth;
      if (!COORD_EN) begin
        check(1'b0, "held_later_abort needs the coordinator build");
        return;
      end
      holder = 1;
      min_results = 20000;
      chassis_start();
      for (int c = 0; c < card_count; c++) flips_before[c] = agents[c].flips;
      read_pools(holder, pools);

      third = stim.random_batch(agents[holder].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd3);
      deliver_batch(1 << holder, third, BATCH_PREPARED);
      agents[holder].reg_expect(REG_PART_STATUS, part_expected(holder, 1'b0), 32'hFFFF_FFC7, "PART_STATUS with batch 3 prepared");

      // PREPARE 4 is lost on the cut link, and the ABORT after its vote timeout waits there
      fabric.cut_link(holder);
      start_commit(1 << holder, 16'd4, HOLD_VOTE_TIMEOUT);
      begin
        int n;
        n = 0;
        while (decision_count(FRM_ABORT, 16'd4, supervisor_incarnation(), holder) == 0 && n < HOLD_VOTE_TIMEOUT + 20000) begin
          @(negedge clock_if.clk);
          n++;
        end
      end
      check(decision_count(FRM_ABORT, 16'd4, supervisor_incarnation(), holder) > 0, "no ABORT of batch 4 after its vote timeout");
      agents[holder].reg_read(REG_BATCH_STATUS, status);
      check(status[2:0] == BATCH_PREPARED && status[31:16] == 16'd3,
            $sformatf("card %0d: BATCH_STATUS %h before the ABORT, expected batch 3 prepared", holder, status));

      // the link returns, ABORT 4 is held and batch 3 is aborted from the record it gives
      watch_on(holder, 1'b1);
      edge_before = agents[holder].abort_edge;
      fabric.restore_link(holder);
      begin
        int n;
        n = 0;
        while (agents[holder].abort_edge == edge_before && n < 8000) begin
          @(negedge clock_if.clk);
          n++;
        end
      end
      delivered = agents[holder].abort_edge;
      check(delivered != edge_before, $sformatf("card %0d took no ABORT of batch 4", holder));
      check(agents[holder].model.part.held && agents[holder].model.part.held_batch == 16'd4 && !agents[holder].batch_open,
            $sformatf("model: card %0d does not hold the ABORT of batch 4 with batch 3 settled", holder));
      held_value = part_expected(holder, 1'b0);
      agents[holder].wait_cycles(FRAME_HANDLED);
      begin
        bit [31:0] low;
        bit [31:0] high;
        agents[holder].reg_read(REG_PART_TIME_LO, low);
        agents[holder].reg_read(REG_PART_TIME_HI, high);
        check({high, low} == 64'd0, $sformatf("card %0d: PART_TIME %0d with the ABORT of batch 4 held, expected 0", holder,
                                              {high, low}));
      end
      agents[holder].wait_irq(1 << IRQ_ABORT, 100000, status);
      check(status[IRQ_ABORT] && !status[IRQ_COMMIT], $sformatf("card %0d: IRQ_STATUS %h, expected batch 3 aborted", holder,
                                                               status));
      agents[holder].wait_batch_state(BATCH_IDLE, 100000, status);
      check(status[2:0] == BATCH_IDLE && status[31:16] == 16'd3,
            $sformatf("card %0d: BATCH_STATUS %h, expected batch 3 discarded", holder, status));
      agents[holder].wait_cycles(3000);
      watch_off();
      readings = 0;
      wrong = 0;
      foreach (part_log[i]) begin
        if (part_log[i].start <= delivered + FRAME_HANDLED) continue;
        readings++;
        if (part_log[i].value != held_value) begin
          if (wrong == 0)
            check(1'b0, $sformatf("card %0d: PART_STATUS read from edge %0d shows %h, expected %h while batch 4 is not shown",
                                  holder, part_log[i].start, part_log[i].value, held_value));
          wrong++;
        end
      end
      check(readings > 0, $sformatf("card %0d: no PART_STATUS read after the ABORT of batch 4", holder));
      note($sformatf("ABORT of batch 4 delivered at edge %0d, %0d of %0d later PART_STATUS reads differ from %h", delivered,
                     wrong, readings, held_value));
      expect_irq(holder, bf_protocol_test_pkg::IRQ_OUT_OF_SYNC, 1'b0, "after batch 3 was settled");
      check_protocol(1 << holder, "after ABORT 4");
      expect_pools(holder, pools, "after batch 3 was settled");
      wait_coordinator_idle();
      agents[SUPERVISOR].reg_read(REG_COORD_STATUS, status);
      check(status[5:4] == DECISION_ABORT && status[31:16] == 16'd4 && status[7],
            $sformatf("COORD_STATUS %h, expected batch 4 aborted by the vote timeout", status));
      agents[holder].reg_expect(REG_PART_TIME_LO, 32'h0, 32'hFFFF_FFFF, "PART_TIME_LO with the ABORT of batch 4 held");
      agents[holder].reg_expect(REG_PART_TIME_HI, 32'h0, 32'hFFFF_FFFF, "PART_TIME_HI with the ABORT of batch 4 held");
      clear_irqs(1 << holder);

      // batch 4 written, and discarded by the held ABORT once the builder shows it
      fourth = stim.random_batch(agents[holder].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd4);
      watch_on(holder, 1'b1);
      agents[holder].send_batch(fourth);
      agents[holder].wait_irq(1 << IRQ_ABORT, 400000, status);
      check(status[IRQ_ABORT] && !status[IRQ_COMMIT], $sformatf("card %0d: IRQ_STATUS %h, expected batch 4 aborted", holder,
                                                               status));
      agents[holder].wait_batch_state(BATCH_IDLE, 100000, status);
      watch_off();
      readings = 0;
      wrong = 0;
      foreach (part_log[i]) begin
        int next;
        next = -1;
        foreach (batch_log[j])
          if (batch_log[j].start >= part_log[i].stop) begin
            next = j;
            break;
          end
        if (next < 0 || batch_log[next].value[31:16] == 16'd4) continue;
        readings++;
        if (part_log[i].value != held_value) begin
          if (wrong == 0)
            check(1'b0, $sformatf("card %0d: PART_STATUS read from edge %0d shows %h before the builder showed batch 4, expected %h",
                                  holder, part_log[i].start, part_log[i].value, held_value));
          wrong++;
        end
      end
      check(readings > 0, $sformatf("card %0d: no PART_STATUS read while batch 4 was built", holder));
      note($sformatf("%0d of %0d PART_STATUS reads while batch 4 was built differ from %h", wrong, readings, held_value));
      check(cover_count("held_abort_taken") > 0, "model: the held ABORT of batch 4 was not taken");
      agents[holder].reg_expect(REG_PART_STATUS, part_expected(holder, 1'b0), 32'hFFFF_FFFF,
                                "PART_STATUS after the held ABORT of batch 4");
      expect_pools(holder, pools, "after the held ABORT of batch 4");
      check(agents[holder].flips == flips_before[holder], $sformatf("card %0d flipped on batch 3 or 4", holder));
      check_protocol(1 << holder, "after batch 4");
      check_epochs(all_cards);
      clear_irqs(1 << holder);

      // batch 5 commits everywhere, and card 1 reports batch 4 aborted
      log_start = fabric.log.size();
      fifth = stim.random_batch(agents[holder].model.shadow(), vrfs, 20, stim.group_entries, IPV6_EN, 16'd5);
      commit_round(all_cards, fifth, lead, 1'b1);
      same_flip_edge(all_cards, 16'd5);
      found = 1'b0;
      for (int i = log_start; i < fabric.log.size() && !found; i++) begin
        frame_t f;
        f = fabric.log[i].body();
        if (fabric.log[i].source == holder && f.header.kind == FRM_VOTE && f.info.batch == 16'd5) begin
          found = 1'b1;
          check(f.info.vote == VOTE_YES && f.info.state == 3'(BATCH_PREPARED) && f.info.last_batch == 16'd4 &&
                f.info.last_decision == DECISION_ABORT,
                $sformatf("card %0d: VOTE on batch 5 gives vote %0d state %0d last %0d/%0d, expected YES on batch 5 prepared after batch 4 aborted",
                          holder, f.info.vote, f.info.state, f.info.last_batch, f.info.last_decision));
        end
      end
      check(found, $sformatf("card %0d sent no VOTE on batch 5", holder));
      check_protocol(all_cards, "after batch 5");
      check_reachable(holder);
      traffic_off(all_cards);
      check(cover_count("held_abort_behind_batch") > 0, "model: no ABORT held behind an earlier batch");
    endtask
  endclass

endpackage
