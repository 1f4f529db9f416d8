rtl/rl_ram_sp.sv
dv/unit/rl_ram_sp/ram_sp_checker.sv
dv/unit/rl_ram_sp/ram_sp_suite.sv
dv/unit/rl_ram_sp/tb_rl_ram_sp.sv
