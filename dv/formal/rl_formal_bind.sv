// Proof properties checked in simulation

bind rl_migrate rl_check_window #(
    .Cfg(Cfg)
) u_check_window (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .frame_count_i(frame_count_i),
    .op_i         (mig_op_o)
);
