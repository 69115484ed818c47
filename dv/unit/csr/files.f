rtl/bf_pkg.sv
rtl/bf_ram_sp.sv
rtl/bf_fifo.sv
rtl/bf_csr.sv
rtl/bf_csr_chk.sv
