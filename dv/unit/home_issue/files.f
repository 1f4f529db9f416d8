rtl/rl_pkg.sv
rtl/rl_onehot_pkg.sv
rtl/rl_onehot_mux.sv
rtl/rl_home_issue.sv
dv/unit/home_issue/tb_home_issue.sv
