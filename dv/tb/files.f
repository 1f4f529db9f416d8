+incdir+dv/tb
dv/tb/rl_tb_pkg.sv
dv/tb/tb_top.sv
