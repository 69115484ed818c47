module bf_top_glue
  import bf_pkg::*;
(
  // initialization
  input  logic mem_init_done,
  input  logic host_init_done,
  input  logic acl_init_done,
  output logic init_done,

  // interrupt events
  input  logic [IRQ_W-1:0] tpc_csr_irq_event,
  input  logic build_csr_prepared_event,
  input  logic build_csr_failed_event,
  input  logic mem_uncorrectable,
  input  logic nh_uncorrectable,
  input  logic acl_uncorrectable,
  input  logic host_uncorrectable,
  output logic [IRQ_W-1:0] unit_csr_irq_event
);

  assign init_done = mem_init_done && host_init_done && acl_init_done;

  always_comb begin
    unit_csr_irq_event = tpc_csr_irq_event;
    unit_csr_irq_event[IRQ_PREPARED] = build_csr_prepared_event;
    unit_csr_irq_event[IRQ_FAILED] = build_csr_failed_event;
    unit_csr_irq_event[IRQ_UNCORRECTABLE] = mem_uncorrectable | nh_uncorrectable |
        acl_uncorrectable | host_uncorrectable;
  end

endmodule
