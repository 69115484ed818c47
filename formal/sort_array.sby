[tasks]
cells4
cells8

[options]
mode prove

[engines]
abc pdr

[script]
cells4: read_slang -U SYNTHESIS --top bf_sort_array_formal -G CELLS=4 -G CMP_W=4 bf_sort_array.sv bf_sort_array_formal.sv
cells8: read_slang -U SYNTHESIS --top bf_sort_array_formal -G CELLS=8 -G CMP_W=4 bf_sort_array.sv bf_sort_array_formal.sv
prep -top bf_sort_array_formal

[files]
../rtl/bf_sort_array.sv
bf_sort_array_formal.sv
