[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top rl_fv_regs rl_pkg.sv rl_fifo.sv rl_regs_cmdq.sv rl_regs_errlog.sv rl_regs_forward.sv rl_regs.sv rl_fv_regs.sv
prep -top rl_fv_regs

[files]
rtl/rl_pkg.sv
rtl/rl_fifo.sv
rtl/rl_regs_cmdq.sv
rtl/rl_regs_errlog.sv
rtl/rl_regs_forward.sv
rtl/rl_regs.sv
dv/formal/rl_fv_regs.sv
