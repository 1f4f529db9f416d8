rtl/rl_pkg.sv
rtl/rl_onehot_pkg.sv
rtl/rl_ram_1r1w.sv
rtl/rl_pipe_decode.sv
rtl/rl_onehot_mux.sv
rtl/rl_home_arbiter.sv
rtl/rl_home_channel.sv
rtl/rl_home_issue.sv
rtl/rl_home_queue.sv
rtl/rl_home_resv.sv
rtl/rl_home_lbuf.sv
rtl/rl_home_tracker.sv
rtl/rl_home.sv
rtl/rl_binv_buf.sv
dv/unit/home/tb_home.sv
dv/unit/home_slots/tb_home_slots.sv
