[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D BF_REDUCED --top bf_tpc_link_formal bf_pkg.sv bf_tpc_link.sv bf_tpc_link_formal.sv
prep -top bf_tpc_link_formal

[files]
../rtl/bf_pkg.sv
../rtl/bf_tpc_link.sv
bf_tpc_link_formal.sv
