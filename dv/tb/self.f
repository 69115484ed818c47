dv/tb/bf_model_pkg.sv
dv/tb/bf_tb_stim.sv
dv/tb/tb_self.sv
