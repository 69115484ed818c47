[tasks]
default_order default_build order
minimal_order minimal_build order
default_reach default_build reach
minimal_reach minimal_build reach

[options]
order: mode bmc
reach: mode cover
default_build: depth 24
minimal_build: depth 20

[engines]
smtbmc bitwuzla

[script]
default_build: read_slang -U SYNTHESIS -D BF_REDUCED --top bf_sort_formal -G CHUNK_ROUTES=2 bf_pkg.sv bf_ram_sp.sv bf_sort_array.sv bf_sort.sv bf_sort_formal.sv
minimal_build: read_slang -U SYNTHESIS -D BF_REDUCED -D BF_MINIMAL --top bf_sort_formal -G CHUNK_ROUTES=2 bf_pkg.sv bf_ram_sp.sv bf_sort_array.sv bf_sort.sv bf_sort_formal.sv
prep -top bf_sort_formal

[files]
../rtl/bf_pkg.sv
../rtl/bf_ram_sp.sv
../rtl/bf_sort_array.sv
../rtl/bf_sort.sv
bf_sort_formal.sv
