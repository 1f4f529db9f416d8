[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top rl_fv_repl_ni rl_pkg.sv rl_onehot_pkg.sv rl_ram_1r1w.sv rl_repl.sv rl_fv_repl_ni.sv
prep -top rl_fv_repl_ni

[files]
rtl/rl_pkg.sv
rtl/rl_onehot_pkg.sv
rtl/rl_ram_1r1w.sv
rtl/rl_repl.sv
dv/formal/rl_fv_repl_ni.sv
