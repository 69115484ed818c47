// a checker samples the reset for disable iff
/* verilator lint_off SYNCASYNCNET */
module bf_build_chk import bf_pkg::*; (
  input  logic clk,
  input  logic rst_n,
  input  logic csr_build_word_valid,
  input  logic build_csr_word_pop,
  input  probe_t build_key_probe,
  input  logic key_build_probe_taken,
  input  node_write_t [LEVELS-1:0] build_mem_write,
  input  logic [LEVELS-1:0] mem_build_write_done,
  input  logic build_mem_batch_begin,
  input  logic build_mem_retire,
  input  logic mem_build_retire_done,
  input  nh_access_t build_nh_access,
  input  logic nh_build_access_done,
  input  logic build_tpc_prepared,
  input  logic build_tpc_failed,
  input  logic build_tpc_idle,
  input  logic [BATCH_W-1:0] build_tpc_batch,
  input  batch_state_e build_tpc_state,
  input  fail_reason_e build_tpc_reason,
  input  logic tpc_build_decide,
  input  logic tpc_build_commit,
  input  batch_state_e build_csr_batch_state,
  input  fail_reason_e build_csr_fail_reason,
  input  logic [BATCH_W-1:0] build_csr_batch,
  input  logic build_engine_op_valid,
  input  route_op_t build_engine_op,
  input  logic engine_build_op_ready,
  input  logic engine_build_op_done,
  input  logic engine_build_probe_valid,
  input  logic engine_build_root_write_valid,
  input  logic engine_build_root_touched,
  input  logic [2:0] state_q,
  input  logic failed_q,
  input  logic closed_q,
  input  logic parse_discard,
  input  logic parse_head_taken,
  input  logic parse_touch_valid,
  input  logic [7:0] outstanding_q,
  input  logic replay_busy
);

`ifndef SYNTHESIS

  localparam logic [2:0] S_IDLE = 3'd0;
  localparam logic [2:0] S_BUILD = 3'd1;
  localparam logic [2:0] S_CLOSE = 3'd2;
  localparam logic [2:0] S_PREPARED = 3'd3;
  localparam logic [2:0] S_RETIRE = 3'd5;
  localparam logic [2:0] S_REPLAY = 3'd6;
  localparam logic [2:0] S_DECISION = 3'd7;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes held until taken
  // a failed batch empties the sorter, and the op waiting in it goes too
  a_op_held: assert property (build_engine_op_valid && !engine_build_op_ready |=>
                              failed_q || (build_engine_op_valid && $stable(build_engine_op)));
  a_access_held: assert property (build_nh_access.valid && !nh_build_access_done |=>
                                  build_nh_access.valid && $stable(build_nh_access));
  a_probe_held: assert property (build_key_probe.valid && !key_build_probe_taken |=>
                                 build_key_probe.valid && $stable(build_key_probe));

  for (genvar l = 0; l < LEVELS; l++) begin : g_write
    a_write_held: assert property (build_mem_write[l].valid && !mem_build_write_done[l] |=>
                                   build_mem_write[l].valid && $stable(build_mem_write[l]));
  end

  // queue
  a_pop_valid: assert property (build_csr_word_pop |-> csr_build_word_valid);

  // no record taken while replaying or waiting for a decision
  a_take_when_open: assert property (parse_head_taken |-> state_q == S_IDLE || state_q == S_BUILD);
  a_no_take_prepared: assert property (state_q == S_PREPARED |-> !build_csr_word_pop);
  a_no_take_replay: assert property (replay_busy && !parse_discard |-> !build_csr_word_pop);
  a_replay_state: assert property (replay_busy |-> state_q == S_REPLAY);
  a_no_take_decision: assert property (state_q == S_DECISION && !parse_discard |-> !build_csr_word_pop);

  // op order
  a_op_new_open: assert property ($rose(build_engine_op_valid) |->
                                  $past((state_q == S_BUILD || state_q == S_CLOSE) && !failed_q));
  a_done_outstanding: assert property (engine_build_op_done |-> outstanding_q != '0);
  a_batch_begin_idle: assert property (build_mem_batch_begin |-> $past(state_q) == S_IDLE);
  a_retire_pulse: assert property (build_mem_retire |=> !build_mem_retire);
  a_retire_done: assert property (mem_build_retire_done |-> state_q == S_RETIRE);

  // replay owns the ports only while the engine is quiet
  a_replay_engine_probe: assert property (replay_busy |-> !engine_build_probe_valid);
  a_replay_engine_write: assert property (replay_busy |-> !engine_build_root_write_valid);
  a_replay_no_op: assert property (replay_busy |-> !build_engine_op_valid);
  a_replay_no_touch: assert property (replay_busy |-> !engine_build_root_touched && !parse_touch_valid);

  // state legal
  a_state_legal: assert property (build_csr_batch_state inside {BATCH_IDLE, BATCH_BUILDING, BATCH_PREPARED,
                                                                 BATCH_FAILED, BATCH_DISCARDING, BATCH_REPLAY});
  a_prepared_failed: assert property (!(build_tpc_prepared && build_tpc_failed));
  a_idle_state: assert property (build_tpc_idle |-> build_csr_batch_state == BATCH_IDLE && !replay_busy);
  a_discard_failed: assert property (parse_discard |-> failed_q && !closed_q);

  // the participant sees the batch exactly as BATCH_STATUS shows it
  a_tpc_failed_status: assert property (build_tpc_failed == (build_csr_batch_state == BATCH_FAILED));
  a_tpc_prepared_status: assert property (build_tpc_prepared == (build_csr_batch_state == BATCH_PREPARED));
  a_tpc_idle_status: assert property (build_tpc_idle == (build_csr_batch_state == BATCH_IDLE));
  a_tpc_state_status: assert property (build_tpc_state == build_csr_batch_state);
  a_tpc_batch_status: assert property (build_tpc_batch == build_csr_batch);
  a_tpc_reason_status: assert property (build_tpc_reason == build_csr_fail_reason);

  // decisions come only for a prepared or failed batch, and a failed batch is never committed
  a_decide_open: assert property (tpc_build_decide |-> build_tpc_prepared || build_tpc_failed);
  a_failed_abort: assert property (tpc_build_decide && build_tpc_failed |-> !tpc_build_commit);

`endif

endmodule

bind bf_build bf_build_chk u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .csr_build_word_valid(csr_build_word_valid),
  .build_csr_word_pop(build_csr_word_pop),
  .build_key_probe(build_key_probe),
  .key_build_probe_taken(key_build_probe_taken),
  .build_mem_write(build_mem_write),
  .mem_build_write_done(mem_build_write_done),
  .build_mem_batch_begin(build_mem_batch_begin),
  .build_mem_retire(build_mem_retire),
  .mem_build_retire_done(mem_build_retire_done),
  .build_nh_access(build_nh_access),
  .nh_build_access_done(nh_build_access_done),
  .build_tpc_prepared(build_tpc_prepared),
  .build_tpc_failed(build_tpc_failed),
  .build_tpc_idle(build_tpc_idle),
  .build_tpc_batch(build_tpc_batch),
  .build_tpc_state(build_tpc_state),
  .build_tpc_reason(build_tpc_reason),
  .tpc_build_decide(tpc_build_decide),
  .tpc_build_commit(tpc_build_commit),
  .build_csr_batch_state(build_csr_batch_state),
  .build_csr_fail_reason(build_csr_fail_reason),
  .build_csr_batch(build_csr_batch),
  .build_engine_op_valid(build_engine_op_valid),
  .build_engine_op(build_engine_op),
  .engine_build_op_ready(engine_build_op_ready),
  .engine_build_op_done(engine_build_op_done),
  .engine_build_probe_valid(engine_build_probe.valid),
  .engine_build_root_write_valid(engine_build_write[0].valid),
  .engine_build_root_touched(engine_build_root_touched),
  .state_q(state_q),
  .failed_q(failed_q),
  .closed_q(closed_q),
  .parse_discard(parse_discard),
  .parse_head_taken(parse_head_taken),
  .parse_touch_valid(parse_touch_valid),
  .outstanding_q(outstanding_q),
  .replay_busy(replay_busy)
);
