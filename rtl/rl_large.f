rtl/rl_pkg.sv
rtl/rl_secded_pkg.sv
rtl/rl_onehot_pkg.sv
rtl/rl_ram_sp.sv
rtl/rl_ram_1r1w.sv
rtl/rl_ram_tiles.sv
rtl/rl_secded_enc.sv
rtl/rl_secded_dec.sv
rtl/rl_onehot_mux.sv
rtl/rl_fifo.sv
rtl/rl_credit_tx.sv
rtl/rl_credit_rx.sv
rtl/rl_binv_buf.sv
rtl/rl_data_array.sv
rtl/rl_home.sv
rtl/rl_home_arbiter.sv
rtl/rl_home_channel.sv
rtl/rl_home_issue.sv
rtl/rl_home_lbuf.sv
rtl/rl_home_queue.sv
rtl/rl_home_resv.sv
rtl/rl_home_tracker.sv
rtl/rl_link_tx.sv
rtl/rl_mem_if.sv
rtl/rl_mesh_port.sv
rtl/rl_migrate.sv
rtl/rl_migrate_check.sv
rtl/rl_migrate_evict.sv
rtl/rl_migrate_slot.sv
rtl/rl_migrate_window.sv
rtl/rl_pipe_decode.sv
rtl/rl_profile.sv
rtl/rl_regs.sv
rtl/rl_regs_cmdq.sv
rtl/rl_regs_errlog.sv
rtl/rl_regs_forward.sv
rtl/rl_repl.sv
rtl/rl_snoop_filter.sv
rtl/rl_tag_pipe.sv
rtl/rl_tag_pipe_llc.sv
rtl/rl_xlate.sv
rtl/rl_llc_top.sv
rtl/rl_llc_large.sv
