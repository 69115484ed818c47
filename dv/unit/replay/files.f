rtl/bf_pkg.sv
rtl/bf_ram_sp.sv
rtl/bf_fifo.sv
rtl/bf_build_replay.sv
rtl/bf_fifo_chk.sv
rtl/bf_build_replay_chk.sv
