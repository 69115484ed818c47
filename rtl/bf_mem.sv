module bf_mem import bf_pkg::*; #(
  parameter int LOG_LIMIT = 4096
) (
  input  logic                             clk,
  input  logic                             rst_n,
  output logic                             mem_key_init_done,
  // lookup and probe reads
  input  logic [LEVELS-1:0]                tree_mem_read,
  input  logic [LEVELS-1:0][PTR_W-1:0]     tree_mem_addr,
  input  logic [LEVELS-1:0]                tree_mem_slot,
  output node_t [LEVELS-1:0]               mem_tree_word,
  output logic [LEVELS-1:0]                mem_tree_uncorrectable,
  // builder writes
  input  node_write_t [LEVELS-1:0]         build_mem_write,
  output logic [LEVELS-1:0]                mem_build_write_done,
  // node allocation, levels 1 to 5
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [LEVELS-1:0]                build_mem_alloc,
  output logic [LEVELS-1:0]                mem_build_alloc_valid,
  output logic [LEVELS-1:0]                mem_build_alloc_ok,
  output logic [LEVELS-1:0][PTR_W-1:0]     mem_build_alloc_index,
  input  logic [LEVELS-1:0]                build_mem_replace,
  input  logic [LEVELS-1:0][PTR_W-1:0]     build_mem_replace_index,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                             build_mem_batch_begin,
  // retirement
  input  logic                             build_mem_retire,
  input  logic                             build_mem_retire_commit,
  input  logic                             build_mem_retire_epoch,
  output logic                             mem_build_retire_done,
  output logic                             mem_build_log_overflow,
  // in-flight accounting
  input  logic                             key_mem_enter,
  input  logic                             key_mem_enter_epoch,
  input  logic                             nh_mem_exit,
  input  logic                             nh_mem_exit_epoch,
  // status
  output logic [LEVELS-1:0][PTR_W:0]       mem_csr_free_count,
  output mem_error_t                       mem_csr_corrected,
  output mem_error_t                       mem_csr_uncorrectable
);

  localparam int ROOT_W = level_addr_w(0);
  localparam int FLIGHT_W = 8;

  typedef enum logic [1:0] {
    RETIRE_IDLE,
    RETIRE_WAIT,
    RETIRE_DRAIN
  } retire_state_e;

  // root slot sweep after reset
  logic [ROOT_W-1:0] sweep_q;
  logic init_done_q;
  logic sweep_write;

  // A lookup or probe read at level 0 delays the sweep by a cycle.
  assign sweep_write = !init_done_q && !tree_mem_read[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
      init_done_q <= 1'b0;
    end else if (sweep_write) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == ROOT_W'(ROOT_SLOTS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign mem_key_init_done = init_done_q;

  // node banks
  logic [LEVELS-1:0] corrected_s1;
  logic [LEVELS-1:0] uncorrectable_s1;
  logic [LEVELS-1:0] read_s1;
  logic [LEVELS-1:0][PTR_W-1:0] addr_s1;

  for (genvar level = 0; level < LEVELS; level++) begin : g_bank
    localparam int DEPTH = level_nodes(level);
    localparam int BANK_ADDR_W = level_addr_w(level);

    logic slot_write;
    logic write;
    logic enable;
    logic [BANK_ADDR_W-1:0] addr;
    logic [NODE_CODE_W-1:0] wdata;
    logic [NODE_CODE_W-1:0] write_code;
    logic [NODE_CODE_W-1:0] rdata;
    logic [NODE_DATA_W-1:0] read_data;
    logic [GRANULES-1:0] granule_corrected;
    logic [GRANULES-1:0] granule_uncorrectable;

    // slot schedule: a read wins, else one pending builder write
    if (level == 0) begin : g_root
      assign slot_write = tree_mem_slot[0] && !tree_mem_read[0] && build_mem_write[0].valid && init_done_q;
      assign write = slot_write || sweep_write;
      assign addr = tree_mem_read[0] ? BANK_ADDR_W'(tree_mem_addr[0]) :
                    !init_done_q ? sweep_q : BANK_ADDR_W'(build_mem_write[0].addr);
      assign wdata = init_done_q ? write_code : '0;
    end else begin : g_pool_bank
      assign slot_write = tree_mem_slot[level] && !tree_mem_read[level] && build_mem_write[level].valid;
      assign write = slot_write;
      assign addr = tree_mem_read[level] ? BANK_ADDR_W'(tree_mem_addr[level]) : BANK_ADDR_W'(build_mem_write[level].addr);
      assign wdata = write_code;
    end

    assign enable = tree_mem_read[level] || write;
    assign mem_build_write_done[level] = slot_write;

    // encode on write
    for (genvar g = 0; g < GRANULES; g++) begin : g_enc
      bf_secded_enc #(
        .DATA_W(GRANULE_DATA_W)
      ) u_enc (
        .data(build_mem_write[level].word[g*GRANULE_DATA_W+:GRANULE_DATA_W]),
        .code(write_code[g*GRANULE_CODE_W+:GRANULE_CODE_W])
      );
    end

    bf_ram_sp #(
      .WIDTH(NODE_CODE_W),
      .DEPTH(DEPTH)
    ) u_ram (
      .clk(clk),
      .enable(enable),
      .write(write),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
    );

    // decode every granule in s1
    for (genvar g = 0; g < GRANULES; g++) begin : g_dec
      bf_secded_dec #(
        .DATA_W(GRANULE_DATA_W)
      ) u_dec (
        .code(rdata[g*GRANULE_CODE_W+:GRANULE_CODE_W]),
        .data(read_data[g*GRANULE_DATA_W+:GRANULE_DATA_W]),
        .corrected(granule_corrected[g]),
        .uncorrectable(granule_uncorrectable[g])
      );
    end

    assign uncorrectable_s1[level] = read_s1[level] && |granule_uncorrectable;
    assign corrected_s1[level] = read_s1[level] && |granule_corrected && !(|granule_uncorrectable);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_s1[level] <= 1'b0;
        mem_tree_uncorrectable[level] <= 1'b0;
      end else begin
        read_s1[level] <= tree_mem_read[level];
        if (read_s1[level]) begin
          mem_tree_uncorrectable[level] <= |granule_uncorrectable;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (tree_mem_read[level]) begin
        addr_s1[level] <= tree_mem_addr[level];
      end
      if (read_s1[level]) begin
        mem_tree_word[level] <= node_t'(read_data);
      end
    end
  end

  // error reports
  // Each level keeps one pending corrected and one pending uncorrectable report, and the lowest
  // pending level is sent first. A second error at a level before its report leaves is not counted.
  logic [LEVELS-1:0] corrected_pending_q;
  logic [LEVELS-1:0] uncorrectable_pending_q;
  logic [LEVELS-1:0][PTR_W-1:0] corrected_addr_q;
  logic [LEVELS-1:0][PTR_W-1:0] uncorrectable_addr_q;
  logic [LEVELS-1:0] corrected_send;
  logic [LEVELS-1:0] uncorrectable_send;

  always_comb begin
    corrected_send = '0;
    uncorrectable_send = '0;
    for (int level = LEVELS - 1; level >= 0; level--) begin
      if (corrected_pending_q[level]) begin
        corrected_send = '0;
        corrected_send[level] = 1'b1;
      end
      if (uncorrectable_pending_q[level]) begin
        uncorrectable_send = '0;
        uncorrectable_send[level] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_pending_q <= '0;
      uncorrectable_pending_q <= '0;
      mem_csr_corrected <= '0;
      mem_csr_uncorrectable <= '0;
    end else begin
      corrected_pending_q <= (corrected_pending_q & ~corrected_send) | corrected_s1;
      uncorrectable_pending_q <= (uncorrectable_pending_q & ~uncorrectable_send) | uncorrectable_s1;
      mem_csr_corrected <= '0;
      mem_csr_uncorrectable <= '0;
      for (int level = 0; level < LEVELS; level++) begin
        if (corrected_send[level]) begin
          mem_csr_corrected <= '{valid: 1'b1, table_id: 4'(level), addr: 28'(corrected_addr_q[level])};
        end
        if (uncorrectable_send[level]) begin
          mem_csr_uncorrectable <= '{valid: 1'b1, table_id: 4'(level), addr: 28'(uncorrectable_addr_q[level])};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int level = 0; level < LEVELS; level++) begin
      if (corrected_s1[level]) begin
        corrected_addr_q[level] <= addr_s1[level];
      end
      if (uncorrectable_s1[level]) begin
        uncorrectable_addr_q[level] <= addr_s1[level];
      end
    end
  end

  // lookups and probes in flight per epoch
  logic [1:0][FLIGHT_W-1:0] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        if (key_mem_enter && key_mem_enter_epoch == epoch[0] && !(nh_mem_exit && nh_mem_exit_epoch == epoch[0])) begin
          flight_q[epoch] <= flight_q[epoch] + 1'b1;
        end else if (nh_mem_exit && nh_mem_exit_epoch == epoch[0] &&
                     !(key_mem_enter && key_mem_enter_epoch == epoch[0])) begin
          flight_q[epoch] <= flight_q[epoch] - 1'b1;
        end
      end
    end
  end

  // retirement
  retire_state_e retire_q;
  logic retire_commit_q;
  logic retire_epoch_q;
  logic drain;
  logic [LEVELS-1:0] drained;
  logic [LEVELS-1:0] log_overflow;

  assign drain = retire_q == RETIRE_DRAIN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= RETIRE_IDLE;
      retire_commit_q <= 1'b0;
      retire_epoch_q <= 1'b0;
      mem_build_retire_done <= 1'b0;
    end else begin
      mem_build_retire_done <= 1'b0;
      case (retire_q)
        RETIRE_IDLE: begin
          if (build_mem_retire) begin
            retire_q <= RETIRE_WAIT;
            retire_commit_q <= build_mem_retire_commit;
            retire_epoch_q <= build_mem_retire_epoch;
          end
        end
        RETIRE_WAIT: begin
          if (flight_q[retire_epoch_q] == '0) begin
            retire_q <= RETIRE_DRAIN;
          end
        end
        RETIRE_DRAIN: begin
          if (&drained) begin
            retire_q <= RETIRE_IDLE;
            mem_build_retire_done <= 1'b1;
          end
        end
        default: retire_q <= RETIRE_IDLE;
      endcase
    end
  end

  // free lists, levels 1 to 5
  // free_push and free_index feed only the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVELS-1:0] free_push;
  logic [LEVELS-1:0][PTR_W-1:0] free_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mem_build_alloc_valid[0] = 1'b0;
  assign mem_build_alloc_ok[0] = 1'b0;
  assign mem_build_alloc_index[0] = '0;
  assign mem_csr_free_count[0] = '0;
  assign drained[0] = 1'b1;
  assign log_overflow[0] = 1'b0;
  assign free_push[0] = 1'b0;
  assign free_index[0] = '0;

  for (genvar level = 1; level < LEVELS; level++) begin : g_pool
    bf_mem_pool #(
      .LEVEL(level),
      .LOG_LIMIT(LOG_LIMIT)
    ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(build_mem_alloc[level]),
      .alloc_valid(mem_build_alloc_valid[level]),
      .alloc_ok(mem_build_alloc_ok[level]),
      .alloc_index(mem_build_alloc_index[level]),
      .replace(build_mem_replace[level]),
      .replace_index(build_mem_replace_index[level]),
      .batch_begin(build_mem_batch_begin),
      .drain(drain),
      .drain_commit(retire_commit_q),
      .drained(drained[level]),
      .log_overflow(log_overflow[level]),
      .free_count(mem_csr_free_count[level]),
      .free_push(free_push[level]),
      .free_index(free_index[level])
    );
  end

  assign mem_build_log_overflow = |log_overflow;

endmodule
