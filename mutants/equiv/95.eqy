[gold]
read_slang -D BF_REDUCED --top secded_enc_widths rtl/bf_secded_enc.sv secded_enc_widths.sv
prep -top secded_enc_widths
flatten
opt_clean

[gate]
read_slang -D BF_REDUCED --top secded_enc_widths mutant/rtl/bf_secded_enc.sv secded_enc_widths.sv
prep -top secded_enc_widths
flatten
opt_clean

[strategy pdr]
use sby
engine abc pdr
