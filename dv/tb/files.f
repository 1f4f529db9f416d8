+incdir+dv/tb
dv/tb/rl_tb_pkg.sv
dv/tb/tb_top.sv
dv/formal/rl_check_window.sv
dv/formal/rl_check_own.sv
dv/formal/rl_check_moves.sv
dv/formal/rl_check_repl.sv
dv/formal/rl_check_issue.sv
dv/formal/rl_formal_bind.sv
