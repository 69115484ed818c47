rtl/bf_scrub_passes.sv
