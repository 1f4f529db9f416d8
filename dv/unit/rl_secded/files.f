rtl/rl_secded_pkg.sv
rtl/rl_secded_enc.sv
rtl/rl_secded_dec.sv
dv/unit/rl_secded/secded_checker.sv
dv/unit/rl_secded/tb_rl_secded.sv
