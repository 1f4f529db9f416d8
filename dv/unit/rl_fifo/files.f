rtl/rl_fifo.sv
dv/unit/rl_fifo/fifo_checker.sv
dv/unit/rl_fifo/tb_rl_fifo.sv
