rtl/bf_pkg.sv
rtl/bf_crc32.sv
rtl/bf_csr_frame.sv
rtl/bf_csr_frame_chk.sv
