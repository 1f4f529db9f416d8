[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top rl_fv_migrate rl_pkg.sv rl_migrate.sv rl_migrate_check.sv rl_migrate_evict.sv rl_migrate_slot.sv rl_migrate_window.sv rl_ram_1r1w.sv rl_ram_sp.sv rl_fifo.sv rl_check_window.sv rl_fv_engine.sv rl_fv_migrate.sv
prep -top rl_fv_migrate

[files]
rtl/rl_pkg.sv
rtl/rl_migrate.sv
rtl/rl_migrate_check.sv
rtl/rl_migrate_evict.sv
rtl/rl_migrate_slot.sv
rtl/rl_migrate_window.sv
rtl/rl_ram_1r1w.sv
rtl/rl_ram_sp.sv
rtl/rl_fifo.sv
dv/formal/rl_check_window.sv
dv/formal/rl_fv_engine.sv
dv/formal/rl_fv_migrate.sv
