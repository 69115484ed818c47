module bf_top
  import bf_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic s_req_tvalid,
  output logic s_req_tready,
  input  logic [REQ_W-1:0] s_req_tdata,

  output logic m_res_tvalid,
  output logic [RES_W-1:0] m_res_tdata,

  output logic m_fab_tvalid,
  input  logic m_fab_tready,
  output logic [FRAME_W-1:0] m_fab_tdata,
  output logic m_fab_tlast,

  input  logic s_fab_tvalid,
  output logic s_fab_tready,
  input  logic [FRAME_W-1:0] s_fab_tdata,
  input  logic s_fab_tlast,

  input  logic [TIME_W-1:0] chassis_time,

  input  logic s_axil_awvalid,
  output logic s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  input  logic [2:0] s_axil_awprot,
  input  logic s_axil_wvalid,
  output logic s_axil_wready,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
  output logic s_axil_bvalid,
  input  logic s_axil_bready,
  output logic [1:0] s_axil_bresp,
  input  logic s_axil_arvalid,
  output logic s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  input  logic [2:0] s_axil_arprot,
  output logic s_axil_rvalid,
  input  logic s_axil_rready,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [1:0] s_axil_rresp,

  output logic irq
);

  logic reset_n;

  // key stage
  logic mem_key_init_done;
  logic host_init_done;
  logic init_done;
  logic tpc_key_epoch;
  probe_t build_key_probe;
  logic key_build_probe_taken;
  range_write_t build_key_range_write;
  token_t key_tree_token_c1;
  request_t key_req_c1;
  logic [31:0] key_acl_src_match_c2;
  logic [31:0] key_acl_dst_match_c2;
  logic key_mem_enter;
  logic key_mem_enter_epoch;

  // acl stage
  logic [4:0] build_key_overlap_index;
  logic [ACL_RANGES-1:0] key_build_overlap_src;
  logic [ACL_RANGES-1:0] key_build_overlap_dst;
  acl_reg_write_t build_acl_reg_write;
  acl_tuple_t [1:0][ACL_TUPLES-1:0] acl_build_tuples;
  logic acl_init_done;
  mem_error_t acl_csr_corrected;
  logic [ACL_EVENTS_W-1:0] acl_csr_corrected_count;
  mem_error_t acl_csr_uncorrectable;
  logic [ACL_EVENTS_W-1:0] acl_csr_uncorrectable_count;
  logic acl_passes_begin;
  logic [ACL_TUPLES-1:0][ACL_ENTRY_COUNT_W-1:0] build_csr_acl_entries;
  acl_access_t [ACL_WAYS-1:0] build_acl_access;
  logic [ACL_WAYS-1:0] acl_build_access_done;
  acl_return_t [ACL_WAYS-1:0] acl_build_return;

  // tree and node banks
  logic [LEVELS-1:0] tree_mem_read;
  logic [LEVELS-1:0][PTR_W-1:0] tree_mem_addr;
  logic [LEVELS-1:0] tree_mem_slot;
  logic [LEVELS-1:0] tree_mem_flagged;
  logic [LEVELS-1:0][bf_mem_array_pkg::BANK_COPIES-1:0] tree_mem_bank_read;
  logic [LEVELS-1:0][bf_mem_array_pkg::BANK_COPIES-1:0] tree_mem_bank_slot;
  logic [LEVELS-1:0][bf_mem_array_pkg::BANK_COPIES-1:0][PTR_W-1:0] tree_mem_bank_addr;
  node_t [LEVELS-1:0] mem_tree_word;
  logic [LEVELS-1:0] mem_tree_uncorrectable;
  tree_result_t tree_nh_result_c25;
  probe_return_t [LEVELS-1:0] tree_build_probe_return;

  node_write_t [LEVELS-1:0] build_mem_write;
  logic [LEVELS-1:0] mem_build_write_done;
  logic [LEVELS-1:0] engine_mem_alloc;
  logic [LEVELS-1:0] mem_engine_alloc_valid;
  logic [LEVELS-1:0] mem_engine_alloc_ok;
  logic [LEVELS-1:0][PTR_W-1:0] mem_engine_alloc_index;
  logic [LEVELS-1:0] mem_engine_retired_alloc;
  logic [LEVELS-1:0][PTR_W-1:0] mem_engine_retired_alloc_index;
  logic [LEVELS-1:0] engine_mem_replace;
  logic [LEVELS-1:0][PTR_W-1:0] engine_mem_replace_index;
  logic build_mem_batch_begin;
  logic build_mem_retire;
  logic build_mem_retire_commit;
  logic build_mem_retire_epoch;
  logic mem_build_retire_done;
  logic mem_build_log_overflow;
  logic nh_mem_exit;
  logic nh_mem_exit_epoch;
  logic [LEVELS-1:0][PTR_W:0] mem_csr_free_count;
  mem_error_t mem_csr_corrected;
  mem_error_t mem_csr_uncorrectable;
  logic [MEM_EVENTS_W-1:0] mem_csr_corrected_count;
  logic [MEM_EVENTS_W-1:0] mem_csr_uncorrectable_count;
  logic csr_mem_scrub_enable;
  logic [31:0] mem_passes_count;
  logic [31:0] passes_csr_count;

  // host tables, left out with IPv6
  /* verilator lint_off UNUSEDSIGNAL */
  host_a_access_t build_host_a_access;
  host_b_access_t build_host_b_access;
  /* verilator lint_on UNUSEDSIGNAL */
  host_a_return_t host_build_a_return;
  host_b_return_t host_build_b_return;
  mem_error_t host_csr_corrected;
  logic [HOST_EVENTS_W-1:0] host_csr_corrected_count;
  mem_error_t host_csr_uncorrectable;
  logic [HOST_EVENTS_W-1:0] host_csr_uncorrectable_count;
  logic [1:0] host_passes_begin;
  logic [15:0] build_csr_host_count_a;
  logic [15:0] build_csr_host_count_b;

  // next-hop stage
  host_result_t host_nh_result_c25;
  acl_result_t acl_nh_result_c25;
  nh_access_t build_nh_access;
  logic nh_build_access_done;
  nh_return_t nh_build_return;
  mem_error_t nh_csr_corrected;
  logic [NH_EVENTS_W-1:0] nh_csr_corrected_count;
  mem_error_t nh_csr_uncorrectable;

  // builder and engine
  logic csr_build_word_valid;
  logic [31:0] csr_build_word;
  logic build_csr_word_pop;
  logic tpc_build_epoch;
  logic build_tpc_prepared;
  logic build_tpc_failed;
  logic [BATCH_W-1:0] build_tpc_batch;
  logic tpc_build_decide;
  logic tpc_build_commit;
  logic build_tpc_idle;
  batch_state_e build_tpc_state;
  fail_reason_e build_tpc_reason;
  batch_state_e build_csr_batch_state;
  fail_reason_e build_csr_fail_reason;
  logic [BATCH_W-1:0] build_csr_batch;
  logic [31:0] build_csr_records;
  logic [31:0] build_csr_cycles;
  logic build_csr_prepared_event;
  logic build_csr_failed_event;
  logic build_engine_op_valid;
  route_op_t build_engine_op;
  logic build_engine_op_high;
  logic engine_build_op_ready;
  logic engine_build_op_done;
  fail_reason_e engine_build_op_fail;
  logic build_engine_batch_begin;
  logic build_engine_shadow_epoch;
  logic engine_build_idle;
  probe_t engine_build_probe;
  logic build_engine_probe_taken;
  node_write_t [LEVELS-1:0] engine_build_write;
  logic [LEVELS-1:0] build_engine_write_done;
  logic engine_build_root_touched;
  logic [VRF_W-1:0] engine_build_root_touched_vrf;
  logic engine_build_root_touched_family;

  // registers, frames and commit
  logic frame_csr_crc_error;
  logic tpc_csr_retransmit;
  logic [IRQ_W-1:0] unit_csr_irq_event;
  logic [IRQ_W-1:0] tpc_csr_irq_event;
  logic [CARD_W-1:0] csr_tpc_card;
  logic [BATCH_W-1:0] csr_tpc_coord_batch;
  logic [CARDS-1:0] csr_tpc_coord_mask;
  logic [31:0] csr_tpc_coord_timeout;
  logic [TIME_W-1:0] csr_tpc_coord_lead;
  logic csr_tpc_coord_start;
  logic [31:0] csr_tpc_link_timeout;
  logic [31:0] csr_tpc_coord_ack_wait;
  logic [CARDS-1:0] tpc_csr_coord_unacked;
  logic [CARDS-1:0] tpc_csr_coord_silent;
  logic [31:0] tpc_csr_coord_status;
  logic [31:0] tpc_csr_coord_votes;
  logic [31:0] tpc_csr_part_status;
  logic [TIME_W-1:0] tpc_csr_part_time;
  logic tpc_csr_epoch;
  logic tpc_frame_tx_valid;
  frame_t tpc_frame_tx;
  logic frame_tpc_tx_ready;
  logic tpc_frame_rx_ready;
  logic frame_tpc_rx_valid;
  frame_t frame_tpc_rx;

  // reset
  bf_rst_sync u_rst_sync (
    .clk(clk),
    .rst_n_async(rst_n),
    .rst_n_sync(reset_n)
  );

  // request port and key build
  bf_key u_key (
    .clk(clk),
    .rst_n(reset_n),
    .mem_key_init_done(init_done),
    .tpc_key_epoch(tpc_key_epoch),
    .s_req_tvalid(s_req_tvalid),
    .s_req_tready(s_req_tready),
    .s_req_tdata(s_req_tdata),
    .build_key_probe(build_key_probe),
    .key_build_probe_taken(key_build_probe_taken),
    .build_key_range_write(build_key_range_write),
    .build_key_overlap_index(build_key_overlap_index),
    .key_build_overlap_src(key_build_overlap_src),
    .key_build_overlap_dst(key_build_overlap_dst),
    .key_tree_token_c1(key_tree_token_c1),
    .key_req_c1(key_req_c1),
    .key_acl_src_match_c2(key_acl_src_match_c2),
    .key_acl_dst_match_c2(key_acl_dst_match_c2),
    .key_mem_enter(key_mem_enter),
    .key_mem_enter_epoch(key_mem_enter_epoch)
  );

  // range tree
  bf_tree u_tree (
    .clk(clk),
    .rst_n(reset_n),
    .key_tree_token_c1(key_tree_token_c1),
    .tree_mem_read(tree_mem_read),
    .tree_mem_addr(tree_mem_addr),
    .tree_mem_slot(tree_mem_slot),
    .tree_mem_flagged(tree_mem_flagged),
    .tree_mem_bank_read(tree_mem_bank_read),
    .tree_mem_bank_slot(tree_mem_bank_slot),
    .tree_mem_bank_addr(tree_mem_bank_addr),
    .mem_tree_word(mem_tree_word),
    .mem_tree_uncorrectable(mem_tree_uncorrectable),
    .tree_nh_result_c25(tree_nh_result_c25),
    .tree_build_probe_return(tree_build_probe_return)
  );

  // node banks and pool
  bf_mem u_mem (
    .clk(clk),
    .rst_n(reset_n),
    .mem_key_init_done(mem_key_init_done),
    .tree_mem_read(tree_mem_read),
    .tree_mem_addr(tree_mem_addr),
    .tree_mem_slot(tree_mem_slot),
    .tree_mem_flagged(tree_mem_flagged),
    .tree_mem_bank_read(tree_mem_bank_read),
    .tree_mem_bank_slot(tree_mem_bank_slot),
    .tree_mem_bank_addr(tree_mem_bank_addr),
    .mem_tree_word(mem_tree_word),
    .mem_tree_uncorrectable(mem_tree_uncorrectable),
    .build_mem_write(build_mem_write),
    .mem_build_write_done(mem_build_write_done),
    .build_mem_alloc(engine_mem_alloc),
    .mem_build_alloc_valid(mem_engine_alloc_valid),
    .mem_build_alloc_ok(mem_engine_alloc_ok),
    .mem_build_alloc_index(mem_engine_alloc_index),
    .mem_build_retired_alloc(mem_engine_retired_alloc),
    .mem_build_retired_alloc_index(mem_engine_retired_alloc_index),
    .build_mem_replace(engine_mem_replace),
    .build_mem_replace_index(engine_mem_replace_index),
    .build_mem_batch_begin(build_mem_batch_begin),
    .build_mem_retire(build_mem_retire),
    .build_mem_retire_commit(build_mem_retire_commit),
    .build_mem_retire_epoch(build_mem_retire_epoch),
    .mem_build_retire_done(mem_build_retire_done),
    .mem_build_log_overflow(mem_build_log_overflow),
    .key_mem_enter(key_mem_enter),
    .key_mem_enter_epoch(key_mem_enter_epoch),
    .nh_mem_exit(nh_mem_exit),
    .nh_mem_exit_epoch(nh_mem_exit_epoch),
    .csr_mem_scrub_enable(csr_mem_scrub_enable),
    .mem_csr_scrub_passes(mem_passes_count),
    .mem_csr_free_count(mem_csr_free_count),
    .mem_csr_corrected(mem_csr_corrected),
    .mem_csr_corrected_count(mem_csr_corrected_count),
    .mem_csr_uncorrectable(mem_csr_uncorrectable),
    .mem_csr_uncorrectable_count(mem_csr_uncorrectable_count)
  );

  // exact-match host tables, read beside the tree
  if (HOST_EN) begin : g_host
    bf_host u_host (
      .clk(clk),
      .rst_n(reset_n),
      .host_init_done(host_init_done),
      .key_host_token_c1(key_tree_token_c1),
      .key_host_req_c1(key_req_c1),
      .host_nh_result_c25(host_nh_result_c25),
      .build_host_a_access(build_host_a_access),
      .host_build_a_return(host_build_a_return),
      .build_host_b_access(build_host_b_access),
      .host_build_b_return(host_build_b_return),
      .csr_host_scrub_enable(csr_mem_scrub_enable),
      .host_passes_begin(host_passes_begin),
      .host_csr_corrected(host_csr_corrected),
      .host_csr_corrected_count(host_csr_corrected_count),
      .host_csr_uncorrectable(host_csr_uncorrectable),
      .host_csr_uncorrectable_count(host_csr_uncorrectable_count)
    );
  end else begin : g_no_host
    assign host_init_done = 1'b1;
    assign host_nh_result_c25 = '0;
    assign host_build_a_return = '0;
    assign host_build_b_return = '0;
    assign host_passes_begin = 2'b11;
    assign host_csr_corrected = '0;
    assign host_csr_corrected_count = '0;
    assign host_csr_uncorrectable = '0;
    assign host_csr_uncorrectable_count = '0;
  end

  // acl stage, or permit with count 0 in the build without it
  if (ACL_EN) begin : g_acl
    bf_acl u_acl (
      .clk(clk),
      .rst_n(reset_n),
      .key_tree_token_c1(key_tree_token_c1),
      .key_req_c1(key_req_c1),
      .key_acl_src_match_c2(key_acl_src_match_c2),
      .key_acl_dst_match_c2(key_acl_dst_match_c2),
      .build_acl_reg_write(build_acl_reg_write),
      .acl_build_tuples(acl_build_tuples),
      .build_acl_access(build_acl_access),
      .acl_build_access_done(acl_build_access_done),
      .acl_build_return(acl_build_return),
      .acl_nh_result_c25(acl_nh_result_c25),
      .acl_init_done(acl_init_done),
      .csr_acl_scrub_enable(csr_mem_scrub_enable),
      .acl_passes_begin(acl_passes_begin),
      .acl_csr_corrected(acl_csr_corrected),
      .acl_csr_corrected_count(acl_csr_corrected_count),
      .acl_csr_uncorrectable(acl_csr_uncorrectable),
      .acl_csr_uncorrectable_count(acl_csr_uncorrectable_count)
    );
  end else begin : g_no_acl
    assign acl_build_access_done = '0;
    assign acl_build_return = '0;
    assign acl_build_tuples = '0;
    assign acl_nh_result_c25 = '0;
    assign acl_init_done = 1'b1;
    assign acl_passes_begin = 1'b1;
    assign acl_csr_corrected = '0;
    assign acl_csr_corrected_count = '0;
    assign acl_csr_uncorrectable = '0;
    assign acl_csr_uncorrectable_count = '0;
  end

  // scrub passes over the node banks and the bucket rows together
  bf_scrub_passes #(
    .ROW_SCRUBBERS(3)
  ) u_scrub_passes (
    .clk(clk),
    .rst_n(reset_n),
    .mem_passes_count(mem_passes_count),
    .rows_passes_begin({acl_passes_begin, host_passes_begin}),
    .passes_csr_count(passes_csr_count)
  );

  // merge, member choice and next hop
  bf_nh u_nh (
    .clk(clk),
    .rst_n(reset_n),
    .tree_nh_result_c25(tree_nh_result_c25),
    .host_nh_result_c25(host_nh_result_c25),
    .acl_nh_result_c25(acl_nh_result_c25),
    .build_nh_access(build_nh_access),
    .nh_build_access_done(nh_build_access_done),
    .nh_build_return(nh_build_return),
    .m_res_tvalid(m_res_tvalid),
    .m_res_tdata(m_res_tdata),
    .nh_mem_exit(nh_mem_exit),
    .nh_mem_exit_epoch(nh_mem_exit_epoch),
    .nh_csr_corrected(nh_csr_corrected),
    .nh_csr_corrected_count(nh_csr_corrected_count),
    .nh_csr_uncorrectable(nh_csr_uncorrectable)
  );

  // record parser, batches and replay
  bf_build u_build (
    .clk(clk),
    .rst_n(reset_n),
    .csr_build_word_valid(csr_build_word_valid),
    .csr_build_word(csr_build_word),
    .build_csr_word_pop(build_csr_word_pop),
    .build_key_probe(build_key_probe),
    .key_build_probe_taken(key_build_probe_taken),
    .tree_build_probe_return(tree_build_probe_return),
    .build_mem_write(build_mem_write),
    .mem_build_write_done(mem_build_write_done),
    .build_mem_batch_begin(build_mem_batch_begin),
    .build_mem_retire(build_mem_retire),
    .build_mem_retire_commit(build_mem_retire_commit),
    .build_mem_retire_epoch(build_mem_retire_epoch),
    .mem_build_retire_done(mem_build_retire_done),
    .mem_build_log_overflow(mem_build_log_overflow),
    .build_nh_access(build_nh_access),
    .nh_build_access_done(nh_build_access_done),
    .nh_build_return(nh_build_return),
    .build_key_range_write(build_key_range_write),
    .build_key_overlap_index(build_key_overlap_index),
    .key_build_overlap_src(key_build_overlap_src),
    .key_build_overlap_dst(key_build_overlap_dst),
    .build_acl_reg_write(build_acl_reg_write),
    .acl_build_tuples(acl_build_tuples),
    .build_csr_acl_entries(build_csr_acl_entries),
    .build_acl_access(build_acl_access),
    .acl_build_access_done(acl_build_access_done),
    .acl_build_return(acl_build_return),
    .build_host_a_access(build_host_a_access),
    .host_build_a_return(host_build_a_return),
    .build_host_b_access(build_host_b_access),
    .host_build_b_return(host_build_b_return),
    .build_csr_host_count_a(build_csr_host_count_a),
    .build_csr_host_count_b(build_csr_host_count_b),
    .tpc_build_epoch(tpc_build_epoch),
    .build_tpc_prepared(build_tpc_prepared),
    .build_tpc_failed(build_tpc_failed),
    .build_tpc_batch(build_tpc_batch),
    .tpc_build_decide(tpc_build_decide),
    .tpc_build_commit(tpc_build_commit),
    .build_tpc_idle(build_tpc_idle),
    .build_tpc_state(build_tpc_state),
    .build_tpc_reason(build_tpc_reason),
    .build_csr_batch_state(build_csr_batch_state),
    .build_csr_fail_reason(build_csr_fail_reason),
    .build_csr_batch(build_csr_batch),
    .build_csr_records(build_csr_records),
    .build_csr_cycles(build_csr_cycles),
    .build_csr_prepared_event(build_csr_prepared_event),
    .build_csr_failed_event(build_csr_failed_event),
    .build_engine_op_valid(build_engine_op_valid),
    .build_engine_op(build_engine_op),
    .build_engine_op_high(build_engine_op_high),
    .engine_build_op_ready(engine_build_op_ready),
    .engine_build_op_done(engine_build_op_done),
    .engine_build_op_fail(engine_build_op_fail),
    .build_engine_batch_begin(build_engine_batch_begin),
    .build_engine_shadow_epoch(build_engine_shadow_epoch),
    .engine_build_idle(engine_build_idle),
    .engine_build_probe(engine_build_probe),
    .build_engine_probe_taken(build_engine_probe_taken),
    .engine_build_write(engine_build_write),
    .build_engine_write_done(build_engine_write_done),
    .engine_build_root_touched(engine_build_root_touched),
    .engine_build_root_touched_vrf(engine_build_root_touched_vrf),
    .engine_build_root_touched_family(engine_build_root_touched_family)
  );

  // route engine
  bf_build_tree u_engine (
    .clk(clk),
    .rst_n(reset_n),
    .op_valid(build_engine_op_valid),
    .op(build_engine_op),
    .op_high(build_engine_op_high),
    .op_ready(engine_build_op_ready),
    .op_done(engine_build_op_done),
    .op_fail(engine_build_op_fail),
    .shadow_epoch(build_engine_shadow_epoch),
    .batch_begin(build_engine_batch_begin),
    .engine_idle(engine_build_idle),
    .probe(engine_build_probe),
    .probe_taken(build_engine_probe_taken),
    .probe_return(tree_build_probe_return),
    .write(engine_build_write),
    .write_done(build_engine_write_done),
    .alloc(engine_mem_alloc),
    .alloc_valid(mem_engine_alloc_valid),
    .alloc_ok(mem_engine_alloc_ok),
    .alloc_index(mem_engine_alloc_index),
    .retired_alloc(mem_engine_retired_alloc),
    .retired_alloc_index(mem_engine_retired_alloc_index),
    .replace(engine_mem_replace),
    .replace_index(engine_mem_replace_index),
    .root_touched(engine_build_root_touched),
    .root_touched_vrf(engine_build_root_touched_vrf),
    .root_touched_family(engine_build_root_touched_family)
  );

  // commit participant and coordinator
  bf_tpc u_tpc (
    .clk(clk),
    .rst_n(reset_n),
    .chassis_time(chassis_time),
    .csr_tpc_card(csr_tpc_card),
    .csr_tpc_coord_batch(csr_tpc_coord_batch),
    .csr_tpc_coord_mask(csr_tpc_coord_mask),
    .csr_tpc_coord_timeout(csr_tpc_coord_timeout),
    .csr_tpc_coord_ack_wait(csr_tpc_coord_ack_wait),
    .csr_tpc_coord_lead(csr_tpc_coord_lead),
    .csr_tpc_coord_start(csr_tpc_coord_start),
    .csr_tpc_link_timeout(csr_tpc_link_timeout),
    .tpc_csr_coord_status(tpc_csr_coord_status),
    .tpc_csr_coord_votes(tpc_csr_coord_votes),
    .tpc_csr_coord_unacked(tpc_csr_coord_unacked),
    .tpc_csr_coord_silent(tpc_csr_coord_silent),
    .tpc_csr_part_status(tpc_csr_part_status),
    .tpc_csr_part_time(tpc_csr_part_time),
    .tpc_key_epoch(tpc_key_epoch),
    .tpc_csr_epoch(tpc_csr_epoch),
    .tpc_build_epoch(tpc_build_epoch),
    .build_tpc_prepared(build_tpc_prepared),
    .build_tpc_failed(build_tpc_failed),
    .build_tpc_batch(build_tpc_batch),
    .build_tpc_idle(build_tpc_idle),
    .build_tpc_state(build_tpc_state),
    .build_tpc_reason(build_tpc_reason),
    .tpc_build_decide(tpc_build_decide),
    .tpc_build_commit(tpc_build_commit),
    .tpc_frame_tx_valid(tpc_frame_tx_valid),
    .tpc_frame_tx(tpc_frame_tx),
    .frame_tpc_tx_ready(frame_tpc_tx_ready),
    .tpc_frame_rx_ready(tpc_frame_rx_ready),
    .frame_tpc_rx_valid(frame_tpc_rx_valid),
    .frame_tpc_rx(frame_tpc_rx),
    .tpc_csr_retransmit(tpc_csr_retransmit),
    .tpc_csr_irq_event(tpc_csr_irq_event)
  );

  // initialization and interrupt events of the units
  bf_top_glue u_glue (
    .mem_init_done(mem_key_init_done),
    .host_init_done(host_init_done),
    .acl_init_done(acl_init_done),
    .init_done(init_done),
    .tpc_csr_irq_event(tpc_csr_irq_event),
    .build_csr_prepared_event(build_csr_prepared_event),
    .build_csr_failed_event(build_csr_failed_event),
    .mem_uncorrectable(mem_csr_uncorrectable.valid),
    .nh_uncorrectable(nh_csr_uncorrectable.valid),
    .acl_uncorrectable(acl_csr_uncorrectable.valid),
    .host_uncorrectable(host_csr_uncorrectable.valid),
    .unit_csr_irq_event(unit_csr_irq_event)
  );

  // registers and change queue
  bf_csr u_csr (
    .clk(clk),
    .rst_n(reset_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awprot(s_axil_awprot),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arprot(s_axil_arprot),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .irq(irq),
    .csr_build_word_valid(csr_build_word_valid),
    .csr_build_word(csr_build_word),
    .build_csr_word_pop(build_csr_word_pop),
    .mem_key_init_done(init_done),
    .tpc_csr_epoch(tpc_csr_epoch),
    .build_csr_batch_state(build_csr_batch_state),
    .build_csr_fail_reason(build_csr_fail_reason),
    .build_csr_batch(build_csr_batch),
    .build_csr_records(build_csr_records),
    .build_csr_cycles(build_csr_cycles),
    .mem_csr_free_count(mem_csr_free_count),
    .mem_csr_corrected(mem_csr_corrected),
    .mem_csr_corrected_count(mem_csr_corrected_count),
    .mem_csr_uncorrectable(mem_csr_uncorrectable),
    .mem_csr_uncorrectable_count(mem_csr_uncorrectable_count),
    .nh_csr_corrected(nh_csr_corrected),
    .nh_csr_corrected_count(nh_csr_corrected_count),
    .nh_csr_uncorrectable(nh_csr_uncorrectable),
    .acl_csr_corrected(acl_csr_corrected),
    .acl_csr_corrected_count(acl_csr_corrected_count),
    .acl_csr_uncorrectable(acl_csr_uncorrectable),
    .acl_csr_uncorrectable_count(acl_csr_uncorrectable_count),
    .build_csr_acl_entries(build_csr_acl_entries),
    .host_csr_corrected(host_csr_corrected),
    .host_csr_corrected_count(host_csr_corrected_count),
    .host_csr_uncorrectable(host_csr_uncorrectable),
    .host_csr_uncorrectable_count(host_csr_uncorrectable_count),
    .build_csr_host_count_a(build_csr_host_count_a),
    .build_csr_host_count_b(build_csr_host_count_b),
    .frame_csr_crc_error(frame_csr_crc_error),
    .tpc_csr_retransmit(tpc_csr_retransmit),
    .mem_csr_scrub_passes(passes_csr_count),
    .csr_mem_scrub_enable(csr_mem_scrub_enable),
    .unit_csr_irq_event(unit_csr_irq_event),
    .csr_tpc_card(csr_tpc_card),
    .csr_tpc_coord_batch(csr_tpc_coord_batch),
    .csr_tpc_coord_mask(csr_tpc_coord_mask),
    .csr_tpc_coord_timeout(csr_tpc_coord_timeout),
    .csr_tpc_coord_lead(csr_tpc_coord_lead),
    .csr_tpc_coord_start(csr_tpc_coord_start),
    .csr_tpc_link_timeout(csr_tpc_link_timeout),
    .csr_tpc_coord_ack_wait(csr_tpc_coord_ack_wait),
    .tpc_csr_coord_status(tpc_csr_coord_status),
    .tpc_csr_coord_votes(tpc_csr_coord_votes),
    .tpc_csr_coord_unacked(tpc_csr_coord_unacked),
    .tpc_csr_coord_silent(tpc_csr_coord_silent),
    .tpc_csr_part_status(tpc_csr_part_status),
    .tpc_csr_part_time(tpc_csr_part_time)
  );

  // control frames
  bf_csr_frame u_frame (
    .clk(clk),
    .rst_n(reset_n),
    .tpc_frame_tx_valid(tpc_frame_tx_valid),
    .tpc_frame_tx(tpc_frame_tx),
    .frame_tpc_tx_ready(frame_tpc_tx_ready),
    .m_fab_tvalid(m_fab_tvalid),
    .m_fab_tready(m_fab_tready),
    .m_fab_tdata(m_fab_tdata),
    .m_fab_tlast(m_fab_tlast),
    .tpc_frame_rx_ready(tpc_frame_rx_ready),
    .s_fab_tvalid(s_fab_tvalid),
    .s_fab_tready(s_fab_tready),
    .s_fab_tdata(s_fab_tdata),
    .s_fab_tlast(s_fab_tlast),
    .frame_tpc_rx_valid(frame_tpc_rx_valid),
    .frame_tpc_rx(frame_tpc_rx),
    .frame_csr_crc_error(frame_csr_crc_error)
  );

endmodule
