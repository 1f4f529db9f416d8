rtl/rl_onehot_pkg.sv
rtl/rl_onehot_mux.sv
dv/unit/rl_onehot_mux/tb_rl_onehot_mux.sv
