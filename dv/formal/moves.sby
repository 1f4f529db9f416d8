[options]
mode bmc
depth 45

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS --top rl_fv_window rl_pkg.sv rl_migrate_window.sv rl_check_moves.sv rl_fv_window.sv
prep -top rl_fv_window

[files]
rtl/rl_pkg.sv
rtl/rl_migrate_window.sv
dv/formal/rl_check_moves.sv
dv/formal/rl_fv_window.sv
