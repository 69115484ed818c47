rtl/bf_pkg.sv
rtl/macro/fakeram7_64x256.sv
rtl/macro/fakeram7_256x256.sv
rtl/macro/fakeram7_128x64.sv
rtl/macro/fakeram7_256x32.sv
rtl/macro/fakeram7_2048x39.sv
rtl/bf_ram_sp.sv
