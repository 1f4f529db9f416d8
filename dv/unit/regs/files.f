+incdir+dv/tb
rtl/rl_pkg.sv
rtl/rl_fifo.sv
rtl/rl_regs_cmdq.sv
rtl/rl_regs_errlog.sv
rtl/rl_regs_forward.sv
rtl/rl_regs.sv
dv/unit/regs/regs_bench.sv
dv/unit/regs/tb_regs.sv
