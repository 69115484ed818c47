package bf_tb_pkg;
  import bf_pkg::*;
  import bf_model_pkg::*;
  import bf_tb_cover_pkg::*;

  // register map
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_BUILD = 16'h0004;
  localparam bit [15:0] REG_CARD = 16'h0008;
  localparam bit [15:0] REG_STATUS = 16'h000C;
  localparam bit [15:0] REG_CQ_WINDOW = 16'h0020;
  localparam bit [15:0] REG_CQ_FREE = 16'h0024;
  localparam bit [15:0] REG_BATCH_STATUS = 16'h0030;
  localparam bit [15:0] REG_BATCH_RECORDS = 16'h0034;
  localparam bit [15:0] REG_BATCH_CYCLES = 16'h0038;
  localparam bit [15:0] REG_POOL_FREE1 = 16'h0040;
  localparam bit [15:0] REG_CORR_COUNT = 16'h0060;
  localparam bit [15:0] REG_CORR_WHERE = 16'h0064;
  localparam bit [15:0] REG_UNCORR_COUNT = 16'h0068;
  localparam bit [15:0] REG_UNCORR_WHERE = 16'h006C;
  localparam bit [15:0] REG_CRC_COUNT = 16'h0070;
  localparam bit [15:0] REG_RETX_COUNT = 16'h0074;
  localparam bit [15:0] REG_SCRUB = 16'h0078;
  localparam bit [15:0] REG_SCRUB_PASSES = 16'h007C;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h0080;
  localparam bit [15:0] REG_IRQ_ENABLE = 16'h0084;
  localparam bit [15:0] REG_COORD_BATCH = 16'h0100;
  localparam bit [15:0] REG_COORD_MASK = 16'h0104;
  localparam bit [15:0] REG_COORD_TIMEOUT = 16'h0108;
  localparam bit [15:0] REG_COORD_LEAD_LO = 16'h010C;
  localparam bit [15:0] REG_COORD_LEAD_HI = 16'h0110;
  localparam bit [15:0] REG_COORD_START = 16'h0114;
  localparam bit [15:0] REG_COORD_STATUS = 16'h0118;
  localparam bit [15:0] REG_COORD_VOTES = 16'h011C;
  localparam bit [15:0] REG_LINK_TIMEOUT = 16'h0120;
  localparam bit [15:0] REG_PART_STATUS = 16'h0140;
  localparam bit [15:0] REG_PART_TIME_LO = 16'h0144;
  localparam bit [15:0] REG_PART_TIME_HI = 16'h0148;

  localparam bit [1:0] RESP_OKAY = 2'd0;
  localparam bit [1:0] RESP_SLVERR = 2'd2;

  // cycles from the last beat of a COMMIT, or of a PREPARE or STATUS request whose finished record arms it, to the
  // earliest activation cycle
  localparam int SPEC_COMMIT_FLIP = 9;
  localparam int SPEC_FINISHED_FLIP = 10;
  localparam int AXIL_TIMEOUT = 4000;

  typedef struct {
    request_t request;
    longint due;
    result_t expected;
  } expect_s;

  class bf_card_agent;
    int id;
    virtual bf_card_if vif;
    bf_card_model model;

    // reset and timing
    longint now;
    int since_rise;
    bit last_rst_n;
    int resets;
    int ready_rise;
    bit ready_late_reported;
    int first_accept_cycle;

    // lookup traffic
    request_t requests[$];
    int gap_percent;
    bit accepted;
    expect_s expected[$];
    longint accepts;
    longint results;
    longint result_checks;
    longint last_accept_edge;

    // activation
    bit batch_open;
    bit [BATCH_W-1:0] open_batch;
    bit pending;
    longint unsigned pending_time;
    longint delivered_edge;
    longint flip_due;
    bit late_expected;
    longint flip_edge;
    int flips;
    longint stale_edge;
    longint abort_edge;

    // batches written behind the open one
    bf_batch queued[$];

    // the link model takes the incarnation from the card's first frame and checks it against this
    longint unsigned rule_incarnation;

    // holds the lookup driver idle, requests stay queued
    bit paused;

    std::semaphore axil_lock;

    function new(int index, virtual bf_card_if card_if);
      id = index;
      vif = card_if;
      model = new();
      axil_lock = new(1);
      now = 0;
      since_rise = 0;
      last_rst_n = 1'b1;
      resets = 0;
      ready_rise = -1;
      first_accept_cycle = -1;
      gap_percent = 0;
      accepted = 1'b0;
      accepts = 0;
      results = 0;
      result_checks = 0;
      last_accept_edge = -10;
      batch_open = 1'b0;
      pending = 1'b0;
      delivered_edge = -1;
      flip_due = -1;
      late_expected = 1'b0;
      flip_edge = -1;
      flips = 0;
      stale_edge = -1;
      abort_edge = -1;
    endfunction

    function bit in_reset();
      return since_rise <= 2;
    endfunction

    function int cycle();
      return since_rise - 3;
    endfunction

    function void drive_idle();
      vif.s_req_tvalid = 1'b0;
      vif.s_req_tdata = '0;
      vif.m_fab_tready = 1'b0;
      vif.s_fab_tvalid = 1'b0;
      vif.s_fab_tdata = '0;
      vif.s_fab_tlast = 1'b0;
      vif.s_axil_awvalid = 1'b0;
      vif.s_axil_awaddr = '0;
      vif.s_axil_awprot = '0;
      vif.s_axil_wvalid = 1'b0;
      vif.s_axil_wdata = '0;
      vif.s_axil_wstrb = '0;
      vif.s_axil_bready = 1'b0;
      vif.s_axil_arvalid = 1'b0;
      vif.s_axil_araddr = '0;
      vif.s_axil_arprot = '0;
      vif.s_axil_rready = 1'b0;
    endfunction

    function void on_reset();
      resets++;
      coverage().forget_card(id);
      expected.delete();
      model.reset();
      ready_rise = -1;
      ready_late_reported = 1'b0;
      first_accept_cycle = -1;
      batch_open = 1'b0;
      pending = 1'b0;
      delivered_edge = -1;
      flip_due = -1;
      abort_edge = -1;
      queued.delete();
    endfunction

    function void open_batch_model(bf_batch b);
      model.apply_batch(b);
      if (model.part.written(b.number)) begin
        model.discard();
        cover_hit("held_abort_taken");
        return;
      end
      batch_open = 1'b1;
      open_batch = b.number;
    endfunction

    // the builder takes no record of the next batch before the decision
    function void open_or_queue(bf_batch b);
      if (batch_open) queued.push_back(b);
      else open_batch_model(b);
    endfunction

    function void open_queued();
      if (queued.size() > 0) open_batch_model(queued.pop_front());
    endfunction

    function void flip(longint k);
      if ($test$plusargs("fabric_trace")) $display("EPOCH card %0d flips at edge %0d", id, k);
      model.activate();
      pending = 1'b0;
      batch_open = 1'b0;
      delivered_edge = -1;
      flip_due = -1;
      flips++;
      flip_edge = k;
      if (last_accept_edge == k - 1) begin
        cover_hit("accept_one_cycle_before_tick");
        coverage().sample_corner(CORNER_LOOKUP_BEFORE_TICK);
      end
      open_queued();
    endfunction

    // the lookup accepted at edge k entered in the cycle that edge k - 1 started
    function void update_epoch(longint k);
      if (!pending || k < flip_due) return;
      cycle_check(k == flip_due, $sformatf("card %0d: flip due at edge %0d taken at %0d", id, flip_due, k));
      flip(k);
    endfunction

    // first agent edge whose lookup sees a time at or past the activation time
    static function longint tick_edge(longint unsigned activation);
      longint k;
      if (activation <= time_base) return 1;
      k = longint'(((activation - time_base) * 1000) / 1739);
      while (k > 1 && chassis_time_at(k - 2) >= activation) k--;
      while (chassis_time_at(k - 1) < activation) k++;
      return k;
    endfunction

    // k is the edge that took the COMMIT's last beat, or for the supervisor's own participant the edge at which the
    // testbench learned of the decision, which must then leave the activation exact
    function void commit_delivered(bit [BATCH_W-1:0] batch, longint unsigned activation, longint k, bit internal = 1'b0);
      take_e take;
      take = model.part.decide(FRM_COMMIT, batch, activation);
      if (take == TAKE_ERROR && model.part.refused && model.part.refused_batch == batch) cover_hit("refused_commit_kept");
      if (take == TAKE_STALE) begin
        stale_edge = k;
        cover_hit("stale_commit_ignored");
      end
      if (take != TAKE_ARM) return;
      arm(batch, activation, k, internal ? 0 : SPEC_COMMIT_FLIP);
    endfunction

    // a delay of 0 is the supervisor's own participant, which the testbench must see before the tick
    function void arm(bit [BATCH_W-1:0] batch, longint unsigned activation, longint k, int delay);
      longint tick;
      tick = tick_edge(activation);
      pending = 1'b1;
      pending_time = activation;
      delivered_edge = k;
      if (delay == 0)
        check(k + 16 < tick, $sformatf("card %0d: own COMMIT of batch %0d seen at edge %0d, activation at edge %0d", id, batch,
                                       k, tick));
      late_expected = k + delay > tick;
      flip_due = late_expected ? k + delay : tick;
      cover_hit(late_expected ? "late_activation" : "exact_activation");
      if ($test$plusargs("fabric_trace"))
        $display("EPOCH card %0d COMMIT %0d taken at edge %0d, tick at edge %0d, flip due at %0d", id, batch, k, tick, flip_due);
    endfunction

    // a held batch settled from a refused COMMIT or the coordinator's finished record
    function void settle_finished(longint k);
      bit by_refusal;
      by_refusal = model.part.refused && model.part.open && model.part.refused_batch == model.part.open_batch;
      case (model.part.settle())
        TAKE_ARM: begin
          arm(model.part.committed_batch, model.part.settle_time, k, SPEC_FINISHED_FLIP);
          cover_hit(by_refusal ? "refused_commit_armed" : "finished_record_commit");
        end
        TAKE_DISCARD: begin
          discard_open();
          cover_hit("finished_record_abort");
        end
        TAKE_LOST: begin
          discard_open();
          cover_hit("finished_record_out_of_sync");
        end
        default: ;
      endcase
    endfunction

    function void discard_open();
      model.discard();
      batch_open = 1'b0;
      delivered_edge = -1;
      open_queued();
    endfunction

    function void abort_delivered(bit [BATCH_W-1:0] batch);
      take_e take;
      take = model.part.decide(FRM_ABORT, batch);
      if (take == TAKE_STALE) cover_hit("stale_abort_ignored");

      // an ABORT held behind an earlier batch also becomes the finished record, which settles that batch
      if (take == TAKE_HOLD && model.part.open) begin
        model.part.learn(batch, DECISION_ABORT, 0);
        if (batch_open && !pending) settle_finished(now);
        cover_hit("held_abort_behind_batch");
        return;
      end
      if (take != TAKE_DISCARD) return;
      cover_hit("abort_seen");
      discard_open();
    endfunction

    // link rules, then the decision table or the finished record
    function void frame_in(frame_t f, longint k);
      if (!model.link.receive(f)) return;
      case (f.header.kind)
        FRM_COMMIT: commit_delivered(f.info.batch, f.time_ns, k);
        FRM_ABORT: begin
          abort_delivered(f.info.batch);
          abort_edge = k;
        end
        FRM_PREPARE, FRM_STATUS_REQ: begin
          if (f.info.last_decision != DECISION_NONE) begin
            model.part.learn(f.info.last_batch, f.info.last_decision, f.time_ns);
            if (batch_open && !pending) settle_finished(k);
          end
        end
        default: ;
      endcase
    endfunction

    function void check_result(expect_s e, result_t observed, longint k);
      result_checks++;
      coverage().sample_result(e.request.family, e.expected.route_hit, int'(e.expected.source), e.expected.acl_hit);
      if (e.expected.route_hit && e.expected.prefix_len == (e.request.family ? 128 : 32) && max_address(e.request) &&
          model.tables[e.expected.epoch].find(e.request.vrf, e.request.family, '0, 0) >= 0)
        coverage().sample_corner(CORNER_DEFAULT_WITH_MAX_HOST);
      // messages are formatted only on a failure, because this runs for every result
      check(observed == e.expected, observed == e.expected ? "" :
            $sformatf("card %0d edge %0d: %s\n  expected %s\n  observed %s", id, k, request_text(e.request),
                      result_text(e.expected), result_text(observed)));
    endfunction

    static function bit max_address(request_t q);
      return q.family ? &q.dst_addr : &q.dst_addr[31:0];
    endfunction

    function void sample();
      longint k;
      k = now;
      if (!vif.rst_n && last_rst_n) on_reset();
      last_rst_n = vif.rst_n;
      if (!vif.rst_n) since_rise = 0;
      else if (since_rise < 32'h7fff_ffff) since_rise++;

      // registered chassis time of cycle 2 out of reset, bit 0 set
      if (since_rise == 3) rule_incarnation = chassis_time_at(k) | 64'd1;

      // a design started from a random state whose reset is already low holds until the first clock edge
      if (k == 0) begin
        now++;
        return;
      end

      if (in_reset()) begin
        bit busy;
        busy = vif.s_req_tready || vif.s_fab_tready || vif.s_axil_awready || vif.s_axil_wready ||
               vif.s_axil_arready || vif.m_res_tvalid || vif.m_fab_tvalid || vif.s_axil_bvalid ||
               vif.s_axil_rvalid || vif.irq;
        cycle_check(!busy, !busy ? "" : $sformatf("card %0d edge %0d: port active in reset (req_tready %b fab_tready %b aw %b w %b ar %b res %b fab %b b %b r %b irq %b)",
                               id, k, vif.s_req_tready, vif.s_fab_tready, vif.s_axil_awready, vif.s_axil_wready,
                               vif.s_axil_arready, vif.m_res_tvalid, vif.m_fab_tvalid, vif.s_axil_bvalid,
                               vif.s_axil_rvalid, vif.irq));
        accepted = 1'b0;
      end else begin
        int c;
        c = cycle();

        // the fabric port waits for the incarnation, then stays ready
        cycle_check(vif.s_fab_tready == (c >= 2),
                    vif.s_fab_tready == (c >= 2) ? "" : $sformatf("card %0d edge %0d: s_fab_tready %b in cycle %0d out of reset", id, k, vif.s_fab_tready, c + 1));

        // request ready pattern, cycles counted from 0 here and from 1 in the reset rules
        if (ready_rise < 0) begin
          if (vif.s_req_tready) begin
            ready_rise = c;
            check(c % SPEC_FRAME_CYCLES == 0, $sformatf("card %0d: TREADY rose in frame cycle %0d", id, c % SPEC_FRAME_CYCLES));
            check(c == SPEC_ROOT_SLOTS, $sformatf("card %0d: TREADY rose in cycle %0d out of reset, expected %0d", id, c + 1,
                                             SPEC_ROOT_SLOTS + 1));
          end else if (c > SPEC_ROOT_SLOTS + SPEC_FRAME_CYCLES && !ready_late_reported) begin
            ready_late_reported = 1'b1;
            check(1'b0, $sformatf("card %0d: TREADY still low %0d cycles after reset", id, c));
          end
        end else begin
          cycle_check(vif.s_req_tready == (c % SPEC_FRAME_CYCLES != SPEC_SLOT_CYCLE),
                vif.s_req_tready == (c % SPEC_FRAME_CYCLES != SPEC_SLOT_CYCLE) ? "" : $sformatf("card %0d edge %0d: TREADY %b in frame cycle %0d", id, k, vif.s_req_tready, c % SPEC_FRAME_CYCLES));
        end

        update_epoch(k);

        // acceptance
        accepted = vif.s_req_tvalid && vif.s_req_tready;
        if (accepted) begin
          expect_s e;
          e.request = request_t'(vif.s_req_tdata);
          e.due = k + SPEC_LATENCY;
          e.expected = model.answer(e.request, model.active);
          expected.push_back(e);
          accepts++;
          if (first_accept_cycle < 0) first_accept_cycle = c;
          if (k == flip_edge) cover_hit("accept_at_tick");
          last_accept_edge = k;
        end
      end

      // results
      while (expected.size() > 0 && expected[0].due < k) begin
        check(1'b0, $sformatf("card %0d edge %0d: no result for %s due at %0d", id, k, request_text(expected[0].request),
                              expected[0].due));
        void'(expected.pop_front());
      end
      if (vif.m_res_tvalid) begin
        if (expected.size() > 0 && expected[0].due == k) begin
          check_result(expected[0], result_t'(vif.m_res_tdata), k);
          void'(expected.pop_front());
          results++;
        end else begin
          check(1'b0, $sformatf("card %0d edge %0d: unexpected result %s", id, k, result_text(result_t'(vif.m_res_tdata))));
        end
      end else if (expected.size() > 0 && expected[0].due == k) begin
        check(1'b0, $sformatf("card %0d edge %0d: result missing for %s", id, k, request_text(expected[0].request)));
        void'(expected.pop_front());
      end
      now++;
    endfunction

    task run_sampler();
      forever begin
        @(posedge vif.clk);
        sample();
      end
    endtask

    task run_lookup_driver();
      forever begin
        @(negedge vif.clk);
        if (paused) begin
          vif.s_req_tvalid = 1'b0;
          continue;
        end
        if (vif.s_req_tvalid && !accepted) continue;
        if (requests.size() > 0 && $urandom_range(99) >= gap_percent) begin
          vif.s_req_tvalid = 1'b1;
          vif.s_req_tdata = requests.pop_front();
        end else begin
          vif.s_req_tvalid = 1'b0;
          vif.s_req_tdata = {12{$urandom}};
        end
      end
    endtask

    task wait_cycles(int n);
      repeat (n) @(negedge vif.clk);
    endtask

    task wait_ready(int limit = ROOT_SLOTS + 200);
      int n;
      n = 0;
      while (ready_rise < 0 && n < limit) begin
        @(negedge vif.clk);
        n++;
      end
      check(ready_rise >= 0, $sformatf("card %0d: initialization did not end", id));
    endtask

    task drain();
      int n;
      n = 0;
      while ((requests.size() > 0 || expected.size() > 0 || vif.s_req_tvalid) && n < 200000) begin
        @(negedge vif.clk);
        n++;
      end
      check(expected.size() == 0, $sformatf("card %0d: lookups did not drain", id));
    endtask

    // register port
    task axil_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp);
      int aw_delay;
      int w_delay;
      int n;
      bit aw_done;
      bit w_done;
      axil_lock.get();
      aw_delay = ($urandom_range(3) == 0) ? $urandom_range(2, 1) : 0;
      w_delay = ($urandom_range(3) == 0) ? $urandom_range(2, 1) : 0;
      aw_done = 1'b0;
      w_done = 1'b0;
      resp = 2'd3;
      n = 0;
      @(negedge vif.clk);
      vif.s_axil_awaddr = addr;
      vif.s_axil_awprot = 3'($urandom);
      vif.s_axil_wdata = data;
      vif.s_axil_wstrb = strb;
      vif.s_axil_awvalid = (aw_delay == 0);
      vif.s_axil_wvalid = (w_delay == 0);
      vif.s_axil_bready = ($urandom_range(3) != 0);
      forever begin
        @(posedge vif.clk);
        if (vif.s_axil_bvalid && vif.s_axil_bready) begin
          check(aw_done && w_done, $sformatf("card %0d: write response before address and data", id));
          resp = vif.s_axil_bresp;
          if (addr == REG_CARD && strb == 4'hf && resp == RESP_OKAY) model.link.number = int'(data[CARD_W-1:0]);
          if (addr == REG_IRQ_STATUS && strb == 4'hf && resp == RESP_OKAY && data[IRQ_PROTOCOL]) model.part.errors = 0;
          break;
        end
        if (vif.s_axil_awvalid && vif.s_axil_awready) aw_done = 1'b1;
        if (vif.s_axil_wvalid && vif.s_axil_wready) w_done = 1'b1;
        n++;
        if (n > AXIL_TIMEOUT) begin
          check(1'b0, $sformatf("card %0d: write to %h timed out", id, addr));
          break;
        end
        @(negedge vif.clk);
        if (aw_delay > 0) aw_delay--;
        if (w_delay > 0) w_delay--;
        vif.s_axil_awvalid = !aw_done && aw_delay == 0;
        vif.s_axil_wvalid = !w_done && w_delay == 0;
        vif.s_axil_bready = ($urandom_range(3) != 0);
      end
      @(negedge vif.clk);
      vif.s_axil_awvalid = 1'b0;
      vif.s_axil_wvalid = 1'b0;
      vif.s_axil_bready = 1'b0;
      axil_lock.put();
    endtask

    task axil_read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
      int n;
      bit ar_done;
      axil_lock.get();
      ar_done = 1'b0;
      resp = 2'd3;
      data = '0;
      n = 0;
      @(negedge vif.clk);
      vif.s_axil_araddr = addr;
      vif.s_axil_arprot = 3'($urandom);
      vif.s_axil_arvalid = 1'b1;
      vif.s_axil_rready = ($urandom_range(3) != 0);
      forever begin
        @(posedge vif.clk);
        if (vif.s_axil_rvalid && vif.s_axil_rready) begin
          check(ar_done, $sformatf("card %0d: read data before address", id));
          data = vif.s_axil_rdata;
          resp = vif.s_axil_rresp;
          break;
        end
        if (vif.s_axil_arvalid && vif.s_axil_arready) ar_done = 1'b1;
        n++;
        if (n > AXIL_TIMEOUT) begin
          check(1'b0, $sformatf("card %0d: read of %h timed out", id, addr));
          break;
        end
        @(negedge vif.clk);
        vif.s_axil_arvalid = !ar_done;
        vif.s_axil_rready = ($urandom_range(3) != 0);
      end
      @(negedge vif.clk);
      vif.s_axil_arvalid = 1'b0;
      vif.s_axil_rready = 1'b0;
      axil_lock.put();
      if (resp == RESP_OKAY && addr == REG_BATCH_STATUS && data[2:0] == 3'(BATCH_FAILED)) coverage().sample_reason(data[7:4]);
      if (resp == RESP_OKAY && addr == REG_IRQ_STATUS) coverage().sample_irqs(data);
    endtask

    task reg_write(bit [15:0] addr, bit [31:0] data);
      bit [1:0] resp;
      axil_write(addr, data, 4'hf, resp);
      check(resp == RESP_OKAY, $sformatf("card %0d: write %h to %h answered %0d", id, data, addr, resp));
    endtask

    task reg_read(bit [15:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      axil_read(addr, data, resp);
      check(resp == RESP_OKAY, $sformatf("card %0d: read of %h answered %0d", id, addr, resp));
    endtask

    task reg_expect(bit [15:0] addr, bit [31:0] value, bit [31:0] mask = 32'hFFFF_FFFF, string name = "");
      bit [31:0] data;
      reg_read(addr, data);
      check((data & mask) == (value & mask), $sformatf("card %0d: %s (%h) reads %h, expected %h under %h", id, name, addr,
                                                       data, value, mask));
    endtask

    // change queue
    int window_retries;

    task write_words(bit [31:0] words[$], int patience = 20000);
      foreach (words[i]) begin
        bit [1:0] resp;
        int tries;
        tries = 0;
        forever begin
          axil_write(REG_CQ_WINDOW, words[i], 4'hf, resp);
          if (resp == RESP_OKAY) break;
          check(resp == RESP_SLVERR, $sformatf("card %0d: change-queue write answered %0d", id, resp));
          window_retries++;
          tries++;
          if (tries > patience) begin
            check(1'b0, $sformatf("card %0d: change queue never drained, %0d of %0d words written", id, i, words.size()));
            return;
          end
          wait_cycles(8);
        end
      end
    endtask

    task send_batch(bf_batch b);
      bit [31:0] words[$];
      open_or_queue(b);
      foreach (b.records[i])
        if (b.records[i].raw_kind < 0 && b.records[i].raw_words < 0)
          coverage().sample_record(b.records[i].kind, b.records[i].family, route_source(b.records[i].prefix()));
      coverage().sample_record(REC_BATCH_END, 1'b0, 0);
      b.encode(words);
      write_words(words);
    endtask

    // 2 prepared, 3 failed
    task wait_batch_state(int state, int limit, output bit [31:0] status);
      int n;
      n = 0;
      status = '0;
      forever begin
        reg_read(REG_BATCH_STATUS, status);
        if (status[2:0] == 3'(state)) break;
        if (status[2:0] == BATCH_FAILED && state != BATCH_FAILED) break;
        n += 64;
        if (n > limit) break;
        wait_cycles(64);
      end
    endtask

    task wait_irq(int mask, int limit, output bit [31:0] status);
      int n;
      n = 0;
      forever begin
        reg_read(REG_IRQ_STATUS, status);
        if ((status & mask) != 0) break;
        n += 64;
        if (n > limit) break;
        wait_cycles(64);
      end
    endtask
  endclass

  typedef class bf_tb_coordinator;

  // control frames in flight
  class bf_frame;
    beats_t beats;
    int source;
    int target;
    longint sent;
    longint due;
    bit corrupt;
    bit duplicate;

    function bf_frame clone();
      bf_frame other;
      other = new();
      other.beats = beats;
      other.source = source;
      other.target = target;
      other.sent = sent;
      other.due = due;
      other.corrupt = corrupt;
      other.duplicate = duplicate;
      return other;
    endfunction

    function frame_t body();
      return frame_unpack(beats);
    endfunction

    function string text();
      frame_t f;
      f = body();
      return $sformatf("%s %0d->%0d seq %0d ack %0d batch %0d state %0d vote %0d reason %0d last %0d/%0d time %0d",
                       f.header.kind.name(), f.header.src, f.header.dst, f.header.seq, f.header.ack_seq, f.info.batch,
                       f.info.state, f.info.vote, f.info.reason, f.info.last_batch, f.info.last_decision, f.time_ns);
    endfunction
  endclass

  class bf_fabric;
    bf_card_agent cards[$];
    int target_of[CARDS];
    bf_frame inbox[CARDS][$];
    bf_frame log[$];

    // faults
    int drop_percent;
    int duplicate_percent;
    int loss_period;
    int corrupt_percent;
    int min_delay;
    int max_delay;
    int tready_percent;
    int hold_kind;
    int hold_target;
    int hold_cycles;
    int echo_kind;
    int echo_cycles;
    int mute_source;
    longint mute_until;
    int cut_kind;
    int cut_mask;
    bit closed[CARDS];
    bit cut[CARDS];

    // counts
    int sent;
    int exposed;
    int dropped;
    int delivered;
    int corrupted_to[CARDS];
    int echoes;
    bit manual[CARDS];
    bit trace;
    bf_tb_coordinator coordinator;
    int coordinator_number;

    // observed decisions
    bit commit_seen;
    bit abort_seen;
    bit [BATCH_W-1:0] commit_batch;
    longint unsigned commit_time;
    longint commit_edge;
    int votes_yes[CARDS];
    int votes_nack[CARDS];

    function new();
      for (int c = 0; c < CARDS; c++) target_of[c] = -1;
      coordinator = null;
      coordinator_number = -1;
      trace = $test$plusargs("fabric_trace");
      drop_percent = 0;
      duplicate_percent = 0;
      loss_period = 0;
      corrupt_percent = 0;
      min_delay = 2;
      max_delay = 40;
      tready_percent = 80;
      hold_kind = -1;
      hold_target = -1;
      hold_cycles = 0;
      echo_kind = -1;
      echo_cycles = 0;
      mute_source = -1;
      mute_until = 0;
      cut_kind = -1;
      cut_mask = 0;
      foreach (closed[c]) closed[c] = 1'b0;
      foreach (cut[c]) cut[c] = 1'b0;
      sent = 0;
      exposed = 0;
      dropped = 0;
      delivered = 0;
      echoes = 0;
      clear_decisions();
    endfunction

    function void clear_decisions();
      commit_seen = 1'b0;
      abort_seen = 1'b0;
      for (int c = 0; c < CARDS; c++) begin
        votes_yes[c] = 0;
        votes_nack[c] = 0;
      end
    endfunction

    function void enqueue(bf_frame f);
      int at;
      if (coordinator != null && f.target == CARDS - 1) begin
        at = coordinator.inbox.size();
        for (int i = 0; i < coordinator.inbox.size(); i++)
          if (coordinator.inbox[i].due > f.due) begin
            at = i;
            break;
          end
        coordinator.inbox.insert(at, f);
        return;
      end
      at = inbox[f.target].size();
      for (int i = 0; i < inbox[f.target].size(); i++)
        if (inbox[f.target][i].due > f.due) begin
          at = i;
          break;
        end
      inbox[f.target].insert(at, f);
    endfunction

    // both directions of one card's link, with every frame in flight on it lost
    function void cut_link(int card);
      cut[card] = 1'b1;
      // plain loops: Verilator 5.052 fails internally on find() with over an array element
      for (int c = 0; c < CARDS; c++) begin
        int held;
        held = inbox[c].size();
        if (c == card) inbox[c].delete();
        else begin
          for (int i = inbox[c].size() - 1; i >= 0; i--)
            if (inbox[c][i].source == card) inbox[c].delete(i);
        end
        dropped += held - inbox[c].size();
      end
      if (coordinator != null)
        for (int i = coordinator.inbox.size() - 1; i >= 0; i--)
          if (coordinator.inbox[i].source == card) coordinator.inbox.delete(i);
      cover_hit("link_cut");
    endfunction

    function void restore_link(int card);
      cut[card] = 1'b0;
    endfunction

    function void inject(int target, beats_t beats, bit corrupt, longint now);
      bf_frame f;
      f = new();
      f.beats = beats;
      f.source = -1;
      f.target = target;
      f.sent = now;
      f.due = now;
      f.corrupt = corrupt;
      if (corrupt) begin
        int position;
        position = $urandom_range(31);
        f.beats[5][position] ^= 1'b1;
      end
      enqueue(f);
    endfunction

    function void observe(bf_frame f, longint now);
      frame_t body;
      body = f.body();
      case (body.header.kind)
        FRM_COMMIT: begin
          if (!commit_seen) begin
            commit_seen = 1'b1;
            commit_batch = body.info.batch;
            commit_time = body.time_ns;
            commit_edge = now;
            // the coordinator's own participant takes the decision internally
            if (f.source >= 0) cards[f.source].commit_delivered(body.info.batch, body.time_ns, now, 1'b1);
          end else if (body.info.batch == commit_batch) begin
            check(body.time_ns == commit_time, $sformatf("COMMIT times differ: %0d and %0d", commit_time, body.time_ns));
          end
        end
        FRM_ABORT: begin
          if (!abort_seen && f.source >= 0) cards[f.source].abort_delivered(body.info.batch);
          abort_seen = 1'b1;
        end
        FRM_VOTE: begin
          // A VOTE that names its own batch as the last decided one was built after the card decided it, when no
          // VOTE is due. A YES on a batch the model has decided is not taken as the card's vote, because the model
          // takes a decision a few cycles before the card does.
          if (f.source >= 0) begin
            bit reported_decided;
            reported_decided = body.info.last_decision != DECISION_NONE && body.info.last_batch == body.info.batch;
            check(!reported_decided, !reported_decided ? "" :
                  $sformatf("card %0d edge %0d: VOTE on batch %0d (vote %0d reason %0d state %0d) reports that batch decided (last %0d/%0d)",
                            f.source, now, body.info.batch, body.info.vote, body.info.reason, body.info.state,
                            body.info.last_batch, body.info.last_decision));
            if (body.info.vote == VOTE_YES && !reported_decided && !cards[f.source].model.part.decided(body.info.batch))
              cards[f.source].model.part.voted(body.info.batch);
          end
          if (body.info.vote == VOTE_YES) votes_yes[body.header.src]++;
          if (body.info.vote == VOTE_NACK) votes_nack[body.header.src]++;
        end
        default: ;
      endcase
    endfunction

    function void route(bf_frame f, longint now);
      frame_t body;
      int copies;
      bit drop;
      bit chosen_drop;
      bit chosen_copy;
      body = f.body();
      log.push_back(f);
      sent++;
      if (trace) $display("FRAME %0d sent by card %0d: %s", now, f.source, f.text());
      if (f.source >= 0) begin
        bf_link_model link;
        link = cards[f.source].model.link;
        if (link.incarnation == 0) begin
          link.incarnation = body.incarnation;
          check(body.incarnation == cards[f.source].rule_incarnation,
                $sformatf("card %0d: incarnation %0d, the registered chassis time of cycle 2 out of reset gives %0d", f.source,
                          body.incarnation, cards[f.source].rule_incarnation));
        end else check(body.incarnation == link.incarnation, $sformatf("card %0d: incarnation %0d changed to %0d without a reset",
                                                                  f.source, link.incarnation, body.incarnation));
      end
      observe(f, now);
      f.target = target_of[body.header.dst];
      if (coordinator != null && int'(body.header.dst) == coordinator_number) f.target = CARDS - 1;
      else if (f.target < 0 || f.target >= cards.size()) begin
        note($sformatf("fabric: no card numbered %0d for %s", body.header.dst, f.text()));
        return;
      end
      if (mute_source >= 0 && f.source == mute_source && now < mute_until) begin
        dropped++;
        cover_hit("frame_muted");
        return;
      end
      if ((f.source >= 0 && f.source < CARDS && cut[f.source]) || cut[f.target]) begin
        dropped++;
        cover_hit("link_cut_drop");
        return;
      end
      if (int'(body.header.kind) == cut_kind && cut_mask[f.target]) begin
        dropped++;
        cover_hit("frame_cut");
        return;
      end

      // with loss_period N set, the last frame of every N that get this far is dropped and the middle
      // one duplicated besides the random losses, so a short lossy test sees both on every seed
      exposed++;
      chosen_drop = loss_period > 0 && exposed % loss_period == 0;
      chosen_copy = loss_period > 0 && exposed % loss_period == loss_period / 2;
      drop = $urandom_range(99) < drop_percent;
      if (drop || chosen_drop) begin
        dropped++;
        cover_hit("frame_dropped");
        if (chosen_drop) cover_hit("frame_dropped_chosen");
        return;
      end
      f.due = now + $urandom_range(max_delay, min_delay);
      if (int'(body.header.kind) == hold_kind && f.target == hold_target) begin
        f.due += hold_cycles;
        cover_hit("frame_held");
      end
      if ($urandom_range(99) < corrupt_percent) begin
        int beat;
        int position;
        beat = $urandom_range(5);
        position = $urandom_range(63);
        f.beats[beat][position] ^= 1'b1;
        f.corrupt = 1'b1;
        cover_hit("frame_corrupted");
      end
      enqueue(f);
      copies = ($urandom_range(99) < duplicate_percent || chosen_copy) ? 1 : 0;
      if (int'(body.header.kind) == echo_kind) begin
        bf_frame again;
        again = f.clone();
        again.corrupt = 1'b0;
        again.beats = f.beats;
        again.due = now + echo_cycles;
        again.duplicate = 1'b1;
        enqueue(again);
        echoes++;
        cover_hit("frame_echoed");
        if (echo_kind == FRM_COMMIT) coverage().sample_corner(CORNER_COMMIT_AFTER_ACTIVATION);
      end
      for (int i = 0; i < copies; i++) begin
        bf_frame again;
        again = f.clone();
        again.due = f.due + $urandom_range(max_delay, min_delay);
        again.duplicate = 1'b1;
        enqueue(again);
        cover_hit("frame_duplicated");
        if (chosen_copy) cover_hit("frame_duplicated_chosen");
      end
    endfunction

    // the model takes a frame at the edge that takes its last beat
    function void arrived(bf_frame f, longint taken_at);
      delivered++;
      if (trace) $display("FRAME %0d delivered to card %0d%s: %s", taken_at, f.target, f.corrupt ? " corrupt" : "", f.text());
      if (f.corrupt) begin
        corrupted_to[f.target]++;
        return;
      end
      cards[f.target].frame_in(f.body(), taken_at);
    endfunction

    task run_transmit(int c);
      bf_card_agent a;
      bit [63:0] beats[$];
      bit stalled;
      bit [63:0] stall_data;
      bit stall_last;
      bit frame_ended;
      a = cards[c];
      stalled = 1'b0;
      frame_ended = 1'b0;
      forever begin
        @(posedge a.vif.clk);
        if (!a.vif.rst_n) begin
          beats.delete();
          stalled = 1'b0;
        end else begin
          if (stalled)
            cycle_check(a.vif.m_fab_tvalid && a.vif.m_fab_tdata == stall_data && a.vif.m_fab_tlast == stall_last,
                  $sformatf("card %0d: fabric beat changed before it was taken", c));
          if (frame_ended) cycle_check(!a.vif.m_fab_tvalid, $sformatf("card %0d: no idle cycle after a frame", c));
          frame_ended = a.vif.m_fab_tvalid && a.vif.m_fab_tready && a.vif.m_fab_tlast;
          stalled = a.vif.m_fab_tvalid && !a.vif.m_fab_tready;
          stall_data = a.vif.m_fab_tdata;
          stall_last = a.vif.m_fab_tlast;
          if (a.vif.m_fab_tvalid && a.vif.m_fab_tready) begin
            beats.push_back(a.vif.m_fab_tdata);
            if (a.vif.m_fab_tlast) begin
              bf_frame f;
              beats_t flat;
              check(beats.size() == FRAME_BEATS + 1, $sformatf("card %0d: frame of %0d beats", c, beats.size()));
              if (beats.size() == FRAME_BEATS + 1) begin
                foreach (flat[i]) flat[i] = beats[i];
                check(flat[5][31:0] == frame_crc(flat) && flat[5][63:32] == 32'b0,
                      $sformatf("card %0d: frame CRC %h, expected %h", c, flat[5], frame_crc(flat)));
                f = new();
                f.beats = flat;
                f.source = c;
                f.sent = a.now;
                route(f, a.now);
              end
              beats.delete();
            end
          end
        end
        @(negedge a.vif.clk);
        a.vif.m_fab_tready = ($urandom_range(99) < tready_percent);
      end
    endtask

    task run_receive(int c);
      bf_card_agent a;
      bf_frame current;
      int beat;
      longint taken_at;
      a = cards[c];
      current = null;
      beat = 0;
      forever begin
        @(negedge a.vif.clk);
        if (manual[c]) continue;

        // the agent counts the coming edge as now, and the sampler may run first at that edge
        taken_at = a.now;
        if (current != null && cut[c]) begin
          current = null;
          dropped++;
        end
        if (current == null && !closed[c] && inbox[c].size() > 0 && inbox[c][0].due <= a.now) begin
          current = inbox[c].pop_front();
          beat = 0;
        end
        if (current != null) begin
          a.vif.s_fab_tvalid = 1'b1;
          a.vif.s_fab_tdata = current.beats[beat];
          a.vif.s_fab_tlast = (beat == FRAME_BEATS);
        end else begin
          a.vif.s_fab_tvalid = 1'b0;
          a.vif.s_fab_tdata = {$urandom, $urandom};
          a.vif.s_fab_tlast = 1'($urandom);
        end
        @(posedge a.vif.clk);
        if (!a.vif.rst_n) current = null;
        else if (current != null && a.vif.s_fab_tvalid && a.vif.s_fab_tready) begin
          if (beat == 0 && trace) $display("FRAME %0d starts into card %0d: %s", taken_at, current.target, current.text());
          beat++;
          if (beat > FRAME_BEATS) begin
            arrived(current, taken_at);
            current = null;
          end
        end
      end
    endtask
  endclass

  // coordinator in the testbench, for builds without one
  class bf_tb_coordinator;
    bf_fabric fabric;
    int number;
    longint unsigned incarnation;
    longint unsigned peer_incarnation[CARDS];
    bit [SEQ_W-1:0] sent_seq[CARDS];
    bit [SEQ_W-1:0] delivered_seq[CARDS];
    bit outstanding[CARDS];
    beats_t outstanding_frame[CARDS];
    longint last_sent[CARDS];
    int link_timeout;
    bf_frame inbox[$];

    // the commit in progress
    bit busy;
    bit [BATCH_W-1:0] batch;
    int mask;
    vote_e votes[CARDS];
    decision_e decision;
    longint unsigned activation;

    // software's abort of a batch that every card prepared
    bit force_abort;

    function new(bf_fabric network, int card_number);
      fabric = network;
      number = card_number;
      incarnation = 0;
      link_timeout = 1500;
      busy = 1'b0;
      force_abort = 1'b0;
      for (int c = 0; c < CARDS; c++) begin
        peer_incarnation[c] = 0;
        sent_seq[c] = 0;
        delivered_seq[c] = 0;
        outstanding[c] = 1'b0;
      end
    endfunction

    static function bit newer(bit [SEQ_W-1:0] a, bit [SEQ_W-1:0] b);
      bit [SEQ_W-1:0] diff;
      diff = a - b;
      return diff != 0 && !diff[SEQ_W-1];
    endfunction

    function void transmit(int peer, frame_kind_e kind, bit [SEQ_W-1:0] seq, bit [SEQ_W-1:0] ack_seq,
                           frame_info_t info, longint unsigned time_ns, longint now);
      frame_t f;
      beats_t beats;
      bf_frame out;
      f = '0;
      f.header.kind = kind;
      f.header.src = CARD_W'(number);
      f.header.dst = CARD_W'(peer);
      f.header.seq = seq;
      f.header.ack_seq = ack_seq;
      f.incarnation = incarnation;
      f.peer_incarnation = peer_incarnation[peer];
      f.info = info;
      f.time_ns = time_ns;
      frame_pack(f, beats);
      out = new();
      out.beats = beats;
      out.source = -1;
      out.sent = now;
      fabric.route(out, now);
      if (kind != FRM_ACK) begin
        outstanding[peer] = 1'b1;
        outstanding_frame[peer] = beats;
        last_sent[peer] = now;
      end
    endfunction

    function void send(int peer, frame_kind_e kind, frame_info_t info, longint unsigned time_ns, longint now);
      sent_seq[peer]++;
      if (sent_seq[peer] == 0) sent_seq[peer] = 1;
      transmit(peer, kind, sent_seq[peer], '0, info, time_ns, now);
    endfunction

    function void resend(int peer, longint now);
      frame_t f;
      f = frame_unpack(outstanding_frame[peer]);
      transmit(peer, f.header.kind, sent_seq[peer], '0, f.info, f.time_ns, now);
    endfunction

    function void receive(bf_frame arrived, longint now);
      frame_t f;
      int peer;
      f = arrived.body();
      peer = f.header.src;
      if (f.header.dst != CARD_W'(number) || peer == number || f.incarnation == 0) return;
      if (peer_incarnation[peer] != 0 && f.incarnation < peer_incarnation[peer]) return;
      if (f.incarnation > peer_incarnation[peer]) begin
        peer_incarnation[peer] = f.incarnation;
        delivered_seq[peer] = 0;
        if (outstanding[peer]) begin
          sent_seq[peer] = 1;
          resend(peer, now);
        end else sent_seq[peer] = 0;
      end
      if (f.peer_incarnation != incarnation) begin
        if (f.header.kind != FRM_ACK) transmit(peer, FRM_ACK, '0, '0, '0, 0, now);
        return;
      end
      if (f.header.kind == FRM_ACK) begin
        if (outstanding[peer] && f.header.ack_seq == sent_seq[peer]) outstanding[peer] = 1'b0;
        return;
      end
      transmit(peer, FRM_ACK, '0, f.header.seq, '0, 0, now);
      if (!newer(f.header.seq, delivered_seq[peer])) return;
      delivered_seq[peer] = f.header.seq;
      if (f.header.kind == FRM_VOTE && busy && f.info.batch == batch && votes[peer] == VOTE_NONE) votes[peer] = f.info.vote;
    endfunction

    function void tick(longint now);
      while (inbox.size() > 0 && inbox[0].due <= now) begin
        bf_frame f;
        f = inbox.pop_front();
        if (!f.corrupt) receive(f, now);
      end
      for (int c = 0; c < CARDS; c++)
        if (outstanding[c] && now - last_sent[c] >= link_timeout) resend(c, now);
    endfunction

    function bit all_acknowledged();
      for (int c = 0; c < CARDS; c++) if (mask[c] && outstanding[c]) return 1'b0;
      return 1'b1;
    endfunction

    // prepare, decide, and retransmit until every card acknowledges
    task commit(virtual bf_card_if clock_if, bf_card_agent clock_agent, bit [BATCH_W-1:0] number_to_commit, int card_mask,
                int timeout_cycles, longint lead_ns, int limit, output decision_e outcome);
      frame_info_t info;
      longint start;
      bit all_voted;
      bit all_yes;
      if (incarnation == 0) incarnation = chassis_time_at(clock_agent.now) | 64'd1;
      busy = 1'b1;
      batch = number_to_commit;
      mask = card_mask;
      decision = DECISION_NONE;
      for (int c = 0; c < CARDS; c++) votes[c] = VOTE_NONE;
      info = '0;
      info.batch = batch;
      for (int c = 0; c < CARDS; c++) if (mask[c]) send(c, FRM_PREPARE, info, 0, clock_agent.now);
      start = clock_agent.now;
      do begin
        @(negedge clock_if.clk);
        tick(clock_agent.now);
        all_voted = 1'b1;
        all_yes = 1'b1;
        for (int c = 0; c < CARDS; c++) begin
          if (mask[c] && votes[c] == VOTE_NONE) all_voted = 1'b0;
          if (mask[c] && votes[c] != VOTE_YES) all_yes = 1'b0;
        end
      end while (!all_voted && clock_agent.now - start < timeout_cycles);
      if (force_abort) all_yes = 1'b0;
      decision = all_yes ? DECISION_COMMIT : DECISION_ABORT;
      activation = chassis_time_at(clock_agent.now) + lead_ns;
      for (int c = 0; c < CARDS; c++)
        if (mask[c]) send(c, all_yes ? FRM_COMMIT : FRM_ABORT, info, all_yes ? activation : 0, clock_agent.now);
      start = clock_agent.now;
      while (!all_acknowledged() && clock_agent.now - start < limit) begin
        @(negedge clock_if.clk);
        tick(clock_agent.now);
      end
      check(all_acknowledged(), $sformatf("testbench coordinator: batch %0d not acknowledged by every card", batch));
      outcome = decision;
      busy = 1'b0;
    endtask

    // frames keep arriving after a commit
    task run(virtual bf_card_if clock_if, bf_card_agent clock_agent);
      forever begin
        @(negedge clock_if.clk);
        if (!busy) tick(clock_agent.now);
      end
    endtask
  endclass

endpackage
