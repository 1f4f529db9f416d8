rtl/rl_ram_1r1w.sv
dv/unit/rl_ram_1r1w/ram_1r1w_checker.sv
dv/unit/rl_ram_1r1w/ram_1r1w_suite.sv
dv/unit/rl_ram_1r1w/tb_rl_ram_1r1w.sv
