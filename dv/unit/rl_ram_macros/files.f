+define+RL_MACROS
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeram_model.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_model.sv
rtl/rl_ram_sp.sv
rtl/rl_ram_1r1w.sv
rtl/rl_ram_tiles.sv
dv/unit/rl_ram_sp/ram_sp_checker.sv
dv/unit/rl_ram_sp/ram_sp_suite.sv
dv/unit/rl_ram_1r1w/ram_1r1w_checker.sv
dv/unit/rl_ram_1r1w/ram_1r1w_suite.sv
dv/unit/rl_ram_macros/tb_rl_ram_macros.sv
