rtl/rl_credit_tx.sv
dv/unit/rl_credit_tx/tb_rl_credit_tx.sv
