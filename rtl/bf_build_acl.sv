module bf_build_acl
  import bf_pkg::*;
  import bf_acl_pkg::*;
#(
    parameter int BODY_W = 32 * (ACL_ADD_WORDS - 1)
) (
    input logic clk,
    input logic rst_n,

    // records from the parser
    input  logic         record_valid,
    // the parser has checked the word count, and the top bits of word 11 are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input  record_head_t record_head,
    input  logic         [BODY_W-1:0] record_body,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         record_done,
    output logic         record_malformed,
    input  logic         shadow_epoch,

    // batch-end range check, failures, and the replay
    input  logic check_start,
    output logic busy,
    output logic fail,
    output fail_reason_e fail_reason,
    input  logic replay_start,
    output logic replay_busy,

    // range comparators
    output range_write_t build_key_range_write,
    output logic [4:0] build_key_overlap_index,
    input  logic [ACL_RANGES-1:0] key_build_overlap_src,
    input  logic [ACL_RANGES-1:0] key_build_overlap_dst,

    // descriptors and default action
    output acl_reg_write_t build_acl_reg_write,
    input  acl_tuple_t [1:0][ACL_TUPLES-1:0] acl_build_tuples,

    // entries per tuple, valid in either epoch
    output logic [ACL_TUPLES-1:0][ACL_ENTRY_COUNT_W-1:0] build_csr_acl_entries,

    // bucket rows
    output acl_access_t [ACL_WAYS-1:0] build_acl_access,
    input  logic        [ACL_WAYS-1:0] acl_build_access_done,
    input  acl_return_t [ACL_WAYS-1:0] acl_build_return
);

  // record copy
  // The record is copied here before it is decoded, because the parser's head and body registers
  // also feed the sorter and the host installers across the unit. The parser holds the record
  // until it is done, so the copy is taken in every cycle.
  logic copy_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  record_head_t head_q;
  logic [BODY_W-1:0] body_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_q <= 1'b0;
    end else begin
      copy_valid_q <= record_valid && !record_done;
    end
  end

  always_ff @(posedge clk) begin
    head_q <= record_head;
    body_q <= record_body;
  end

  // record fields
  logic [ACL_TUPLE_W-1:0] tuple_index;
  acl_tuple_t descriptor;
  acl_action_t default_action;
  logic is_range;
  logic is_tuple;
  logic is_default;
  logic is_rule;
  logic tuple_bad;
  logic default_bad;
  logic rule_bad;
  acl_key_t rule_key;
  logic [ACL_PRIORITY_W-1:0] rule_priority;
  acl_action_t rule_action;

  assign tuple_index = head_q.body[ACL_TUPLE_W-1:0];
  assign is_range = head_q.kind == REC_RANGE_SET;
  assign is_tuple = head_q.kind == REC_TUPLE_SET;
  assign is_default = head_q.kind == REC_DEFAULT_SET;
  assign is_rule = head_q.kind == REC_ACL_ADD || head_q.kind == REC_ACL_DEL;

  always_comb begin
    descriptor = '0;
    descriptor.family = body_q[0];
    descriptor.vrf_exact = body_q[1];
    descriptor.protocol_exact = body_q[2];
    descriptor.src_port_mode = acl_port_mode_e'(body_q[5:4]);
    descriptor.dst_port_mode = acl_port_mode_e'(body_q[7:6]);
    descriptor.src_length = body_q[15:8];
    descriptor.dst_length = body_q[23:16];
    descriptor.src_ranges = body_q[63:32];
    descriptor.dst_ranges = body_q[95:64];

    default_action.action = acl_action_e'(head_q.body[5:4]);
    default_action.redirect_ecmp = head_q.body[6];
    default_action.redirect_index = body_q[NH_W-1:0];
    default_action.count = body_q[16+:ACL_COUNT_W];

    rule_key.src_port = body_q[15:0];
    rule_key.dst_port = body_q[31:16];
    rule_key.vrf = body_q[32+:VRF_W];
    rule_key.protocol = body_q[48+:PROTO_W];
    rule_key.src_addr = body_q[64+:ADDR_W];
    rule_key.dst_addr = body_q[192+:ADDR_W];
    rule_priority = head_q.body[7+:ACL_PRIORITY_W];
    rule_action.action = acl_action_e'(head_q.body[5:4]);
    rule_action.redirect_ecmp = head_q.body[6];
    rule_action.redirect_index = body_q[320+:NH_W];
    rule_action.count = body_q[336+:ACL_COUNT_W];
  end

  // rule ops, one at a time through the installer
  // A rule takes its tuple's descriptor in one cycle and is checked in the next, before it goes
  // to the installer, because the installer's accept enables several hundred key flops.
  logic rule_load_q;
  logic rule_check_q;
  logic rule_bad_q;
  acl_tuple_t rule_tuple_q;
  logic rule_issue_q;
  logic rule_wait_q;
  logic rule_load;
  logic op_ready;
  logic op_done;
  fail_reason_e op_reason;
  logic rows_replay_busy;
  logic [ACL_TUPLES-1:0][ACL_ENTRY_COUNT_W-1:0] entries;
  logic rule_start;

  assign rule_load = copy_valid_q && is_rule && !rule_load_q && !rule_check_q && !rule_issue_q && !rule_wait_q;
  assign rule_start = rule_check_q && !rule_bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_load_q <= 1'b0;
      rule_check_q <= 1'b0;
      rule_issue_q <= 1'b0;
      rule_wait_q <= 1'b0;
    end else begin
      rule_load_q <= rule_load;
      rule_check_q <= rule_load_q;
      rule_issue_q <= (rule_start || rule_issue_q) && !op_ready;
      if ((rule_start || rule_issue_q) && op_ready) begin
        rule_wait_q <= 1'b1;
      end else if (op_done) begin
        rule_wait_q <= 1'b0;
      end
    end
  end

  // a rule key is given as the tuple's shadow descriptor leaves it
  always_ff @(posedge clk) begin
    if (rule_load) begin
      rule_tuple_q <= acl_build_tuples[shadow_epoch][tuple_index];
    end
    if (rule_load_q) begin
      rule_bad_q <= rule_bad;
    end
  end

  bf_build_acl_rows u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .shadow_epoch(shadow_epoch),
      .op_valid(rule_start || rule_issue_q),
      .op_ready(op_ready),
      .op_delete(head_q.kind == REC_ACL_DEL),
      .op_tuple(tuple_index),
      .op_key(rule_key),
      .op_data({rule_priority, rule_action}),
      .op_done(op_done),
      .op_reason(op_reason),
      .replay_start(replay_start),
      .replay_busy(rows_replay_busy),
      .entries(entries),
      .build_acl_access(build_acl_access),
      .acl_build_access_done(acl_build_access_done),
      .acl_build_return(acl_build_return)
  );

  assign build_csr_acl_entries = entries;
  assign replay_busy = rows_replay_busy;

  // checks
  always_comb begin
    logic [7:0] longest;
    longest = descriptor.family ? 8'd128 : 8'd32;
    tuple_bad = descriptor.src_length > longest || descriptor.dst_length > longest ||
        descriptor.src_port_mode == acl_port_mode_e'(2'd3) ||
        descriptor.dst_port_mode == acl_port_mode_e'(2'd3) ||
        entries[tuple_index] != '0;
    if (descriptor.family && !IPV6_EN) begin
      tuple_bad = 1'b1;
    end
    default_bad = default_action.action == acl_action_e'(2'd3);

    rule_bad = masked_key(rule_key, rule_tuple_q, rule_key.src_port[ACL_LABEL_W-1:0],
                          rule_key.dst_port[ACL_LABEL_W-1:0]) != rule_key;
    if (head_q.kind == REC_ACL_ADD && rule_action.action == acl_action_e'(2'd3)) begin
      rule_bad = 1'b1;
    end
  end

  assign record_done = (copy_valid_q && !is_rule) || (rule_check_q && rule_bad_q) || (rule_wait_q && op_done);
  assign record_malformed = copy_valid_q && !rule_issue_q && !rule_wait_q &&
      ((is_tuple && tuple_bad) || (is_default && default_bad) || (rule_check_q && rule_bad_q));

  // shadow writes
  always_comb begin
    build_key_range_write = '0;
    build_key_range_write.valid = copy_valid_q && is_range;
    build_key_range_write.epoch = shadow_epoch;
    build_key_range_write.dst = head_q.body[5];
    build_key_range_write.index = head_q.body[4:0];
    build_key_range_write.low = body_q[15:0];
    build_key_range_write.high = body_q[31:16];
    if (replay_start) begin
      build_key_range_write.valid = 1'b0;
      build_key_range_write.copy = 1'b1;
    end

    build_acl_reg_write = '0;
    build_acl_reg_write.tuple_valid = copy_valid_q && is_tuple && !tuple_bad;
    build_acl_reg_write.default_valid = copy_valid_q && is_default && !default_bad;
    build_acl_reg_write.copy = replay_start;
    build_acl_reg_write.epoch = shadow_epoch;
    build_acl_reg_write.tuple = tuple_index;
    build_acl_reg_write.descriptor = descriptor;
    build_acl_reg_write.default_action = default_action;
  end

  // batch-end check: one range against the others of its port in each cycle, then every
  // tuple that enables it
  logic check_q;
  logic [4:0] index_q;
  logic row_valid_q;
  logic [4:0] row_index_q;
  logic [ACL_RANGES-1:0] src_row_q;
  logic [ACL_RANGES-1:0] dst_row_q;
  logic overlap_q;
  logic row_bad;
  logic done_q;

  always_comb begin
    row_bad = 1'b0;
    for (int t = 0; t < ACL_TUPLES; t++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      acl_tuple_t tuple;
      /* verilator lint_on UNUSEDSIGNAL */
      tuple = acl_build_tuples[shadow_epoch][t];
      if (tuple.src_ranges[row_index_q] && |(tuple.src_ranges & src_row_q)) begin
        row_bad = 1'b1;
      end
      if (tuple.dst_ranges[row_index_q] && |(tuple.dst_ranges & dst_row_q)) begin
        row_bad = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
      index_q <= '0;
      row_valid_q <= 1'b0;
      overlap_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      row_valid_q <= check_q;
      done_q <= row_valid_q && !check_q;
      if (check_start) begin
        check_q <= 1'b1;
        index_q <= '0;
        overlap_q <= 1'b0;
      end else if (check_q) begin
        index_q <= index_q + 5'd1;
        if (index_q == 5'(ACL_RANGES - 1)) begin
          check_q <= 1'b0;
        end
      end
      if (row_valid_q && row_bad) begin
        overlap_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_q) begin
      row_index_q <= index_q;
      src_row_q <= key_build_overlap_src;
      dst_row_q <= key_build_overlap_dst;
    end
  end

  assign build_key_overlap_index = index_q;

  // failures: overlapping ranges after the batch end, or a rule op the installer could not make
  assign busy = check_q || row_valid_q || done_q || rule_load_q || rule_check_q || rule_issue_q || rule_wait_q;
  assign fail = (done_q && overlap_q) || (rule_wait_q && op_done && op_reason != FAIL_NONE);
  assign fail_reason = (done_q && overlap_q) ? FAIL_MALFORMED : op_reason;

endmodule
