[tasks]
bounded default
induction

[options]
bounded: mode bmc
bounded: depth 15
induction: mode prove
induction: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top rl_fv_own rl_pkg.sv rl_xlate.sv rl_migrate.sv rl_migrate_check.sv rl_migrate_evict.sv rl_migrate_slot.sv rl_migrate_window.sv rl_ram_1r1w.sv rl_ram_sp.sv rl_fifo.sv rl_check_own.sv rl_fv_engine.sv rl_fv_own.sv
prep -top rl_fv_own

[files]
rtl/rl_pkg.sv
rtl/rl_xlate.sv
rtl/rl_migrate.sv
rtl/rl_migrate_check.sv
rtl/rl_migrate_evict.sv
rtl/rl_migrate_slot.sv
rtl/rl_migrate_window.sv
rtl/rl_ram_1r1w.sv
rtl/rl_ram_sp.sv
rtl/rl_fifo.sv
dv/formal/rl_check_own.sv
dv/formal/rl_fv_engine.sv
dv/formal/rl_fv_own.sv
