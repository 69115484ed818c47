[tasks]
equivalence
reach

[options]
equivalence: mode prove
equivalence: depth 2
reach: mode cover
reach: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D BF_REDUCED --top bf_tpc_miter_config bf_pkg.sv bf_tpc_link.sv bf_tpc_part.sv bf_tpc_coord.sv bf_tpc.sv 33_miter.sv -v mutant=mutant_bf_tpc.sv
prep -top bf_tpc_miter
cutpoint w:clean.reply_valid w:clean.reply_internal w:clean.reply_kind w:clean.reply_info w:clean.reply_time w:clean.deliver_valid w:clean.deliver_frame w:clean.link_pending w:clean.time_q
cutpoint w:mutant.reply_valid w:mutant.reply_internal w:mutant.reply_kind w:mutant.reply_info w:mutant.reply_time w:mutant.deliver_valid w:mutant.deliver_frame w:mutant.link_pending w:mutant.time_q

[files]
rtl/bf_pkg.sv
rtl/bf_tpc_link.sv
rtl/bf_tpc_part.sv
rtl/bf_tpc_coord.sv
rtl/bf_tpc.sv
mutant_bf_tpc.sv mutant/rtl/bf_tpc.sv
33_miter.sv
