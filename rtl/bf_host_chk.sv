// a checker reads parts of whole buses and samples the reset for disable iff
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module bf_host_chk import bf_pkg::*; (
  input logic clk,
  input logic rst_n,
  input logic host_init_done,
  input logic [4:3] slot_q,
  input logic [6:3] valid_q,
  input host_result_t host_nh_result_c25,
  input host_a_access_t build_host_a_access,
  input host_a_return_t host_build_a_return,
  input host_b_access_t build_host_b_access,
  input host_b_return_t host_build_b_return,
  input mem_error_t host_csr_corrected,
  input mem_error_t host_csr_uncorrectable
);

`ifndef SYNTHESIS
  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // the slot token carries no lookup
  a_slot_empty: assert property (slot_q[4] |-> !valid_q[4]);
  a_no_lookup_in_init: assert property (!host_init_done |-> !valid_q[4]);

  // builder rows move only in the slot, and a read returns two cycles later
  for (genvar w = 0; w < 2; w++) begin : g_way
    // the tables choose the slot's access a cycle ahead, so an offered access must hold until done
    a_a_held: assert property (build_host_a_access.valid[w] && !host_build_a_return.done[w] |=>
                               build_host_a_access.valid[w] && $stable(build_host_a_access.write[w]) &&
                               $stable(build_host_a_access.bucket[w]));
    a_b_held: assert property (build_host_b_access.valid[w] && !host_build_b_return.done[w] |=>
                               build_host_b_access.valid[w] && $stable(build_host_b_access.write[w]) &&
                               $stable(build_host_b_access.bucket[w]));
    a_a_done_slot: assert property (host_build_a_return.done[w] |-> slot_q[4] && build_host_a_access.valid[w]);
    a_b_done_slot: assert property (host_build_b_return.done[w] |-> slot_q[4] && build_host_b_access.valid[w]);
    a_a_return: assert property (host_build_a_return.done[w] && !build_host_a_access.write[w] |->
                                 ##2 host_build_a_return.return_valid[w]);
    a_b_return: assert property (host_build_b_return.done[w] && !build_host_b_access.write[w] |->
                                 ##2 host_build_b_return.return_valid[w]);
    a_a_return_read: assert property (host_build_a_return.return_valid[w] |->
                                      $past(host_build_a_return.done[w] && !build_host_a_access.write[w], 2));
    a_b_return_read: assert property (host_build_b_return.return_valid[w] |->
                                      $past(host_build_b_return.done[w] && !build_host_b_access.write[w], 2));
  end

  // result
  a_hit_or_error: assert property (!(host_nh_result_c25.hit && host_nh_result_c25.uncorrectable));
  a_source: assert property (host_nh_result_c25.hit |-> host_nh_result_c25.source inside {SRC_HOST_A, SRC_HOST_B});
  a_miss_empty: assert property (!host_nh_result_c25.hit |-> host_nh_result_c25.source == SRC_NONE &&
                                 host_nh_result_c25.index == '0 && host_nh_result_c25.length == '0);
  a_length_b: assert property (host_nh_result_c25.hit && host_nh_result_c25.source == SRC_HOST_B |->
                               host_nh_result_c25.length inside {[8'd65 : 8'd127]});

  // reports name a host table
  a_corrected_table: assert property (host_csr_corrected.valid |->
                                      host_csr_corrected.table_id inside {TABLE_HOST_A, TABLE_HOST_B});
  a_uncorrectable_table: assert property (host_csr_uncorrectable.valid |->
                                          host_csr_uncorrectable.table_id inside {TABLE_HOST_A, TABLE_HOST_B});
`endif

endmodule

bind bf_host bf_host_chk u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .host_init_done(host_init_done),
  .slot_q(slot_q),
  .valid_q(valid_q),
  .host_nh_result_c25(host_nh_result_c25),
  .build_host_a_access(build_host_a_access),
  .host_build_a_return(host_build_a_return),
  .build_host_b_access(build_host_b_access),
  .host_build_b_return(host_build_b_return),
  .host_csr_corrected(host_csr_corrected),
  .host_csr_uncorrectable(host_csr_uncorrectable)
);
