rtl/rl_pkg.sv
rtl/rl_secded_pkg.sv
rtl/rl_onehot_pkg.sv
+incdir+dv/tb
dv/tb/rl_tb_pkg.sv
dv/tb/tb_top.sv
dv/netlist/tb_netlist_dut.sv
dv/netlist/tb_reset_x.sv
-f dv/macros/files.f
