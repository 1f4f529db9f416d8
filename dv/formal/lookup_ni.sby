[tasks]
equal default
deep
cover
induction

[options]
equal: mode bmc
equal: depth 9
deep: mode bmc
deep: depth 10
cover: mode cover
cover: depth 10
induction: mode prove
induction: depth 10

[engines]
cover: smtbmc --nopresat --stbv yices
~cover: smtbmc --nopresat bitwuzla

[script]
~induction: read_slang -D FORMAL -D SYNTHESIS -G CutData=1 --top rl_fv_lookup_ni rl_pkg.sv rl_secded_pkg.sv rl_onehot_pkg.sv rl_secded_enc.sv rl_secded_dec.sv rl_ram_1r1w.sv rl_ram_sp.sv rl_repl.sv rl_xlate.sv rl_tag_pipe_llc.sv rl_snoop_filter.sv rl_pipe_decode.sv rl_fv_data_cut.sv rl_tag_pipe.sv rl_check_lookup_ni.sv rl_fv_lookup_ni.sv
induction: read_slang -D FORMAL -D SYNTHESIS -G CutData=1 -G CarriedRows=1 --top rl_fv_lookup_ni rl_pkg.sv rl_secded_pkg.sv rl_onehot_pkg.sv rl_secded_enc.sv rl_secded_dec.sv rl_ram_1r1w.sv rl_ram_sp.sv rl_repl.sv rl_xlate.sv rl_tag_pipe_llc.sv rl_snoop_filter.sv rl_pipe_decode.sv rl_fv_data_cut.sv rl_tag_pipe.sv rl_check_lookup_ni.sv rl_fv_lookup_ni.sv
prep -top rl_fv_lookup_ni
memory_map
opt -fast

[files]
rtl/rl_pkg.sv
rtl/rl_onehot_pkg.sv
rtl/rl_secded_pkg.sv
rtl/rl_secded_enc.sv
rtl/rl_secded_dec.sv
rtl/rl_ram_1r1w.sv
rtl/rl_ram_sp.sv
rtl/rl_repl.sv
rtl/rl_xlate.sv
rtl/rl_tag_pipe_llc.sv
rtl/rl_snoop_filter.sv
rtl/rl_pipe_decode.sv
rtl/rl_tag_pipe.sv
dv/formal/rl_fv_data_cut.sv
dv/formal/rl_check_lookup_ni.sv
dv/formal/rl_fv_lookup_ni.sv
