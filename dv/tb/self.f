dv/tb/bf_model_pkg.sv
dv/tb/tb_self.sv
