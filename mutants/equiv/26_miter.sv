module bf_build_parse_miter
  import bf_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic word_valid,
  input logic [31:0] word,
  input logic take,
  input logic discard,
  input logic shadow_epoch,
  input logic records_clear,
  input logic op_ready,
  input logic host_ready,
  input logic access_done,
  input logic touch_ready,
  input logic acl_done,
  input logic acl_malformed
);

  bf_build_parse clean (
    .clk, .rst_n, .word_valid, .word, .take, .discard, .shadow_epoch, .records_clear, .op_ready,
    .host_ready, .access_done, .touch_ready, .acl_done, .acl_malformed
  );

  bf_build_parse mutant (
    .clk, .rst_n, .word_valid, .word, .take, .discard, .shadow_epoch, .records_clear, .op_ready,
    .host_ready, .access_done, .touch_ready, .acl_done, .acl_malformed
  );

  // reset in the first cycle
  logic first_q = 1'b1;
  logic discard_q = 1'b0;
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    discard_q <= discard;
  end

  // registers without a reset start from the same unknown value in both copies
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      assume (clean.head_q == mutant.head_q);
      assume (clean.body_q == mutant.body_q);
      assume (clean.host_mask_q == mutant.host_mask_q);
      assume (clean.step_q == mutant.step_q);
      assume (clean.high_q == mutant.high_q);
      assume (clean.carry_q == mutant.carry_q);
    end
  end

  // proved of bf_build by the guarantee task
  // the parser's state names cannot be reached from here, so P_BODY is given by its encoding
  localparam logic [3:0] PARSE_BODY = 4'd1;
  always_comb begin
    if (discard_q && !discard) assume (clean.state_q != PARSE_BODY);
  end

  // the copies keep the same state, but for the drop flag outside a record or during a discard
  always_comb begin
    assert (clean.drop_q == mutant.drop_q || clean.state_q != PARSE_BODY || discard_q);
    assert (clean.state_q == mutant.state_q);
    assert (clean.remain_q == mutant.remain_q);
    assert (clean.slot_q == mutant.slot_q);
    assert (clean.records_q == mutant.records_q);
    assert (clean.head_q == mutant.head_q);
    assert (clean.body_q == mutant.body_q);
    assert (clean.host_mask_q == mutant.host_mask_q);
    assert (clean.step_q == mutant.step_q);
    assert (clean.high_q == mutant.high_q);
    assert (clean.carry_q == mutant.carry_q);
  end

  // the changed line is reached under the assumption
  always_comb cover (clean.drop_q != mutant.drop_q);

  // every output in every cycle
  always_comb begin
    assert (clean.word_pop == mutant.word_pop);
    assert (clean.op_valid == mutant.op_valid);
    assert (clean.op == mutant.op);
    assert (clean.host_valid == mutant.host_valid);
    assert (clean.host_op == mutant.host_op);
    assert (clean.access == mutant.access);
    assert (clean.touch_valid == mutant.touch_valid);
    assert (clean.touch_kind == mutant.touch_kind);
    assert (clean.touch_index == mutant.touch_index);
    assert (clean.acl_valid == mutant.acl_valid);
    assert (clean.acl_head == mutant.acl_head);
    assert (clean.acl_body == mutant.acl_body);
    assert (clean.head_taken == mutant.head_taken);
    assert (clean.malformed == mutant.malformed);
    assert (clean.batch_end == mutant.batch_end);
    assert (clean.count_match == mutant.count_match);
    assert (clean.batch_closed == mutant.batch_closed);
    assert (clean.batch_number == mutant.batch_number);
    assert (clean.records == mutant.records);
    assert (clean.busy == mutant.busy);
  end

endmodule

config bf_build_parse_miter_config;
  design work.bf_build_parse_miter;
  default liblist work;
  instance bf_build_parse_miter.mutant liblist mutant work;
endconfig
