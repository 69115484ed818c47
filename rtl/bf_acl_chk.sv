// a checker reads parts of whole buses and samples the reset for disable iff
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module bf_acl_chk
  import bf_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input token_t                                        key_tree_token_c1,
    input acl_reg_write_t                                build_acl_reg_write,
    input acl_access_t    [ACL_WAYS-1:0]                 build_acl_access,
    input logic           [ACL_WAYS-1:0]                 acl_build_access_done,
    input acl_return_t    [ACL_WAYS-1:0]                 acl_build_return,
    input logic                                          acl_init_done,
    input logic           [ACL_TUPLES-1:0][ACL_WAYS-1:0] ram_enable,
    input logic           [ACL_TUPLES-1:0][ACL_WAYS-1:0] ram_write,
    input logic           [ACL_TUPLES-1:0][ACL_WAYS-1:0] slot_read_c6,
    input logic           [5:2]                          slot_q,
    input logic           [7:2]                          valid_q
);

`ifndef SYNTHESIS
  logic [ACL_TUPLES-1:0][ACL_WAYS-1:0] builder_write;

  assign builder_write = acl_init_done ? (ram_enable & ram_write) : '0;

  // reset sweep
  a_sweep_writes_all :
  assert property (@(posedge clk) disable iff (!rst_n) !acl_init_done |-> &(ram_enable & ram_write));
  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) acl_init_done |=> acl_init_done);

  // lookups and the slot never meet at the banks
  a_lookup_not_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[5] |-> !slot_q[5]);
  a_write_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) |builder_write |-> slot_q[5]);
  a_no_lookup_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) key_tree_token_c1.valid |-> acl_init_done);

  // the rows of a way are joined by an OR, so the slot reads at most one bank of each
  for (genvar w = 0; w < ACL_WAYS; w++) begin : g_slot_way
    logic [ACL_TUPLES-1:0] way_read;

    for (genvar t = 0; t < ACL_TUPLES; t++) begin : g_tuple
      assign way_read[t] = slot_read_c6[t][w];
    end

    a_one_slot_read :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(way_read));
  end

  // builder access, held until done, at most two slot accesses per frame
  for (genvar w = 0; w < ACL_WAYS; w++) begin : g_way
    a_access_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        build_acl_access[w].valid && !acl_build_access_done[w] |=> build_acl_access[w].valid && $stable(
        build_acl_access[w]
    ));
    a_return_with_done :
    assert property (@(posedge clk) disable iff (!rst_n) acl_build_return[w].valid |-> acl_build_access_done[w]);
    a_done_after_slot :
    assert property (@(posedge clk) disable iff (!rst_n) acl_build_access_done[w] |-> $past(slot_q[5], 2));
    a_return_for_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        acl_build_return[w].valid |-> build_acl_access[w].valid && !build_acl_access[w].write);
  end

  // register writes
  a_copy_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_acl_reg_write.copy |-> !build_acl_reg_write.tuple_valid && !build_acl_reg_write.default_valid);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

// the slot and valid pipelines are the stage's
bind bf_acl bf_acl_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .key_tree_token_c1(key_tree_token_c1),
    .build_acl_reg_write(build_acl_reg_write),
    .build_acl_access(build_acl_access),
    .acl_build_access_done(acl_build_access_done),
    .acl_build_return(acl_build_return),
    .acl_init_done(acl_init_done),
    .ram_enable(ram_enable),
    .ram_write(ram_write),
    .slot_read_c6(slot_read_c6),
    .slot_q(u_stage.slot_q),
    .valid_q(u_stage.valid_q)
);
