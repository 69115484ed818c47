dv/tb/bf_model_pkg.sv
dv/tb/bf_tb_cover.sv
dv/tb/bf_tb_stim.sv
dv/tb/bf_card_if.sv
dv/tb/bf_tb_pkg.sv
dv/tb/bf_tests.sv
dv/tb/bf_update_tests.sv
dv/tb/bf_recovery_tests.sv
dv/tb/bf_table_tests.sv
dv/tb/bf_sorted_tests.sv
dv/tb/bf_mixed_tests.sv
dv/tb/bf_protocol_tests.sv
dv/tb/bf_pool_tests.sv
dv/tb/bf_participant_tests.sv
dv/tb/tb_top.sv
