// a checker samples the reset for disable iff
/* verilator lint_off SYNCASYNCNET */
module bf_row_scrub_chk #(
  parameter int BANKS = 2,
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1
) (
  input logic clk,
  input logic rst_n,
  input logic slot,
  input logic [BANKS-1:0] bank_busy,
  input logic return_valid,
  input logic scrub_read,
  input logic scrub_write,
  input logic [BANK_W-1:0] scrub_bank,
  input logic waiting_q,
  input logic pending_q
);

`ifndef SYNTHESIS
  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // one row access in a free slot
  a_one_access: assert property (!(scrub_read && scrub_write));
  a_in_slot: assert property (scrub_read || scrub_write |-> slot);
  a_bank_free: assert property (scrub_read || scrub_write |-> !bank_busy[scrub_bank]);
  a_bank_range: assert property (scrub_read || scrub_write |-> int'(scrub_bank) < BANKS);

  // a read returns before the next slot, and a write-back only follows a read
  a_return_waited: assert property (return_valid |-> waiting_q);
  a_return_in_time: assert property (scrub_read |-> ##[1:3] return_valid);
  a_write_pending: assert property (scrub_write |-> pending_q);
  a_no_read_pending: assert property (scrub_read |-> !pending_q && !waiting_q);
`endif

endmodule
/* verilator lint_on SYNCASYNCNET */

bind bf_row_scrub bf_row_scrub_chk #(
  .BANKS(BANKS)
) u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .slot(slot),
  .bank_busy(bank_busy),
  .return_valid(return_valid),
  .scrub_read(scrub_read),
  .scrub_write(scrub_write),
  .scrub_bank(scrub_bank),
  .waiting_q(waiting_q),
  .pending_q(pending_q)
);
