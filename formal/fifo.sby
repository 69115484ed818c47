[tasks]
flops
ram
ram_reach ram

[options]
flops: mode prove
ram: mode bmc
ram: depth 16
ram_reach: mode cover

[engines]
flops: abc pdr
ram: smtbmc bitwuzla

[script]
flops: read_slang -U SYNTHESIS --top bf_fifo_formal -G WIDTH=6 -G DEPTH=5 bf_fifo_formal.sv bf_ram_sp.sv bf_fifo.sv
ram: read_slang -U SYNTHESIS --top bf_fifo_formal -G WIDTH=8 -G DEPTH=9 -G FLOP_BITS=0 bf_fifo_formal.sv bf_ram_sp.sv bf_fifo.sv
prep -top bf_fifo_formal

[files]
bf_fifo_formal.sv
../rtl/bf_ram_sp.sv
../rtl/bf_fifo.sv
