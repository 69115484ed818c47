`timescale 1ns / 1ps

module tb_csr;
  import bf_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RESPONSE_LIMIT = 16;
  localparam int HIDDEN_LIMIT = 8;
  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] SLVERR = 2'd2;
  localparam logic [31:0] IRQ_ALL = 32'((1 << IRQ_W) - 1);

`ifdef BF_REDUCED
  localparam int QUEUE_WORDS = 512;
  localparam bit BUILD_REDUCED = 1'b1;
`else
  localparam int QUEUE_WORDS = 4096;
  localparam bit BUILD_REDUCED = 1'b0;
`endif
`ifdef BF_MINIMAL
  localparam bit BUILD_FULL = 1'b0;
`else
  localparam bit BUILD_FULL = 1'b1;
`endif

  // register map
  typedef enum {
    RO,
    RW,
    WO,
    W1C
  } access_e;

  typedef struct {
    logic [15:0] addr;
    access_e access;
    logic [31:0] mask;
    bit full_build;
  } register_t;

  register_t registers[$];

  function automatic void add_register(logic [15:0] addr, access_e access, logic [31:0] mask,
                                       bit full_build);
    register_t entry;
    entry.addr = addr;
    entry.access = access;
    entry.mask = mask;
    entry.full_build = full_build;
    registers.push_back(entry);
  endfunction

  function automatic void build_register_table();
    add_register(16'h0000, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0004, RO, 32'h0000_001F, 0);
    add_register(16'h0008, RW, 32'h0000_000F, 0);
    add_register(16'h000C, RO, 32'h0000_0003, 0);
    add_register(16'h0020, WO, 32'hFFFF_FFFF, 0);
    add_register(16'h0024, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0030, RO, 32'hFFFF_00F7, 0);
    add_register(16'h0034, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0038, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0040, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0044, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0048, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h004C, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0050, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0060, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0064, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0068, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h006C, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0070, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0074, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0078, RW, 32'h0000_0001, 0);
    add_register(16'h007C, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0080, W1C, IRQ_ALL, 0);
    add_register(16'h0084, RW, IRQ_ALL, 0);
    // the acl entry counts exist in the full build only, like the coordinator's registers
    for (int i = 0; i < 8; i++) add_register(16'(16'h00A0 + 4 * i), RO, 32'h07FF_07FF, 1);
    add_register(16'h0090, RO, 32'h0000_FFFF, 1);
    add_register(16'h0094, RO, 32'h0000_FFFF, 1);
    add_register(16'h0100, RW, 32'h0000_FFFF, 1);
    add_register(16'h0104, RW, 32'h0000_FFFF, 1);
    add_register(16'h0108, RW, 32'hFFFF_FFFF, 1);
    add_register(16'h010C, RW, 32'hFFFF_FFFF, 1);
    add_register(16'h0110, RW, 32'hFFFF_FFFF, 1);
    add_register(16'h0114, WO, 32'h0000_0001, 1);
    add_register(16'h0118, RO, 32'hFFFF_FFFF, 1);
    add_register(16'h011C, RO, 32'hFFFF_FFFF, 1);
    add_register(16'h0120, RW, 32'hFFFF_FFFF, 0);
    add_register(16'h0124, RW, 32'hFFFF_FFFF, 1);
    add_register(16'h0128, RO, 32'h0000_FFFF, 1);
    add_register(16'h012C, RO, 32'h0000_FFFF, 1);
    add_register(16'h0140, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0144, RO, 32'hFFFF_FFFF, 0);
    add_register(16'h0148, RO, 32'hFFFF_FFFF, 0);
  endfunction

  function automatic int find_register(logic [15:0] addr);
    foreach (registers[i]) if (registers[i].addr == addr) return i;
    return -1;
  endfunction

  function automatic bit model_mapped(logic [15:0] addr);
    int index;
    index = find_register(addr);
    if (index < 0) return 0;
    if (registers[index].full_build && !BUILD_FULL) return 0;
    return 1;
  endfunction

  // clock, reset and the design
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic
      awvalid = 0,
      awready,
      wvalid = 0,
      wready,
      bvalid,
      bready = 0,
      arvalid = 0,
      arready,
      rvalid,
      rready = 0;
  logic [15:0] awaddr = 0, araddr = 0;
  logic [31:0] wdata = 0, rdata;
  logic [3:0] wstrb = 0;
  logic [1:0] bresp, rresp;
  logic irq;
  logic word_valid;
  logic [31:0] word;
  logic word_pop = 0;

  logic init_done = 0;
  logic epoch = 0;
  batch_state_e batch_state = BATCH_IDLE;
  fail_reason_e fail_reason = FAIL_NONE;
  logic [BATCH_W-1:0] batch = 0;
  logic [31:0] records = 0, cycles = 0;
  logic [LEVELS-1:0][PTR_W:0] free_count = '0;
  mem_error_t mem_corrected = '0, mem_uncorrectable = '0, nh_corrected = '0, nh_uncorrectable = '0;
  // words counted with each report, from 1 up to what the unit can count in one cycle
  logic [MEM_EVENTS_W-1:0] mem_corrected_words = 1, mem_uncorrectable_words = 1;
  logic [NH_EVENTS_W-1:0] nh_corrected_words = 1;
  logic [MEM_EVENTS_W-1:0] mem_corrected_count, mem_uncorrectable_count;
  logic [NH_EVENTS_W-1:0] nh_corrected_count;
  assign mem_corrected_count = mem_corrected.valid ? mem_corrected_words : '0;
  assign mem_uncorrectable_count = mem_uncorrectable.valid ? mem_uncorrectable_words : '0;
  assign nh_corrected_count = nh_corrected.valid ? nh_corrected_words : '0;
  mem_error_t acl_corrected = '0, acl_uncorrectable = '0;
  logic [ACL_EVENTS_W-1:0] acl_corrected_words = 1, acl_uncorrectable_words = 1;
  logic [ACL_EVENTS_W-1:0] acl_corrected_count, acl_uncorrectable_count;
  assign acl_corrected_count = acl_corrected.valid ? acl_corrected_words : '0;
  assign acl_uncorrectable_count = acl_uncorrectable.valid ? acl_uncorrectable_words : '0;
  logic [ACL_TUPLES-1:0][ACL_ENTRY_COUNT_W-1:0] acl_entries = '0;
  mem_error_t host_corrected = '0, host_uncorrectable = '0;
  logic [HOST_EVENTS_W-1:0] host_corrected_words = 1, host_uncorrectable_words = 1;
  logic [HOST_EVENTS_W-1:0] host_corrected_count, host_uncorrectable_count;
  assign host_corrected_count = host_corrected.valid ? host_corrected_words : '0;
  assign host_uncorrectable_count = host_uncorrectable.valid ? host_uncorrectable_words : '0;
  logic [15:0] host_count_a = '0, host_count_b = '0;
  logic crc_error = 0, retransmit = 0;
  logic [  IRQ_W-1:0] irq_event = '0;
  logic [ CARD_W-1:0] card;
  logic [BATCH_W-1:0] coord_batch;
  logic [  CARDS-1:0] coord_mask;
  logic [31:0] coord_timeout, link_timeout, coord_ack_wait;
  logic [TIME_W-1:0] coord_lead;
  logic coord_start;
  logic [31:0] coord_status = 0, coord_votes = 0, part_status = 0;
  logic [CARDS-1:0] coord_unacked = 0;
  logic [CARDS-1:0] coord_silent = 0;
  logic [TIME_W-1:0] part_time = 0;
  logic [31:0] scrub_passes = 0;
  logic scrub_enable;

  bf_csr dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot(3'd0),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_bresp(bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr(araddr),
      .s_axil_arprot(3'd0),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .irq(irq),
      .csr_build_word_valid(word_valid),
      .csr_build_word(word),
      .build_csr_word_pop(word_pop),
      .mem_key_init_done(init_done),
      .tpc_csr_epoch(epoch),
      .build_csr_batch_state(batch_state),
      .build_csr_fail_reason(fail_reason),
      .build_csr_batch(batch),
      .build_csr_records(records),
      .build_csr_cycles(cycles),
      .mem_csr_free_count(free_count),
      .mem_csr_corrected(mem_corrected),
      .mem_csr_corrected_count(mem_corrected_count),
      .mem_csr_uncorrectable(mem_uncorrectable),
      .mem_csr_uncorrectable_count(mem_uncorrectable_count),
      .nh_csr_corrected(nh_corrected),
      .nh_csr_corrected_count(nh_corrected_count),
      .nh_csr_uncorrectable(nh_uncorrectable),
      .acl_csr_corrected(acl_corrected),
      .acl_csr_corrected_count(acl_corrected_count),
      .acl_csr_uncorrectable(acl_uncorrectable),
      .acl_csr_uncorrectable_count(acl_uncorrectable_count),
      .build_csr_acl_entries(acl_entries),
      .host_csr_corrected(host_corrected),
      .host_csr_corrected_count(host_corrected_count),
      .host_csr_uncorrectable(host_uncorrectable),
      .host_csr_uncorrectable_count(host_uncorrectable_count),
      .build_csr_host_count_a(host_count_a),
      .build_csr_host_count_b(host_count_b),
      .frame_csr_crc_error(crc_error),
      .tpc_csr_retransmit(retransmit),
      .mem_csr_scrub_passes(scrub_passes),
      .csr_mem_scrub_enable(scrub_enable),
      .unit_csr_irq_event(irq_event),
      .csr_tpc_card(card),
      .csr_tpc_coord_batch(coord_batch),
      .csr_tpc_coord_mask(coord_mask),
      .csr_tpc_coord_timeout(coord_timeout),
      .csr_tpc_coord_lead(coord_lead),
      .csr_tpc_coord_start(coord_start),
      .csr_tpc_link_timeout(link_timeout),
      .csr_tpc_coord_ack_wait(coord_ack_wait),
      .tpc_csr_coord_status(coord_status),
      .tpc_csr_coord_votes(coord_votes),
      .tpc_csr_coord_unacked(coord_unacked),
      .tpc_csr_coord_silent(coord_silent),
      .tpc_csr_part_status(part_status),
      .tpc_csr_part_time(part_time)
  );

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog");
      $finish;
    end
  end

  // reference model, updated once a cycle from what the design sampled at the last rising edge
  logic [3:0] m_card;
  logic [31:0] m_link_timeout, m_coord_timeout, m_coord_ack_wait;
  logic m_scrub_enable;
  logic [15:0] m_coord_batch, m_coord_mask;
  logic [63:0] m_coord_lead;
  logic m_coord_start;
  logic [IRQ_W-1:0] m_irq_status, m_irq_enable;
  logic [31:0]
      m_corr_count, m_corr_where, m_uncorr_count, m_uncorr_where, m_crc_count, m_retx_count;
  logic [31:0] m_queue[$];

  // the transaction in flight on each channel
  logic [15:0] pending_write_addr, pending_read_addr;
  logic [31:0] pending_write_data;
  logic [ 3:0] pending_write_strb;
  logic [1:0] expected_bresp, expected_rresp;
  logic [31:0] expected_rdata;
  logic bvalid_seen = 0, rvalid_seen = 0;
  int queue_pushes = 0, queue_pops = 0, race_hits = 0, full_refusals = 0;
  int hidden_cycles = 0;

  function automatic logic [31:0] saturating_add(logic [31:0] value, int step);
    longint sum;
    sum = longint'(value) + longint'(step);
    return (sum > 64'h0000_0000_FFFF_FFFF) ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  function automatic logic [31:0] model_read(logic [15:0] addr);
    if (!model_mapped(addr)) return 32'd0;
    case (addr)
      16'h0000: return 32'h4246_4942;
      16'h0004: return {27'd0, BUILD_FULL, BUILD_REDUCED, BUILD_FULL, BUILD_FULL, BUILD_FULL};
      16'h0008: return {28'd0, m_card};
      16'h000C: return {30'd0, epoch, init_done};
      16'h0024: return QUEUE_WORDS - m_queue.size();
      16'h0030: return {batch, 8'd0, 4'(fail_reason), 1'b0, 3'(batch_state)};
      16'h0034: return records;
      16'h0038: return cycles;
      16'h0040: return 32'(free_count[1]);
      16'h0044: return 32'(free_count[2]);
      16'h0048: return 32'(free_count[3]);
      16'h004C: return 32'(free_count[4]);
      16'h0050: return 32'(free_count[5]);
      16'h0060: return m_corr_count;
      16'h0064: return m_corr_where;
      16'h0068: return m_uncorr_count;
      16'h006C: return m_uncorr_where;
      16'h0070: return m_crc_count;
      16'h0074: return m_retx_count;
      16'h0078: return {31'd0, m_scrub_enable};
      16'h007C: return scrub_passes;
      16'h0080: return 32'(m_irq_status);
      16'h0084: return 32'(m_irq_enable);
      16'h00A0, 16'h00A4, 16'h00A8, 16'h00AC, 16'h00B0, 16'h00B4, 16'h00B8, 16'h00BC:
      return {16'(acl_entries[2*((addr-16'h00A0)/4)+1]), 16'(acl_entries[2*((addr-16'h00A0)/4)])};
      16'h0090: return 32'(host_count_a);
      16'h0094: return 32'(host_count_b);
      16'h0100: return {16'd0, m_coord_batch};
      16'h0104: return {16'd0, m_coord_mask};
      16'h0108: return m_coord_timeout;
      16'h010C: return m_coord_lead[31:0];
      16'h0110: return m_coord_lead[63:32];
      16'h0118: return coord_status;
      16'h011C: return coord_votes;
      16'h0120: return m_link_timeout;
      16'h0124: return m_coord_ack_wait;
      16'h0128: return 32'(coord_unacked);
      16'h012C: return 32'(coord_silent);
      16'h0140: return part_status;
      16'h0144: return part_time[31:0];
      16'h0148: return part_time[63:32];
      default:  return 32'd0;
    endcase
  endfunction

  task automatic model_reset();
    m_card = 0;
    m_link_timeout = 0;
    m_scrub_enable = 1;
    m_coord_timeout = 0;
    m_coord_ack_wait = 0;
    m_coord_batch = 0;
    m_coord_mask = 0;
    m_coord_lead = 0;
    m_coord_start = 0;
    m_irq_status = 0;
    m_irq_enable = 0;
    m_corr_count = 0;
    m_corr_where = 0;
    m_uncorr_count = 0;
    m_uncorr_where = 0;
    m_crc_count = 0;
    m_retx_count = 0;
    m_queue.delete();
  endtask

  task automatic model_step();
    logic write_done;
    logic read_done;
    logic write_good;
    logic [IRQ_W-1:0] clear;
    logic [IRQ_W-1:0] events;
    int corrected;
    int uncorrectable;

    write_done = bvalid && !bvalid_seen;
    read_done  = rvalid && !rvalid_seen;

    // read data comes from the state before this edge
    if (read_done) begin
      expected_rdata = model_read(pending_read_addr);
      expected_rresp = model_mapped(pending_read_addr) ? OKAY : SLVERR;
    end

    write_good = 0;
    if (write_done) begin
      write_good = model_mapped(pending_write_addr) && pending_write_strb == 4'hF &&
          !(pending_write_addr == 16'h0020 && m_queue.size() == QUEUE_WORDS);
      expected_bresp = write_good ? OKAY : SLVERR;
      if (pending_write_addr == 16'h0020 && m_queue.size() == QUEUE_WORDS) full_refusals++;
    end

    // change queue
    if (word_pop) begin
      if (m_queue.size() == 0) fail("pop from an empty queue in the model");
      else void'(m_queue.pop_front());
      queue_pops++;
    end

    clear = 0;
    m_coord_start = 0;
    if (write_good) begin
      case (pending_write_addr)
        16'h0008: m_card = pending_write_data[3:0];
        16'h0020: begin
          m_queue.push_back(pending_write_data);
          queue_pushes++;
        end
        16'h0080: clear = pending_write_data[IRQ_W-1:0];
        16'h0084: m_irq_enable = pending_write_data[IRQ_W-1:0];
        16'h0100: m_coord_batch = pending_write_data[15:0];
        16'h0104: m_coord_mask = pending_write_data[15:0];
        16'h0108: m_coord_timeout = pending_write_data;
        16'h010C: m_coord_lead[31:0] = pending_write_data;
        16'h0110: m_coord_lead[63:32] = pending_write_data;
        16'h0114: m_coord_start = pending_write_data[0];
        16'h0120: m_link_timeout = pending_write_data;
        16'h0124: m_coord_ack_wait = pending_write_data;
        16'h0078: m_scrub_enable = pending_write_data[0];
        default:  ;
      endcase
    end

    // interrupts
    events = irq_event;
    if (mem_uncorrectable.valid || nh_uncorrectable.valid || acl_uncorrectable.valid || host_uncorrectable.valid)
      events[6] = 1'b1;
    if ((clear & events) != 0) race_hits++;
    m_irq_status = (m_irq_status & ~clear) | events;

    // counters
    corrected = int'(mem_corrected_count) + int'(nh_corrected_count) + int'(acl_corrected_count) +
                int'(host_corrected_count);
    uncorrectable = int'(mem_uncorrectable_count) + int'(nh_uncorrectable.valid) + int'(acl_uncorrectable_count) +
                    int'(host_uncorrectable_count);
    m_corr_count = saturating_add(m_corr_count, corrected);
    m_uncorr_count = saturating_add(m_uncorr_count, uncorrectable);
    if (acl_corrected.valid) m_corr_where = {acl_corrected.table_id, acl_corrected.addr};
    else if (host_corrected.valid) m_corr_where = {host_corrected.table_id, host_corrected.addr};
    else if (nh_corrected.valid) m_corr_where = {nh_corrected.table_id, nh_corrected.addr};
    else if (mem_corrected.valid) m_corr_where = {mem_corrected.table_id, mem_corrected.addr};
    if (acl_uncorrectable.valid) m_uncorr_where = {acl_uncorrectable.table_id, acl_uncorrectable.addr};
    else if (host_uncorrectable.valid) m_uncorr_where = {host_uncorrectable.table_id, host_uncorrectable.addr};
    else if (nh_uncorrectable.valid) m_uncorr_where = {nh_uncorrectable.table_id, nh_uncorrectable.addr};
    else if (mem_uncorrectable.valid)
      m_uncorr_where = {mem_uncorrectable.table_id, mem_uncorrectable.addr};
    m_crc_count  = saturating_add(m_crc_count, int'(crc_error));
    m_retx_count = saturating_add(m_retx_count, int'(retransmit));
  endtask

  task automatic model_compare();
    if (card !== m_card) fail($sformatf("card %h, expected %h", card, m_card));
    if (link_timeout !== m_link_timeout) fail("link timeout output");
    if (coord_ack_wait !== m_coord_ack_wait) fail("coordinator acknowledgement timeout output");
    if (scrub_enable !== m_scrub_enable) fail("scrub enable output");
    if (coord_batch !== m_coord_batch) fail("coordinator batch output");
    if (coord_mask !== m_coord_mask) fail("coordinator mask output");
    if (coord_timeout !== m_coord_timeout) fail("coordinator timeout output");
    if (coord_lead !== m_coord_lead) fail("coordinator lead output");
    if (coord_start !== m_coord_start)
      fail($sformatf("coordinator start %b, expected %b", coord_start, m_coord_start));
    if (irq !== |(m_irq_status & m_irq_enable))
      fail($sformatf("irq %b, status %h enable %h", irq, m_irq_status, m_irq_enable));
    // a word that passed through the queue's RAM may show a few cycles after its push
    if (word_valid && m_queue.size() == 0) fail("queue offers a word the model does not hold");
    if (word_valid && m_queue.size() != 0 && word !== m_queue[0])
      fail($sformatf("queue word %h, expected %h", word, m_queue[0]));
    hidden_cycles = (m_queue.size() != 0 && !word_valid) ? hidden_cycles + 1 : 0;
    if (hidden_cycles > HIDDEN_LIMIT)
      fail($sformatf("queue holds %0d words but offers none", m_queue.size()));
  endtask

  // the model runs at the falling edge; drivers change inputs one step later
  always @(negedge clk) begin
    if (!rst_n) begin
      model_reset();
      if (awready || wready || arready || bvalid || rvalid || irq || word_valid)
        fail("port active or queue not empty in reset");
    end else begin
      model_step();
      model_compare();
    end
    bvalid_seen = bvalid;
    rvalid_seen = rvalid;
  end

  // axi4-lite driver
  task automatic drive_address_write(input logic [15:0] addr, input int delay);
    repeat (delay + 1) @(negedge clk);
    #1;
    awaddr  = addr;
    awvalid = 1;
    forever begin
      if (awready) break;
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    #1;
    awvalid = 0;
    awaddr  = 16'($urandom);
  endtask

  task automatic drive_data_write(input logic [31:0] data, input logic [3:0] strb, input int delay);
    repeat (delay + 1) @(negedge clk);
    #1;
    wdata  = data;
    wstrb  = strb;
    wvalid = 1;
    forever begin
      if (wready) break;
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    #1;
    wvalid = 0;
    wdata  = $urandom;
  endtask

  task automatic take_response(output logic [1:0] resp, input bit early, input int delay);
    int waited;
    #1;
    bready = early;
    waited = 0;
    while (!bvalid) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > RESPONSE_LIMIT) begin
        fail("write response late");
        break;
      end
    end
    resp = bresp;
    if (bresp !== expected_bresp)
      fail($sformatf("bresp %0d, model %0d at %h", bresp, expected_bresp, pending_write_addr));
    if (!early) begin
      repeat (delay) @(negedge clk);
      #1;
      bready = 1;
    end
    @(negedge clk);
    #1;
    bready = 0;
  endtask

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    int aw_delay;
    int w_delay;
    bit early;
    int b_delay;
    aw_delay = $urandom_range(0, 2);
    w_delay = $urandom_range(0, 2);
    early = 1'($urandom_range(0, 1));
    b_delay = $urandom_range(0, 2);
    pending_write_addr = addr;
    pending_write_data = data;
    pending_write_strb = strb;
    fork
      drive_address_write(addr, aw_delay);
      drive_data_write(data, strb, w_delay);
    join
    take_response(resp, early, b_delay);
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int waited;
    bit early;
    repeat ($urandom_range(1, 2)) @(negedge clk);
    #1;
    pending_read_addr = addr;
    araddr = addr;
    arvalid = 1;
    forever begin
      if (arready) break;
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    #1;
    arvalid = 0;
    araddr  = 16'($urandom);
    early   = 1'($urandom_range(0, 1));
    rready  = early;
    waited  = 0;
    while (!rvalid) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > RESPONSE_LIMIT) begin
        fail("read response late");
        break;
      end
    end
    data = rdata;
    resp = rresp;
    if (rresp !== expected_rresp || rdata !== expected_rdata)
      fail($sformatf(
           "read %h gave %h/%0d, model %h/%0d", addr, rdata, rresp, expected_rdata, expected_rresp
           ));
    if (!early) begin
      repeat ($urandom_range(0, 2)) @(negedge clk);
      #1;
      rready = 1;
    end
    @(negedge clk);
    #1;
    rready = 0;
  endtask

  // status inputs and event sources
  bit pop_enable = 1;
  int event_rate = 0;
  int error_rate = 0;

  function automatic mem_error_t random_error(int rate);
    mem_error_t value;
    value.valid = ($urandom_range(0, 99) < rate);
    value.table_id = 4'($urandom_range(0, 7));
    value.addr = 28'($urandom);
    return value;
  endfunction

  task automatic randomize_status();
    init_done = 1'($urandom);
    epoch = 1'($urandom);
    batch_state = batch_state_e'($urandom_range(0, 5));
    fail_reason = fail_reason_e'($urandom_range(0, 8));
    batch = 16'($urandom);
    records = $urandom;
    cycles = $urandom;
    for (int level = 0; level < LEVELS; level++) free_count[level] = (PTR_W + 1)'($urandom);
    for (int t = 0; t < ACL_TUPLES; t++) acl_entries[t] = ACL_ENTRY_COUNT_W'($urandom);
    coord_status = $urandom;
    coord_votes = $urandom;
    coord_unacked = CARDS'($urandom);
    coord_silent = CARDS'($urandom);
    part_status = $urandom;
    part_time = {$urandom, $urandom};
    scrub_passes = $urandom;
    host_count_a = 16'($urandom);
    host_count_b = 16'($urandom);
  endtask

  always @(negedge clk) begin
    #1;
    word_pop = pop_enable && word_valid && ($urandom_range(0, 3) == 0);
    mem_corrected = random_error(error_rate);
    nh_corrected = random_error(error_rate);
    mem_uncorrectable = random_error(error_rate);
    nh_uncorrectable = random_error(error_rate);
    mem_corrected_words = MEM_EVENTS_W'($urandom_range(1, LEVELS));
    mem_uncorrectable_words = MEM_EVENTS_W'($urandom_range(1, LEVELS));
    nh_corrected_words = NH_EVENTS_W'($urandom_range(1, 2));
    acl_corrected = random_error(error_rate);
    acl_uncorrectable = random_error(error_rate);
    acl_corrected_words = ACL_EVENTS_W'($urandom_range(1, ACL_TUPLES * ACL_WAYS));
    acl_uncorrectable_words = ACL_EVENTS_W'($urandom_range(1, ACL_TUPLES * ACL_WAYS));
    host_corrected = BUILD_FULL ? random_error(error_rate) : '0;
    host_uncorrectable = BUILD_FULL ? random_error(error_rate) : '0;
    host_corrected_words = HOST_EVENTS_W'($urandom_range(1, 4));
    host_uncorrectable_words = HOST_EVENTS_W'($urandom_range(1, 4));
    crc_error = $urandom_range(0, 99) < error_rate;
    retransmit = $urandom_range(0, 99) < error_rate;
    irq_event = '0;
    for (int bit_index = 0; bit_index < IRQ_W; bit_index++)
    if (bit_index != 6 && $urandom_range(0, 99) < event_rate) irq_event[bit_index] = 1'b1;
    if ($urandom_range(0, 15) == 0) randomize_status();
  end

  // test steps
  logic [ 1:0] resp;
  logic [31:0] data;

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic read_every_register();
    foreach (registers[i]) axi_read(registers[i].addr, data, resp);
  endtask

  task automatic check_reset_values(input logic [15:0] written);
    foreach (registers[i]) begin
      axi_read(registers[i].addr, data, resp);
      if (model_mapped(
              registers[i].addr
          ) && registers[i].access != RO && registers[i].addr != 16'h0080 &&
              registers[i].addr != written && data !== (registers[i].addr == 16'h0078 ? 32'd1 : 32'd0))
        fail($sformatf("register %h not at its reset value", registers[i].addr));
    end
  endtask

  task automatic test_register_access();
    logic [31:0] value;
    for (int round = 0; round < 6; round++) begin
      foreach (registers[i]) begin
        value = $urandom;
        if (registers[i].access == W1C) value = 0;
        axi_write(registers[i].addr, value, 4'hF, resp);
        if (!model_mapped(registers[i].addr) && resp !== SLVERR)
          fail("coordinator register answered in the minimal build");
        if (model_mapped(registers[i].addr) && resp !== OKAY)
          fail($sformatf("write to %h refused", registers[i].addr));
        axi_read(registers[i].addr, data, resp);
        if (registers[i].access == RW && model_mapped(
                registers[i].addr
            ) && data !== (value & registers[i].mask))
          fail($sformatf("register %h read %h after writing %h", registers[i].addr, data, value));
        if ((registers[i].access == WO || !model_mapped(registers[i].addr)) && data !== 0)
          fail($sformatf("register %h read %h, expected 0", registers[i].addr, data));
        if ((data & ~registers[i].mask) !== 0)
          fail($sformatf("reserved bits set in %h", registers[i].addr));
      end
    end
  endtask

  task automatic test_slverr();
    logic [15:0] unmapped[18] = '{
        16'h0010,
        16'h001C,
        16'h0028,
        16'h003C,
        16'h0054,
        16'h0058,
        16'h0088,
        16'h0130,
        16'h013C,
        16'h014C,
        16'h0200,
        16'h8000,
        16'hFFFC,
        16'h0001,
        16'h0002,
        16'h0023,
        16'h0083,
        16'h0109
    };
    logic [3:0] partial[7] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'hE, 4'h8, 4'h5};
    logic [15:0] addr;
    foreach (unmapped[i]) begin
      axi_write(unmapped[i], $urandom, 4'hF, resp);
      if (resp !== SLVERR) fail($sformatf("write to unmapped %h answered %0d", unmapped[i], resp));
      axi_read(unmapped[i], data, resp);
      if (resp !== SLVERR || data !== 0)
        fail($sformatf("read of unmapped %h answered %0d/%h", unmapped[i], resp, data));
    end
    for (int trial = 0; trial < 60; trial++) begin
      addr = 16'($urandom);
      axi_write(addr, $urandom, 4'hF, resp);
      axi_read(addr, data, resp);
    end
    foreach (registers[i]) begin
      foreach (partial[j]) begin
        addr = registers[i].addr;
        axi_write(addr, $urandom, partial[j], resp);
        if (resp !== SLVERR)
          fail($sformatf("partial strobe %h on %h answered %0d", partial[j], addr, resp));
      end
    end
  endtask

  task automatic test_coordinator_start();
    int pulses;
    pulses = 0;
    fork
      begin
        axi_write(16'h0114, 32'h0000_0000, 4'hF, resp);
        axi_write(16'h0114, 32'hFFFF_FFFE, 4'hF, resp);
        axi_write(16'h0114, 32'h0000_0001, 4'hF, resp);
        axi_write(16'h0114, 32'h0000_0001, 4'h1, resp);
        wait_cycles(2);
      end
      begin
        repeat (60) begin
          @(negedge clk);
          if (coord_start) pulses++;
        end
      end
    join
    if (pulses != (BUILD_FULL ? 1 : 0))
      fail($sformatf("coordinator start pulsed %0d times", pulses));
  endtask

  task automatic test_interrupts();
    int hits_before;
    event_rate = 0;
    error_rate = 0;
    wait_cycles(2);
    axi_write(16'h0080, 32'hFFFF_FFFF, 4'hF, resp);
    axi_read(16'h0080, data, resp);
    if (data !== 0) fail("interrupt status not cleared");
    for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
      axi_write(16'h0084, 32'(1) << bit_index, 4'hF, resp);
      @(negedge clk);
      #2;
      if (bit_index == 6) mem_uncorrectable.valid = 1'b1;
      else irq_event[bit_index] = 1'b1;
      @(negedge clk);
      #2;
      if (!irq) fail($sformatf("irq not raised by bit %0d", bit_index));
      axi_read(16'h0080, data, resp);
      if (data !== (32'(1) << bit_index))
        fail($sformatf("status %h after event %0d", data, bit_index));
      axi_write(16'h0080, ~(32'(1) << bit_index), 4'hF, resp);
      if (!irq) fail("clearing other bits dropped irq");
      axi_write(16'h0080, 32'(1) << bit_index, 4'hF, resp);
      wait_cycles(1);
      if (irq) fail($sformatf("irq still high after clearing bit %0d", bit_index));
    end

    // an event in the clearing write's own cycle must survive the clear
    axi_write(16'h0084, IRQ_ALL, 4'hF, resp);
    for (int offset = 0; offset < 8; offset++) begin
      for (int bit_index = 0; bit_index < IRQ_W; bit_index += 3) begin
        fork
          axi_write(16'h0080, IRQ_ALL, 4'hF, resp);
          begin
            repeat (offset) @(negedge clk);
            #2;
            if (bit_index == 6) nh_uncorrectable.valid = 1'b1;
            else irq_event[bit_index] = 1'b1;
          end
        join
        wait_cycles(2);
        axi_read(16'h0080, data, resp);
      end
    end
    axi_write(16'h0080, IRQ_ALL, 4'hF, resp);

    // the write commits at the edge after both halves are taken, so aim the event there
    for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
      hits_before = race_hits;
      pending_write_addr = 16'h0080;
      pending_write_data = IRQ_ALL;
      pending_write_strb = 4'hF;
      fork
        drive_address_write(16'h0080, $urandom_range(0, 2));
        drive_data_write(IRQ_ALL, 4'hF, $urandom_range(0, 2));
      join
      #1;
      if (bit_index == 6) mem_uncorrectable.valid = 1'b1;
      else irq_event[bit_index] = 1'b1;
      take_response(resp, 1'b1, 0);
      wait_cycles(1);
      if (race_hits != hits_before + 1)
        fail($sformatf("event on bit %0d missed the clearing write", bit_index));
      axi_read(16'h0080, data, resp);
      if (data[bit_index] !== 1'b1)
        fail($sformatf("clear in the event's cycle dropped bit %0d", bit_index));
      axi_write(16'h0080, IRQ_ALL, 4'hF, resp);
    end
    $display("clear races %0d", race_hits);
  endtask

  task automatic test_full_queue();
    int free_words;
    int pops_before;
    int size_before;
    pop_enable = 0;
    wait_cycles(4);
    axi_read(16'h0024, data, resp);
    free_words = data;
    for (int index = 0; index < free_words; index++) begin
      axi_write(16'h0020, 32'hC000_0000 + index, 4'hF, resp);
      if (resp !== OKAY) fail($sformatf("queue refused word %0d of %0d free", index, free_words));
      if (index % 97 == 0) axi_read(16'h0024, data, resp);
    end
    axi_read(16'h0024, data, resp);
    if (data !== 0) fail($sformatf("free count %0d on a full queue", data));

    // refused without a stall, and nothing taken
    for (int attempt = 0; attempt < 3; attempt++) begin
      axi_write(16'h0020, 32'hDEAD_0001, 4'hF, resp);
      if (resp !== SLVERR) fail("full queue took a word");
      axi_write(16'h0008, 32'h5, 4'hF, resp);
      if (resp !== OKAY) fail("register write behind a full queue failed");
      axi_read(16'h0024, data, resp);
      if (data !== 0) fail("refused word changed the free count");
    end

    // room for one word, then the retry
    pops_before = queue_pops;
    @(negedge clk);
    #1;
    pop_enable = 1;
    wait (queue_pops > pops_before);
    @(negedge clk);
    #2;
    pop_enable = 0;
    wait_cycles(2);
    axi_write(16'h0020, 32'hDEAD_0001, 4'hF, resp);
    if (resp !== OKAY) fail("retry after a pop refused");
    size_before = m_queue.size();
    axi_write(16'h0020, 32'hDEAD_0002, 4'hF, resp);
    if ((resp === SLVERR) != (size_before == QUEUE_WORDS))
      fail("second word after the retry answered wrongly");
    pop_enable = 1;
    wait (m_queue.size() == 0);
    wait_cycles(2);
    axi_read(16'h0024, data, resp);
    if (data !== QUEUE_WORDS) fail($sformatf("free count %0d after draining", data));
  endtask

  task automatic test_counter_saturation();
    error_rate = 0;
    wait_cycles(2);
    @(negedge clk);
    force dut.corr_count_q = 32'hFFFF_FFFD;
    force dut.uncorr_count_q = 32'hFFFF_FFFE;
    force dut.crc_count_q = 32'hFFFF_FFFE;
    force dut.retx_count_q = 32'hFFFF_FFFE;
    @(posedge clk);
    #1;
    release dut.corr_count_q;
    release dut.uncorr_count_q;
    release dut.crc_count_q;
    release dut.retx_count_q;
    m_corr_count = 32'hFFFF_FFFD;
    m_uncorr_count = 32'hFFFF_FFFE;
    m_crc_count = 32'hFFFF_FFFE;
    m_retx_count = 32'hFFFF_FFFE;
    axi_read(16'h0060, data, resp);
    if (data !== 32'hFFFF_FFFD) fail($sformatf("counter preset did not take (%h)", data));
    error_rate = 60;
    wait_cycles(40);
    error_rate = 0;
    wait_cycles(2);
    foreach (registers[i])
      if (registers[i].addr >= 16'h0060 && registers[i].addr <= 16'h0074)
        axi_read(registers[i].addr, data, resp);
    axi_read(16'h0060, data, resp);
    if (data !== 32'hFFFF_FFFF) fail("corrected count did not saturate");
  endtask

  task automatic test_reset_access();
    // words left in the queue must be gone after reset
    pop_enable = 0;
    for (int index = 0; index < 5; index++) axi_write(16'h0020, $urandom, 4'hF, resp);
    wait_cycles(HIDDEN_LIMIT);
    if (!word_valid) fail("queue empty before the reset test");
    queue_pushes -= m_queue.size();

    // valid on every channel through reset, taken in the first cycle out of it
    @(negedge clk);
    #1;
    rst_n = 0;
    awvalid = 1;
    awaddr = 16'h0008;
    wvalid = 1;
    wdata = 32'h9;
    wstrb = 4'hF;
    arvalid = 1;
    araddr = 16'h0000;
    pending_write_addr = 16'h0008;
    pending_write_data = 32'h9;
    pending_write_strb = 4'hF;
    pending_read_addr = 16'h0000;
    wait_cycles(5);
    #1;
    rst_n = 1;
    #1;
    if (!awready || !wready || !arready)
      fail("a channel was not ready in the first cycle out of reset");
    @(negedge clk);
    if (awready || wready || arready)
      fail("transfer offered through reset not taken at the first edge");
    #1;
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    bready  = 1;
    rready  = 1;
    wait_cycles(4);
    bready = 0;
    rready = 0;
    pop_enable = 1;
    if (m_card !== 4'h9) fail("write offered through reset was not applied");
    check_reset_values(16'h0008);
  endtask

  // a write and a read raised in the first cycle out of reset are answered as in any other cycle
  task automatic test_first_cycle();
    logic [3:0] card_value;
    card_value = 4'($urandom_range(1, 15));
    @(negedge clk);
    #1;
    rst_n = 0;
    wait_cycles(3);
    #1;
    rst_n = 1;
    #1;
    awvalid = 1;
    awaddr = 16'h0008;
    wvalid = 1;
    wdata = 32'(card_value);
    wstrb = 4'hF;
    arvalid = 1;
    araddr = 16'h0008;
    pending_write_addr = 16'h0008;
    pending_write_data = 32'(card_value);
    pending_write_strb = 4'hF;
    pending_read_addr = 16'h0008;
    if (!awready || !wready || !arready) fail("a channel was not ready when valid rose in the first cycle out of reset");
    @(negedge clk);
    #1;
    if (awready || wready || arready) fail("transfer raised in the first cycle out of reset not taken at the first edge");
    if (bvalid || rvalid) fail("response in the second cycle out of reset");
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    @(negedge clk);
    #1;
    if (!bvalid || !rvalid) fail("no response in the third cycle out of reset");
    if (bresp !== OKAY) fail("first-cycle write not answered OKAY");
    if (rresp !== OKAY || rdata !== 32'd0) fail($sformatf("first-cycle read of CARD gave %h, expected the reset value", rdata));
    bready = 1;
    rready = 1;
    @(negedge clk);
    #1;
    bready = 0;
    rready = 0;
    if (m_card !== card_value || card !== card_value) fail("first-cycle write was not applied");
  endtask

  // both channels at once, so reads and writes commit in the same cycle
  task automatic test_concurrent();
    logic [ 1:0] write_resp;
    logic [ 1:0] read_resp;
    logic [31:0] read_data;
    fork
      for (int index = 0; index < 120; index++) begin
        int pick;
        pick = $urandom_range(0, registers.size() - 1);
        axi_write(registers[pick].addr, (registers[pick].access == W1C) ? 32'($urandom_range(0, 255
                  )) : $urandom, 4'hF, write_resp);
      end
      for (int index = 0; index < 160; index++)
      axi_read(registers[$urandom_range(0, registers.size()-1)].addr, read_data, read_resp);
    join
  endtask

  initial begin
    #1;
    rst_n = 0;
    build_register_table();
    model_reset();
    awvalid = 1;
    wvalid = 1;
    arvalid = 1;
    awaddr = 16'h0084;
    wdata = 32'h0000_00A5;
    wstrb = 4'hF;
    araddr = 16'h0004;
    pending_write_addr = 16'h0084;
    pending_write_data = 32'h0000_00A5;
    pending_write_strb = 4'hF;
    pending_read_addr = 16'h0004;
    repeat (4) @(negedge clk);
    #1;
    rst_n = 1;
    #1;
    if (!awready || !wready || !arready) fail("not ready in the first cycle out of reset");
    @(negedge clk);
    if (awready || wready || arready)
      fail("transfer offered through reset not taken at the first edge");
    #1;
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    bready  = 1;
    rready  = 1;
    wait_cycles(4);
    #1;
    bready = 0;
    rready = 0;
    if (m_irq_enable !== 8'hA5) fail("first write after reset lost");

    randomize_status();
    check_reset_values(16'h0084);
    test_register_access();
    event_rate = 3;
    error_rate = 5;
    for (int round = 0; round < 4; round++) read_every_register();
    test_slverr();
    test_concurrent();
    test_coordinator_start();
    test_interrupts();
    event_rate = 3;
    test_full_queue();
    test_counter_saturation();
    test_reset_access();
    test_first_cycle();
    event_rate = 2;
    error_rate = 2;
    for (int index = 0; index < 40; index++) begin
      axi_write(16'h0020, $urandom, 4'hF, resp);
      if (index % 5 == 0) read_every_register();
    end
    wait (m_queue.size() == 0);
    wait_cycles(4);

    if (queue_pushes != queue_pops)
      fail($sformatf("%0d words written, %0d taken", queue_pushes, queue_pops));
    if (full_refusals == 0) fail("the full queue was never met");
    $display("queue words %0d, full refusals %0d, clear races %0d, cycles %0d", queue_pushes,
             full_refusals, race_hits, cycle);
    if (errors == 0) $display("RESULT: PASS tb_csr");
    else $display("RESULT: FAIL tb_csr (%0d errors)", errors);
    $finish;
  end

endmodule
