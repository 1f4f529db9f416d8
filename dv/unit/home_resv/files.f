rtl/rl_pkg.sv
rtl/rl_home_resv.sv
dv/unit/home_resv/tb_home_resv.sv
