module bf_build_parse import bf_pkg::*; (
  input  logic clk,
  input  logic rst_n,

  // change queue
  input  logic word_valid,
  input  logic [31:0] word,
  output logic word_pop,

  // control
  input  logic take,
  input  logic discard,
  input  logic shadow_epoch,
  input  logic records_clear,

  // route ops
  output logic op_valid,
  output route_op_t op,
  input  logic op_ready,

  // host routes
  output logic host_valid,
  output host_op_t host_op,
  input  logic host_ready,

  // next-hop and group writes
  output nh_access_t access,
  input  logic access_done,
  output logic touch_valid,
  output logic [1:0] touch_kind,
  output logic [15:0] touch_index,
  input  logic touch_ready,

  // acl records
  output logic acl_valid,
  output record_head_t acl_head,
  output logic [32*(ACL_ADD_WORDS-1)-1:0] acl_body,
  input  logic acl_done,
  input  logic acl_malformed,

  // events
  output logic head_taken,
  output logic malformed,
  output logic batch_end,
  output logic count_match,
  output logic batch_closed,
  output logic [BATCH_W-1:0] batch_number,
  output logic [31:0] records,
  output logic busy
);

  localparam int BODY_W = 32 * (GROUP_SET_WORDS - 1);
  localparam logic [1:0] TOUCH_NH = 2'd1;
  localparam logic [1:0] TOUCH_GROUP = 2'd2;

  typedef enum logic [3:0] {
    P_HEAD,
    P_BODY,
    P_CHECK,
    P_ADD_LOW,
    P_ADD_HIGH,
    P_ISSUE,
    P_ACCESS,
    P_LOG,
    P_ACL,
    P_HOST
  } parse_state_e;

  parse_state_e state_q;
  parse_state_e state_d;

  /* verilator lint_off UNUSEDSIGNAL */
  record_head_t head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [5:0] remain_q;
  logic [4:0] slot_q;
  logic drop_q;
  logic [BODY_W-1:0] body_q;
  logic [127:0] host_mask_q;
  logic [KEY_W-1:0] step_q;
  logic [KEY_W-1:0] high_q;
  logic carry_q;
  logic [31:0] records_q;

  record_head_t head_in;
  logic [5:0] words_expected;
  logic kind_ok;
  logic head_ok;
  logic [5:0] head_remain;
  logic normal_head;
  logic discard_head;
  logic body_last;

  /* verilator lint_off UNUSEDSIGNAL */
  route_head_t route_head;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  route_word_t route_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [127:0] address;
  logic [KEY_W-1:0] low_key;
  logic route_bad;
  logic [6:0] group_size;
  logic group_bad;
  logic is_route;
  logic is_acl;
  logic is_host;

  // head decode
  assign head_in = record_head_t'(word);

  always_comb begin
    kind_ok = 1'b1;
    words_expected = 6'd0;
    case (head_in.kind)
      REC_ROUTE_ADD, REC_ROUTE_DEL: words_expected = 6'(ROUTE_WORDS);
      REC_NH_SET: words_expected = 6'(NH_SET_WORDS);
      REC_GROUP_SET: words_expected = 6'(GROUP_SET_WORDS);
      REC_BATCH_END: words_expected = 6'(BATCH_END_WORDS);
      REC_ACL_ADD: words_expected = 6'(ACL_ADD_WORDS);
      REC_ACL_DEL: words_expected = 6'(ACL_DEL_WORDS);
      REC_RANGE_SET: words_expected = 6'(RANGE_SET_WORDS);
      REC_TUPLE_SET: words_expected = 6'(TUPLE_SET_WORDS);
      REC_DEFAULT_SET: words_expected = 6'(DEFAULT_SET_WORDS);
      default: kind_ok = 1'b0;
    endcase
    if (!ACL_EN && head_in.kind inside {REC_ACL_ADD, REC_ACL_DEL, REC_RANGE_SET, REC_TUPLE_SET, REC_DEFAULT_SET}) begin
      kind_ok = 1'b0;
    end
  end

  // a rejected record is skipped by its own word count
  assign head_ok = kind_ok && head_in.words == words_expected;
  assign head_remain = (head_in.words == 6'd0) ? 6'd0 : head_in.words - 6'd1;
  assign normal_head = state_q == P_HEAD && word_valid && take && !discard;
  assign discard_head = state_q == P_HEAD && word_valid && discard;
  assign body_last = state_q == P_BODY && word_valid && remain_q == 6'd1;

  // record fields
  assign route_head = route_head_t'(head_q.body);
  assign address = body_q[127:0];
  assign route_word = route_word_t'(body_q[159:128]);
  assign group_size = head_q.body[18:12];
  assign group_bad = group_size == 7'd0 || group_size > 7'(MEMBERS);
  assign is_route = head_q.kind == REC_ROUTE_ADD || head_q.kind == REC_ROUTE_DEL;
  assign is_acl = head_q.kind inside {REC_ACL_ADD, REC_ACL_DEL, REC_RANGE_SET, REC_TUPLE_SET, REC_DEFAULT_SET};
  assign is_host = HOST_EN && (route_head.family ? route_head.length > 8'd64 : route_head.length == 8'd32);

  always_comb begin
    if (route_head.family) begin
      low_key = {1'b0, address[127:64]};
    end else begin
      low_key = KEY_W'({1'b0, address[31:0]});
    end
  end

  always_comb begin
    route_bad = |(address & host_mask_q);
    if (route_head.family) begin
      if (!IPV6_EN) begin
        route_bad = 1'b1;
      end
      if (route_head.length > (HOST_EN ? 8'd128 : 8'd64)) begin
        route_bad = 1'b1;
      end
    end else if (route_head.length > 8'd32) begin
      route_bad = 1'b1;
    end
    if (head_q.kind == REC_ROUTE_ADD && !route_word.valid) begin
      route_bad = 1'b1;
    end
  end

  // state
  always_comb begin
    state_d = state_q;
    case (state_q)
      P_HEAD: begin
        if (normal_head || discard_head) begin
          if (head_remain != 6'd0) begin
            state_d = P_BODY;
          end
        end
      end
      P_BODY: begin
        if (body_last) begin
          state_d = (drop_q || discard) ? P_HEAD : P_CHECK;
        end
      end
      P_CHECK: begin
        state_d = P_HEAD;
        if (!discard) begin
          if (is_route && !route_bad) begin
            state_d = is_host ? P_HOST : P_ADD_LOW;
          end else if (head_q.kind == REC_NH_SET || (head_q.kind == REC_GROUP_SET && !group_bad)) begin
            state_d = P_ACCESS;
          end else if (is_acl) begin
            state_d = P_ACL;
          end
        end
      end
      P_ADD_LOW: state_d = discard ? P_HEAD : P_ADD_HIGH;
      P_ADD_HIGH: state_d = discard ? P_HEAD : P_ISSUE;
      P_ISSUE: begin
        if (op_ready || discard) begin
          state_d = P_HEAD;
        end
      end
      P_HOST: begin
        if (host_ready) begin
          state_d = P_HEAD;
        end
      end
      P_ACCESS: begin
        if (access_done) begin
          state_d = P_LOG;
        end
      end
      P_LOG: begin
        if (touch_ready) begin
          state_d = P_HEAD;
        end
      end
      P_ACL: begin
        if (acl_done) begin
          state_d = P_HEAD;
        end
      end
      default: state_d = P_HEAD;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= P_HEAD;
      remain_q <= '0;
      slot_q <= '0;
      drop_q <= 1'b0;
      records_q <= '0;
    end else begin
      state_q <= state_d;

      if (normal_head || discard_head) begin
        remain_q <= head_remain;
        slot_q <= '0;
        drop_q <= discard_head || !head_ok;
      end else if (state_q == P_BODY && word_valid) begin
        remain_q <= remain_q - 6'd1;
        slot_q <= slot_q + 5'd1;
        if (discard) begin
          drop_q <= 1'b1;
        end
      end

      if (records_clear) begin
        records_q <= (normal_head && head_in.kind != REC_BATCH_END) ? 32'd1 : 32'd0;
      end else if (normal_head && head_in.kind != REC_BATCH_END) begin
        records_q <= records_q + 32'd1;
      end
    end
  end

  // record buffer
  always_ff @(posedge clk) begin
    if (normal_head || discard_head) begin
      head_q <= head_in;
    end
    if (state_q == P_BODY && word_valid) begin
      body_q[32*slot_q+:32] <= word;
    end
  end

  // host bits and key step, from the registered head while the body arrives
  always_ff @(posedge clk) begin
    if (state_q == P_BODY) begin
      for (int p = 0; p < 128; p++) begin
        if (route_head.family) begin
          host_mask_q[p] <= 9'(p) + 9'(route_head.length) < 9'd128;
        end else begin
          host_mask_q[p] <= p >= 32 || 9'(p) + 9'(route_head.length) < 9'd32;
        end
      end
      for (int i = 0; i < KEY_W; i++) begin
        if (route_head.family) begin
          step_q[i] <= 9'(i) + 9'(route_head.length) == 9'd64;
        end else begin
          step_q[i] <= 9'(i) + 9'(route_head.length) == 9'd32;
        end
      end
    end
  end

  // prefix end key, split over two cycles
  always_ff @(posedge clk) begin
    if (state_q == P_ADD_LOW) begin
      {carry_q, high_q[31:0]} <= {1'b0, low_key[31:0]} + {1'b0, step_q[31:0]};
    end
    if (state_q == P_ADD_HIGH) begin
      high_q[KEY_W-1:32] <= low_key[KEY_W-1:32] + step_q[KEY_W-1:32] + (KEY_W - 32)'(carry_q);
    end
  end

  // route op
  always_comb begin
    op = '0;
    op.remove = head_q.kind == REC_ROUTE_DEL;
    op.vrf = route_head.vrf;
    op.family = route_head.family;
    op.low = low_key;
    op.high = high_q;
    op.result.length = route_head.length[PLEN_W-1:0];
    if (head_q.kind == REC_ROUTE_ADD) begin
      op.result.valid = 1'b1;
      op.result.ecmp = route_word.ecmp;
      op.result.index = route_word.index;
    end else begin
      op.cover_result.valid = route_word.valid;
      op.cover_result.ecmp = route_word.ecmp;
      op.cover_result.index = route_word.index;
      op.cover_result.length = route_word.length;
    end
  end

  assign op_valid = state_q == P_ISSUE && !discard;

  // host route, an IPv4 address keeps only its low word
  always_comb begin
    host_op = '0;
    host_op.remove = head_q.kind == REC_ROUTE_DEL;
    host_op.table_b = route_head.family && route_head.length != 8'd128;
    host_op.vrf = route_head.vrf[VRF_IDX_W-1:0];
    host_op.family = route_head.family;
    host_op.addr = route_head.family ? address : ADDR_W'(address[31:0]);
    host_op.length = route_head.length[PLEN_W-1:0];
    host_op.ecmp = route_word.ecmp;
    host_op.index = route_word.index;
  end

  assign host_valid = state_q == P_HOST;

  // shadow table write
  always_comb begin
    access = '0;
    access.valid = state_q == P_ACCESS;
    access.epoch = shadow_epoch;
    if (head_q.kind == REC_GROUP_SET) begin
      access.op = NH_OP_WRITE_GROUP;
      access.index = NH_W'(head_q.body[GROUP_W-1:0]);
      access.size = group_size;
      access.members = body_q[MEMBERS*MEMBER_DATA_W-1:0];
    end else begin
      access.op = NH_OP_WRITE_NH;
      access.index = head_q.body[NH_W-1:0];
      access.data = body_q[31:0];
    end
  end

  assign touch_valid = state_q == P_LOG;
  assign touch_kind = (head_q.kind == REC_GROUP_SET) ? TOUCH_GROUP : TOUCH_NH;
  assign touch_index = (head_q.kind == REC_GROUP_SET) ? 16'(head_q.body[GROUP_W-1:0]) : head_q.body[15:0];

  // queue and events
  assign word_pop = normal_head || discard_head || (state_q == P_BODY && word_valid);
  assign head_taken = normal_head;
  assign malformed = (normal_head && !head_ok) ||
                     (state_q == P_CHECK && !discard && is_route && route_bad) ||
                     (state_q == P_CHECK && !discard && head_q.kind == REC_GROUP_SET && group_bad) ||
                     (state_q == P_ACL && acl_malformed);

  // a batch end head ends the batch even when its word count is wrong
  always_comb begin
    batch_closed = 1'b0;
    batch_number = head_in.body[BATCH_W-1:0];
    if ((normal_head || discard_head) && head_in.kind == REC_BATCH_END && head_remain == 6'd0) begin
      batch_closed = 1'b1;
    end else if (body_last && head_q.kind == REC_BATCH_END && (drop_q || discard)) begin
      batch_closed = 1'b1;
      batch_number = head_q.body[BATCH_W-1:0];
    end else if (state_q == P_CHECK && head_q.kind == REC_BATCH_END) begin
      batch_closed = 1'b1;
      batch_number = head_q.body[BATCH_W-1:0];
    end
  end

  assign batch_end = state_q == P_CHECK && head_q.kind == REC_BATCH_END && !discard;
  assign count_match = body_q[31:0] == records_q;
  assign records = records_q;
  assign busy = state_q == P_ISSUE || state_q == P_ACCESS || state_q == P_LOG || state_q == P_ACL ||
                state_q == P_HOST;

  // acl records go whole to the acl record unit
  assign acl_valid = state_q == P_ACL;
  assign acl_head = head_q;
  assign acl_body = body_q[32*(ACL_ADD_WORDS-1)-1:0];

endmodule
