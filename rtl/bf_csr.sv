module bf_csr
  import bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // axi4-lite slave
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    // verilator lint_off UNUSEDSIGNAL
    input logic [2:0] s_axil_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    // verilator lint_off UNUSEDSIGNAL
    input logic [2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic irq,

    // change queue to the builder
    output logic csr_build_word_valid,
    output logic [31:0] csr_build_word,
    input logic build_csr_word_pop,

    // status
    input logic mem_key_init_done,
    input logic tpc_csr_epoch,
    input batch_state_e build_csr_batch_state,
    input fail_reason_e build_csr_fail_reason,
    input logic [BATCH_W-1:0] build_csr_batch,
    input logic [31:0] build_csr_records,
    input logic [31:0] build_csr_cycles,
    // verilator lint_off UNUSEDSIGNAL
    input logic [LEVELS-1:0][PTR_W:0] mem_csr_free_count,
    // verilator lint_on UNUSEDSIGNAL
    input mem_error_t mem_csr_corrected,
    input logic [MEM_EVENTS_W-1:0] mem_csr_corrected_count,
    input mem_error_t mem_csr_uncorrectable,
    input logic [MEM_EVENTS_W-1:0] mem_csr_uncorrectable_count,
    input mem_error_t nh_csr_corrected,
    input logic [NH_EVENTS_W-1:0] nh_csr_corrected_count,
    input mem_error_t nh_csr_uncorrectable,
    input mem_error_t acl_csr_corrected,
    input logic [ACL_EVENTS_W-1:0] acl_csr_corrected_count,
    input mem_error_t acl_csr_uncorrectable,
    input logic [ACL_EVENTS_W-1:0] acl_csr_uncorrectable_count,
    input logic [ACL_TUPLES-1:0][ACL_ENTRY_COUNT_W-1:0] build_csr_acl_entries,
    input mem_error_t host_csr_corrected,
    input logic [HOST_EVENTS_W-1:0] host_csr_corrected_count,
    input mem_error_t host_csr_uncorrectable,
    input logic [HOST_EVENTS_W-1:0] host_csr_uncorrectable_count,
    // verilator lint_off UNUSEDSIGNAL
    input logic [15:0] build_csr_host_count_a,
    input logic [15:0] build_csr_host_count_b,
    // verilator lint_on UNUSEDSIGNAL
    input logic frame_csr_crc_error,
    input logic tpc_csr_retransmit,
    input logic [31:0] mem_csr_scrub_passes,
    output logic csr_mem_scrub_enable,
    input logic [IRQ_W-1:0] unit_csr_irq_event,

    // commit unit settings and status
    output logic [CARD_W-1:0] csr_tpc_card,
    output logic [BATCH_W-1:0] csr_tpc_coord_batch,
    output logic [CARDS-1:0] csr_tpc_coord_mask,
    output logic [31:0] csr_tpc_coord_timeout,
    output logic [TIME_W-1:0] csr_tpc_coord_lead,
    output logic csr_tpc_coord_start,
    output logic [31:0] csr_tpc_link_timeout,
    output logic [31:0] csr_tpc_coord_ack_wait,
    input logic [31:0] tpc_csr_coord_status,
    input logic [31:0] tpc_csr_coord_votes,
    input logic [CARDS-1:0] tpc_csr_coord_unacked,
    input logic [CARDS-1:0] tpc_csr_coord_silent,
    input logic [31:0] tpc_csr_part_status,
    input logic [TIME_W-1:0] tpc_csr_part_time
);

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  localparam logic [31:0] ID_VALUE = 32'h4246_4942;
  localparam logic [31:0] BUILD_VALUE = {27'd0, HOST_EN, REDUCED, COORD_EN, ACL_EN, IPV6_EN};

  localparam int CQ_COUNT_W = $clog2(CQ_DEPTH) + 1;

  // register addresses
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BUILD = 16'h0004;
  localparam logic [15:0] ADDR_CARD = 16'h0008;
  localparam logic [15:0] ADDR_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_CQ_WINDOW = 16'h0020;
  localparam logic [15:0] ADDR_CQ_FREE = 16'h0024;
  localparam logic [15:0] ADDR_BATCH_STATUS = 16'h0030;
  localparam logic [15:0] ADDR_BATCH_RECORDS = 16'h0034;
  localparam logic [15:0] ADDR_BATCH_CYCLES = 16'h0038;
  localparam logic [15:0] ADDR_POOL_FREE1 = 16'h0040;
  localparam logic [15:0] ADDR_POOL_FREE2 = 16'h0044;
  localparam logic [15:0] ADDR_POOL_FREE3 = 16'h0048;
  localparam logic [15:0] ADDR_POOL_FREE4 = 16'h004C;
  localparam logic [15:0] ADDR_POOL_FREE5 = 16'h0050;
  localparam logic [15:0] ADDR_CORR_COUNT = 16'h0060;
  localparam logic [15:0] ADDR_CORR_WHERE = 16'h0064;
  localparam logic [15:0] ADDR_UNCORR_COUNT = 16'h0068;
  localparam logic [15:0] ADDR_UNCORR_WHERE = 16'h006C;
  localparam logic [15:0] ADDR_CRC_COUNT = 16'h0070;
  localparam logic [15:0] ADDR_RETX_COUNT = 16'h0074;
  localparam logic [15:0] ADDR_SCRUB = 16'h0078;
  localparam logic [15:0] ADDR_SCRUB_PASSES = 16'h007C;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0080;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0084;
  localparam logic [15:0] ADDR_ACL_ENTRIES0 = 16'h00A0;
  localparam logic [15:0] ADDR_ACL_ENTRIES7 = 16'h00BC;
  localparam logic [15:0] ADDR_HOST_COUNT_A = 16'h0090;
  localparam logic [15:0] ADDR_HOST_COUNT_B = 16'h0094;
  localparam logic [15:0] ADDR_COORD_BATCH = 16'h0100;
  localparam logic [15:0] ADDR_COORD_MASK = 16'h0104;
  localparam logic [15:0] ADDR_COORD_TIMEOUT = 16'h0108;
  localparam logic [15:0] ADDR_COORD_LEAD_LO = 16'h010C;
  localparam logic [15:0] ADDR_COORD_LEAD_HI = 16'h0110;
  localparam logic [15:0] ADDR_COORD_START = 16'h0114;
  localparam logic [15:0] ADDR_COORD_STATUS = 16'h0118;
  localparam logic [15:0] ADDR_COORD_VOTES = 16'h011C;
  localparam logic [15:0] ADDR_LINK_TIMEOUT = 16'h0120;
  localparam logic [15:0] ADDR_COORD_ACK_WAIT = 16'h0124;
  localparam logic [15:0] ADDR_COORD_UNACKED = 16'h0128;
  localparam logic [15:0] ADDR_COORD_SILENT = 16'h012C;
  localparam logic [15:0] ADDR_PART_STATUS = 16'h0140;
  localparam logic [15:0] ADDR_PART_TIME_LO = 16'h0144;
  localparam logic [15:0] ADDR_PART_TIME_HI = 16'h0148;

  function automatic logic addr_mapped(input logic [15:0] addr);
    case (addr)
      ADDR_ID, ADDR_BUILD, ADDR_CARD, ADDR_STATUS, ADDR_CQ_WINDOW, ADDR_CQ_FREE, ADDR_BATCH_STATUS,
      ADDR_BATCH_RECORDS, ADDR_BATCH_CYCLES, ADDR_POOL_FREE1, ADDR_POOL_FREE2, ADDR_POOL_FREE3,
      ADDR_POOL_FREE4, ADDR_POOL_FREE5, ADDR_CORR_COUNT, ADDR_CORR_WHERE, ADDR_UNCORR_COUNT,
      ADDR_UNCORR_WHERE, ADDR_CRC_COUNT, ADDR_RETX_COUNT, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE,
      ADDR_LINK_TIMEOUT, ADDR_PART_STATUS, ADDR_PART_TIME_LO, ADDR_PART_TIME_HI,
      ADDR_SCRUB, ADDR_SCRUB_PASSES:
      return 1'b1;
      ADDR_COORD_BATCH, ADDR_COORD_MASK, ADDR_COORD_TIMEOUT, ADDR_COORD_LEAD_LO, ADDR_COORD_LEAD_HI,
      ADDR_COORD_START, ADDR_COORD_STATUS, ADDR_COORD_VOTES, ADDR_COORD_ACK_WAIT, ADDR_COORD_UNACKED,
      ADDR_COORD_SILENT:
      return COORD_EN;
      ADDR_HOST_COUNT_A, ADDR_HOST_COUNT_B:
      return HOST_EN;
      default: return ACL_EN && addr >= ADDR_ACL_ENTRIES0 && addr <= ADDR_ACL_ENTRIES7 && addr[1:0] == 2'b00;
    endcase
  endfunction

  function automatic logic [31:0] add_saturate(input logic [31:0] value, input logic [6:0] step);
    logic [32:0] sum;
    sum = {1'b0, value} + {26'd0, step};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // write channel
  logic aw_held_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic w_held_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [AXIL_DATA_W/8-1:0] w_strb_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic write_fire;
  logic write_error;
  logic write_ok;
  logic cq_full;

  logic aw_take;
  logic w_take;

  // rst_n is released synchronously, so the readies follow it directly and can take a transfer in
  // the first cycle out of reset. The flops use the takes without rst_n because reset holds them anyway.
  assign aw_take = s_axil_awvalid && !aw_held_q;
  assign w_take = s_axil_wvalid && !w_held_q;
  assign s_axil_awready = rst_n && !aw_held_q;
  assign s_axil_wready = rst_n && !w_held_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
    end else begin
      if (aw_take) aw_held_q <= 1'b1;
      else if (write_fire) aw_held_q <= 1'b0;
      if (w_take) w_held_q <= 1'b1;
      else if (write_fire) w_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) aw_addr_q <= s_axil_awaddr;
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  assign write_fire = aw_held_q && w_held_q && !bvalid_q;

  // a full queue refuses the word at once, because a stall here would also hold the coordinator's
  // start register behind it
  assign write_error = !addr_mapped(
      aw_addr_q
  ) || w_strb_q != 4'hf || (aw_addr_q == ADDR_CQ_WINDOW && cq_full);
  assign write_ok = write_fire && !write_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RESP_OKAY;
    end else if (write_fire) begin
      bvalid_q <= 1'b1;
      bresp_q  <= write_error ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axil_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  // register write enables
  logic card_write;
  logic cq_push;
  logic irq_status_write;
  logic irq_enable_write;
  logic link_timeout_write;
  logic coord_batch_write;
  logic coord_mask_write;
  logic coord_timeout_write;
  logic coord_lead_lo_write;
  logic coord_lead_hi_write;
  logic coord_start_write;
  logic coord_ack_wait_write;

  assign card_write = write_ok && aw_addr_q == ADDR_CARD;
  assign cq_push = write_ok && aw_addr_q == ADDR_CQ_WINDOW;
  assign irq_status_write = write_ok && aw_addr_q == ADDR_IRQ_STATUS;
  assign irq_enable_write = write_ok && aw_addr_q == ADDR_IRQ_ENABLE;
  assign link_timeout_write = write_ok && aw_addr_q == ADDR_LINK_TIMEOUT;
  assign coord_batch_write = write_ok && aw_addr_q == ADDR_COORD_BATCH;
  assign coord_mask_write = write_ok && aw_addr_q == ADDR_COORD_MASK;
  assign coord_timeout_write = write_ok && aw_addr_q == ADDR_COORD_TIMEOUT;
  assign coord_lead_lo_write = write_ok && aw_addr_q == ADDR_COORD_LEAD_LO;
  assign coord_lead_hi_write = write_ok && aw_addr_q == ADDR_COORD_LEAD_HI;
  assign coord_start_write = write_ok && aw_addr_q == ADDR_COORD_START;
  assign coord_ack_wait_write = write_ok && aw_addr_q == ADDR_COORD_ACK_WAIT;

  // settings
  logic [CARD_W-1:0] card_q;
  logic [31:0] link_timeout_q;
  logic [BATCH_W-1:0] coord_batch_q;
  logic [CARDS-1:0] coord_mask_q;
  logic [31:0] coord_timeout_q;
  logic [TIME_W-1:0] coord_lead_q;
  logic coord_start_q;
  logic [31:0] coord_ack_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      card_q <= '0;
      link_timeout_q <= '0;
      coord_batch_q <= '0;
      coord_mask_q <= '0;
      coord_timeout_q <= '0;
      coord_lead_q <= '0;
      coord_start_q <= 1'b0;
      coord_ack_wait_q <= '0;
    end else begin
      if (card_write) card_q <= w_data_q[CARD_W-1:0];
      if (link_timeout_write) link_timeout_q <= w_data_q;
      if (coord_batch_write) coord_batch_q <= w_data_q[BATCH_W-1:0];
      if (coord_mask_write) coord_mask_q <= w_data_q[CARDS-1:0];
      if (coord_timeout_write) coord_timeout_q <= w_data_q;
      if (coord_lead_lo_write) coord_lead_q[31:0] <= w_data_q;
      if (coord_lead_hi_write) coord_lead_q[63:32] <= w_data_q;
      coord_start_q <= coord_start_write && w_data_q[0];
      if (coord_ack_wait_write) coord_ack_wait_q <= w_data_q;
    end
  end

  assign csr_tpc_card = card_q;
  assign csr_tpc_link_timeout = link_timeout_q;
  assign csr_tpc_coord_batch = coord_batch_q;
  assign csr_tpc_coord_mask = coord_mask_q;
  assign csr_tpc_coord_timeout = coord_timeout_q;
  assign csr_tpc_coord_lead = coord_lead_q;
  assign csr_tpc_coord_start = coord_start_q;
  assign csr_tpc_coord_ack_wait = coord_ack_wait_q;

  // change queue
  logic cq_empty;
  logic [CQ_COUNT_W-1:0] cq_count;
  logic [CQ_COUNT_W-1:0] cq_free;

  bf_fifo #(
      .WIDTH(32),
      .DEPTH(CQ_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(cq_push),
      .push_data(w_data_q),
      .full(cq_full),
      .pop(build_csr_word_pop),
      .pop_data(csr_build_word),
      .empty(cq_empty),
      .count(cq_count)
  );

  assign csr_build_word_valid = !cq_empty;
  assign cq_free = CQ_COUNT_W'(CQ_DEPTH) - cq_count;

  // error counters
  logic [31:0] corr_count_q;
  logic [31:0] corr_where_q;
  logic [31:0] uncorr_count_q;
  logic [31:0] uncorr_where_q;
  logic [31:0] crc_count_q;
  logic [31:0] retx_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_count_q <= '0;
      corr_where_q <= '0;
      uncorr_count_q <= '0;
      uncorr_where_q <= '0;
      crc_count_q <= '0;
      retx_count_q <= '0;
    end else begin
      if (mem_csr_corrected.valid || nh_csr_corrected.valid || acl_csr_corrected.valid || host_csr_corrected.valid)
        corr_count_q <= add_saturate(
            corr_count_q,
            7'(mem_csr_corrected_count) + 7'(nh_csr_corrected_count) + 7'(acl_csr_corrected_count) +
                7'(host_csr_corrected_count)
        );
      if (acl_csr_corrected.valid)
        corr_where_q <= {acl_csr_corrected.table_id, acl_csr_corrected.addr};
      else if (host_csr_corrected.valid)
        corr_where_q <= {host_csr_corrected.table_id, host_csr_corrected.addr};
      else if (nh_csr_corrected.valid)
        corr_where_q <= {nh_csr_corrected.table_id, nh_csr_corrected.addr};
      else if (mem_csr_corrected.valid)
        corr_where_q <= {mem_csr_corrected.table_id, mem_csr_corrected.addr};

      if (mem_csr_uncorrectable.valid || nh_csr_uncorrectable.valid || acl_csr_uncorrectable.valid ||
          host_csr_uncorrectable.valid)
        uncorr_count_q <= add_saturate(
            uncorr_count_q,
            7'(mem_csr_uncorrectable_count) + 7'(nh_csr_uncorrectable.valid) + 7'(acl_csr_uncorrectable_count) +
                7'(host_csr_uncorrectable_count)
        );
      if (acl_csr_uncorrectable.valid)
        uncorr_where_q <= {acl_csr_uncorrectable.table_id, acl_csr_uncorrectable.addr};
      else if (host_csr_uncorrectable.valid)
        uncorr_where_q <= {host_csr_uncorrectable.table_id, host_csr_uncorrectable.addr};
      else if (nh_csr_uncorrectable.valid)
        uncorr_where_q <= {nh_csr_uncorrectable.table_id, nh_csr_uncorrectable.addr};
      else if (mem_csr_uncorrectable.valid)
        uncorr_where_q <= {mem_csr_uncorrectable.table_id, mem_csr_uncorrectable.addr};

      if (frame_csr_crc_error) crc_count_q <= add_saturate(crc_count_q, 7'd1);
      if (tpc_csr_retransmit) retx_count_q <= add_saturate(retx_count_q, 7'd1);
    end
  end

  // scrubber enable, reset 1
  logic scrub_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_enable_q <= 1'b1;
    end else if (write_ok && aw_addr_q == ADDR_SCRUB) begin
      scrub_enable_q <= w_data_q[0];
    end
  end

  assign csr_mem_scrub_enable = scrub_enable_q;

  // interrupts
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;

  always_comb begin
    irq_event = unit_csr_irq_event;
    irq_event[IRQ_UNCORRECTABLE] = unit_csr_irq_event[IRQ_UNCORRECTABLE] || mem_csr_uncorrectable.valid ||
        nh_csr_uncorrectable.valid || acl_csr_uncorrectable.valid || host_csr_uncorrectable.valid;
  end

  assign irq_clear = irq_status_write ? w_data_q[IRQ_W-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      if (irq_enable_write) irq_enable_q <= w_data_q[IRQ_W-1:0];
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // read channel
  logic ar_held_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic rvalid_q;
  logic [1:0] rresp_q;
  logic [AXIL_DATA_W-1:0] rdata_q;
  logic [AXIL_DATA_W-1:0] read_value;

  logic ar_take;

  assign ar_take = s_axil_arvalid && !ar_held_q && !rvalid_q;
  assign s_axil_arready = rst_n && !ar_held_q && !rvalid_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp = rresp_q;
  assign s_axil_rdata = rdata_q;

  always_ff @(posedge clk) begin
    if (ar_take) ar_addr_q <= s_axil_araddr;
  end

  always_comb begin
    read_value = '0;
    case (ar_addr_q)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_BUILD: read_value = BUILD_VALUE;
      ADDR_CARD: read_value = 32'(card_q);
      ADDR_STATUS: read_value = {30'd0, tpc_csr_epoch, mem_key_init_done};
      ADDR_CQ_FREE: read_value = 32'(cq_free);
      ADDR_BATCH_STATUS:
      read_value = {build_csr_batch, 8'd0, build_csr_fail_reason, 1'b0, build_csr_batch_state};
      ADDR_BATCH_RECORDS: read_value = build_csr_records;
      ADDR_BATCH_CYCLES: read_value = build_csr_cycles;
      ADDR_POOL_FREE1: read_value = 32'(mem_csr_free_count[1]);
      ADDR_POOL_FREE2: read_value = 32'(mem_csr_free_count[2]);
      ADDR_POOL_FREE3: read_value = 32'(mem_csr_free_count[3]);
      ADDR_POOL_FREE4: read_value = 32'(mem_csr_free_count[4]);
      ADDR_POOL_FREE5: read_value = 32'(mem_csr_free_count[5]);
      ADDR_CORR_COUNT: read_value = corr_count_q;
      ADDR_CORR_WHERE: read_value = corr_where_q;
      ADDR_UNCORR_COUNT: read_value = uncorr_count_q;
      ADDR_UNCORR_WHERE: read_value = uncorr_where_q;
      ADDR_CRC_COUNT: read_value = crc_count_q;
      ADDR_RETX_COUNT: read_value = retx_count_q;
      ADDR_SCRUB: read_value = {31'd0, scrub_enable_q};
      ADDR_SCRUB_PASSES: read_value = mem_csr_scrub_passes;
      ADDR_IRQ_STATUS: read_value = 32'(irq_status_q);
      ADDR_IRQ_ENABLE: read_value = 32'(irq_enable_q);
      ADDR_LINK_TIMEOUT: read_value = link_timeout_q;
      ADDR_PART_STATUS: read_value = tpc_csr_part_status;
      ADDR_PART_TIME_LO: read_value = tpc_csr_part_time[31:0];
      ADDR_PART_TIME_HI: read_value = tpc_csr_part_time[63:32];
      default: read_value = '0;
    endcase

    // entries per tuple, two tuples a word
    if (ACL_EN && addr_mapped(ar_addr_q) && ar_addr_q >= ADDR_ACL_ENTRIES0 && ar_addr_q <= ADDR_ACL_ENTRIES7) begin
      read_value = {
        16'(build_csr_acl_entries[{ar_addr_q[4:2], 1'b1}]), 16'(build_csr_acl_entries[{ar_addr_q[4:2], 1'b0}])
      };
    end

    if (HOST_EN) begin
      case (ar_addr_q)
        ADDR_HOST_COUNT_A: read_value = 32'(build_csr_host_count_a);
        ADDR_HOST_COUNT_B: read_value = 32'(build_csr_host_count_b);
        default: ;
      endcase
    end

    if (COORD_EN) begin
      case (ar_addr_q)
        ADDR_COORD_BATCH: read_value = 32'(coord_batch_q);
        ADDR_COORD_MASK: read_value = 32'(coord_mask_q);
        ADDR_COORD_TIMEOUT: read_value = coord_timeout_q;
        ADDR_COORD_LEAD_LO: read_value = coord_lead_q[31:0];
        ADDR_COORD_LEAD_HI: read_value = coord_lead_q[63:32];
        ADDR_COORD_STATUS: read_value = tpc_csr_coord_status;
        ADDR_COORD_VOTES: read_value = tpc_csr_coord_votes;
        ADDR_COORD_ACK_WAIT: read_value = coord_ack_wait_q;
        ADDR_COORD_UNACKED: read_value = 32'(tpc_csr_coord_unacked);
        ADDR_COORD_SILENT: read_value = 32'(tpc_csr_coord_silent);
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rresp_q   <= RESP_OKAY;
      rdata_q   <= '0;
    end else begin
      if (ar_take) ar_held_q <= 1'b1;
      else if (ar_held_q) ar_held_q <= 1'b0;

      if (ar_held_q) begin
        rvalid_q <= 1'b1;
        rresp_q  <= addr_mapped(ar_addr_q) ? RESP_OKAY : RESP_SLVERR;
        rdata_q  <= read_value;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

endmodule
