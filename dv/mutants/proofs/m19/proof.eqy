# Error log against its changed copy, at the size the register file uses

[gold]
read_slang -DSYNTHESIS -G NumSources=11 rl_pkg.sv rl_secded_pkg.sv gold.sv --top gold_rl_regs_errlog
prep -top gold_rl_regs_errlog
rename gold_rl_regs_errlog errlog
async2sync

[gate]
read_slang -DSYNTHESIS -G NumSources=11 rl_pkg.sv rl_secded_pkg.sv gate.sv --top gate_rl_regs_errlog
prep -top gate_rl_regs_errlog
rename gate_rl_regs_errlog errlog
async2sync

# Leave the changed register unmatched, so that its reset value is compared only
# through the logic that reads it
[match *]
gold-nomatch events_q
gate-nomatch events_q

# Keep the whole module in few partitions
[collect *]
join *

[strategy sby]
use sby
depth 3
engine smtbmc yices
