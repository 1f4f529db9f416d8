rtl/rl_credit_rx.sv
dv/unit/rl_credit_rx/tb_rl_credit_rx.sv
