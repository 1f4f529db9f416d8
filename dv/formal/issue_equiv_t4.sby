[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top rl_fv_issue_equiv -G FvTrackers=4 rl_pkg.sv rl_onehot_pkg.sv rl_onehot_mux.sv rl_home_issue.sv rl_home_issue_prev.sv rl_fv_issue_equiv.sv
prep -top rl_fv_issue_equiv

[files]
rtl/rl_pkg.sv
rtl/rl_onehot_pkg.sv
rtl/rl_onehot_mux.sv
rtl/rl_home_issue.sv
rl_home_issue_prev.sv $RL_FV_PREV_ISSUE
dv/formal/rl_fv_issue_equiv.sv
