rtl/rl_pkg.sv
rtl/rl_secded_pkg.sv
rtl/rl_onehot_pkg.sv
rtl/rl_secded_enc.sv
rtl/rl_secded_dec.sv
rtl/rl_ram_sp.sv
rtl/rl_ram_1r1w.sv
rtl/rl_repl.sv
rtl/rl_data_array.sv
rtl/rl_xlate.sv
rtl/rl_snoop_filter.sv
rtl/rl_pipe_decode.sv
rtl/rl_tag_pipe_llc.sv
rtl/rl_tag_pipe.sv
dv/formal/rl_check_lookup_ni.sv
dv/formal/rl_fv_lookup_ni.sv
dv/unit/lookup_ni/tb_lookup_ni.sv
