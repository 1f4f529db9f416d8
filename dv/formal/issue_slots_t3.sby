[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -D RL_FV_ISSUE_SLOTS --top rl_fv_issue -G FvTrackers=3 rl_pkg.sv rl_onehot_pkg.sv rl_onehot_mux.sv rl_home_issue.sv rl_check_issue.sv rl_fv_issue.sv
prep -top rl_fv_issue

[files]
rtl/rl_pkg.sv
rtl/rl_onehot_pkg.sv
rtl/rl_onehot_mux.sv
rtl/rl_home_issue.sv
dv/formal/rl_check_issue.sv
dv/formal/rl_fv_issue.sv
